// fcor one-bit flag queue

module bd_fcor_flagq #(
    parameter integer DEPTH   = 8,
    parameter integer COUNT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               bd_fcor_fq_push,
    input  wire               bd_fcor_fq_push_flag,
    input  wire               bd_fcor_fq_pop,
    output wire               bd_fcor_fq_head,
    output wire               bd_fcor_fq_empty,
    output wire               bd_fcor_fq_full,
    output reg  [COUNT_W-1:0] bd_fcor_fq_count
);

  reg  [  DEPTH-1:0] flags;
  reg  [  DEPTH-1:0] flags_next;
  reg  [COUNT_W-1:0] count_next;
  wire               pop;
  wire               push;

  assign bd_fcor_fq_empty = bd_fcor_fq_count == {COUNT_W{1'b0}};
  assign bd_fcor_fq_full = bd_fcor_fq_count == DEPTH[COUNT_W-1:0];
  assign bd_fcor_fq_head = !bd_fcor_fq_empty && flags[0];
  assign pop = bd_fcor_fq_pop && !bd_fcor_fq_empty;
  assign push = bd_fcor_fq_push && (!bd_fcor_fq_full || pop);

  // Shift out at the head and append at the tail
  always @(*) begin : l_next
    integer i;
    flags_next = flags;
    count_next = bd_fcor_fq_count;
    if (pop) begin
      flags_next = flags_next >> 1;
      count_next = count_next - 1'b1;
    end
    if (push) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (count_next == i[COUNT_W-1:0]) flags_next[i] = bd_fcor_fq_push_flag;
      end
      count_next = count_next + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags            <= {DEPTH{1'b0}};
      bd_fcor_fq_count <= {COUNT_W{1'b0}};
    end else begin
      flags            <= flags_next;
      bd_fcor_fq_count <= count_next;
    end
  end

endmodule
