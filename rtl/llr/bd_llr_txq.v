// Retry TX output queue

module bd_llr_txq #(
    parameter integer WIDTH = 1352
) (
    clk,
    rst_n,
    flush,
    pop,
    push_replay,
    replay_entry,
    push_live,
    live_entry,
    head_valid,
    head_entry,
    count
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire pop;
  input wire push_replay;
  input wire [WIDTH-1:0] replay_entry;
  input wire push_live;
  input wire [WIDTH-1:0] live_entry;
  output wire head_valid;
  output wire [WIDTH-1:0] head_entry;
  output reg [BD_LLR_QCNT_W-1:0] count;

  // Hold each entry in its own register, because an array this wide is inferred as a memory
  // that the flow refuses and no platform macro has the ports of a shift queue
  wire [WIDTH-1:0] entry[0:BD_LLR_QUEUE_DEPTH-1];

  // Shift out the taken head
  wire [BD_LLR_QCNT_W-1:0] kept = count - {{(BD_LLR_QCNT_W - 1) {1'b0}}, pop};
  wire [WIDTH-1:0] shifted[0:BD_LLR_QUEUE_DEPTH-1];

  genvar i;
  generate
    for (i = 0; i < BD_LLR_QUEUE_DEPTH; i = i + 1) begin : g_shift
      if (i < BD_LLR_QUEUE_DEPTH - 1) begin : g_mid
        assign shifted[i] = pop ? entry[i+1] : entry[i];
      end else begin : g_last
        assign shifted[i] = entry[i];
      end
    end
  endgenerate

  // Append the replay beat ahead of the live beat
  wire [WIDTH-1:0] first_in = push_replay ? replay_entry : live_entry;
  wire first_push = push_replay || push_live;
  wire second_push = push_replay && push_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {BD_LLR_QCNT_W{1'b0}};
    end else if (flush) begin
      count <= {BD_LLR_QCNT_W{1'b0}};
    end else begin
      count <= kept + {{(BD_LLR_QCNT_W - 1) {1'b0}}, first_push}
          + {{(BD_LLR_QCNT_W - 1) {1'b0}}, second_push};
    end
  end

  // Entry data needs no reset
  wire [BD_LLR_QCNT_W:0] kept_wide = {1'b0, kept};

  generate
    for (i = 0; i < BD_LLR_QUEUE_DEPTH; i = i + 1) begin : g_entry
      localparam [BD_LLR_QCNT_W:0] INDEX = i;
      reg [WIDTH-1:0] value;
      always @(posedge clk) begin
        if (INDEX < kept_wide) value <= shifted[i];
        else if (INDEX == kept_wide) value <= first_in;
        else if ((INDEX == kept_wide + 1'b1) && second_push) value <= live_entry;
      end
      assign entry[i] = value;
    end
  endgenerate

  assign head_valid = (count != {BD_LLR_QCNT_W{1'b0}});
  assign head_entry = entry[0];

endmodule
