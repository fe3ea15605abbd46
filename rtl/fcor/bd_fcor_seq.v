// fcor codeword numbers and banks

module bd_fcor_seq (
    input  wire clk,
    input  wire rst_n,
    input  wire bd_fsyn_raw_valid,
    input  wire bd_fsyn_raw_cw_start,
    input  wire bd_fsyn_syn_valid,
    input  wire bd_fkes_valid,
    input  wire bd_fsyn_dly_valid,
    input  wire bd_fsyn_dly_cw_start,
    output wire bd_fcor_sq_kes_bank,
    output reg  bd_fcor_sq_rd_hit,
    output reg  bd_fcor_sq_rd_bank
);

  // Numbers run modulo 128, past the 76 lines that the buffer holds at 20 symbols a cycle, so
  // no start between a cut codeword and the next whole one can bring its number round again.
  localparam integer SEQ_W = 7;
  localparam integer TAG_W = SEQ_W + 1;
  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;

  reg  [      SEQ_W-1:0] raw_seq;
  reg  [      SEQ_W-1:0] open_seq;
  reg  [      SEQ_W-1:0] syn_seq;
  reg  [      SEQ_W-1:0] dly_seq;
  reg                    syn_bank;
  reg  [DEPTH*TAG_W-1:0] tags;
  reg  [        PTR_W:0] wr_ptr;
  reg  [        PTR_W:0] rd_ptr;
  wire                   raw_start;
  wire                   dly_start;
  wire                   pop;
  reg  [        PTR_W:0] wr_ptr_next;
  reg  [        PTR_W:0] rd_ptr_next;
  reg  [      SEQ_W-1:0] dly_seq_next;
  reg  [      TAG_W-1:0] head_next;
  wire                   unused_kes_empty;
  wire                   unused_kes_full;
  wire [            3:0] unused_kes_count;

  assign raw_start = bd_fsyn_raw_valid && bd_fsyn_raw_cw_start;
  assign dly_start = bd_fsyn_dly_valid && bd_fsyn_dly_cw_start;

  // Number the codewords on the raw tap
  // Syndromes come out one cycle after the line that holds the last symbol, and they belong to
  // the codeword open before that line, so its number is read one cycle late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_seq  <= {SEQ_W{1'b0}};
      open_seq <= {SEQ_W{1'b0}};
      syn_seq  <= {SEQ_W{1'b0}};
    end else begin
      if (raw_start) begin
        raw_seq  <= raw_seq + 1'b1;
        open_seq <= raw_seq;
      end
      syn_seq <= open_seq;
    end
  end

  // Give each whole codeword the other bank
  // Only codewords whose syndromes complete take a bank, so a cut codeword costs no bank and
  // the codeword after next still writes only after this one has been read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_bank <= 1'b0;
    else if (bd_fsyn_syn_valid) syn_bank <= ~syn_bank;
  end

  // Carry the bank past the solver
  bd_fcor_flagq #(
      .DEPTH  (DEPTH),
      .COUNT_W(4)
  ) u_kes_q (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fcor_fq_push     (bd_fsyn_syn_valid),
      .bd_fcor_fq_push_flag(syn_bank),
      .bd_fcor_fq_pop      (bd_fkes_valid),
      .bd_fcor_fq_head     (bd_fcor_sq_kes_bank),
      .bd_fcor_fq_empty    (unused_kes_empty),
      .bd_fcor_fq_full     (unused_kes_full),
      .bd_fcor_fq_count    (unused_kes_count)
  );

  // Queue the number and bank of each whole codeword for the buffer output
  always @(posedge clk or negedge rst_n) begin : l_push
    integer i;
    if (!rst_n) begin
      tags   <= {DEPTH * TAG_W{1'b0}};
      wr_ptr <= {(PTR_W + 1) {1'b0}};
    end else if (bd_fsyn_syn_valid) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (wr_ptr[PTR_W-1:0] == i[PTR_W-1:0]) tags[TAG_W*i+:TAG_W] <= {syn_seq, syn_bank};
      end
      wr_ptr <= wr_ptr_next;
    end
  end

  // Match the next codeword to leave the buffer against the oldest whole one
  // The match is registered ahead of the start, because the bank engines and the line select
  // hang off it. A codeword without a match was cut, so it reads no bank and is poisoned.
  assign pop = dly_start && bd_fcor_sq_rd_hit;

  always @(*) begin
    wr_ptr_next  = wr_ptr + {{PTR_W{1'b0}}, bd_fsyn_syn_valid};
    rd_ptr_next  = rd_ptr + {{PTR_W{1'b0}}, pop};
    dly_seq_next = dly_seq + {{(SEQ_W - 1) {1'b0}}, dly_start};
    if (bd_fsyn_syn_valid && wr_ptr == rd_ptr_next) begin
      head_next = {syn_seq, syn_bank};
    end else begin
      head_next = tags[TAG_W*rd_ptr_next[PTR_W-1:0]+:TAG_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_seq            <= {SEQ_W{1'b0}};
      rd_ptr             <= {(PTR_W + 1) {1'b0}};
      bd_fcor_sq_rd_hit  <= 1'b0;
      bd_fcor_sq_rd_bank <= 1'b0;
    end else begin
      dly_seq            <= dly_seq_next;
      rd_ptr             <= rd_ptr_next;
      bd_fcor_sq_rd_hit  <= wr_ptr_next != rd_ptr_next && head_next[TAG_W-1:1] == dly_seq_next;
      bd_fcor_sq_rd_bank <= head_next[0];
    end
  end

endmodule
