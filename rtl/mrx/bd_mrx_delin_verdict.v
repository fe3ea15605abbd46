// MAC receive bypass verdict queue

module bd_mrx_delin_verdict (
    clk,
    rst_n,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad,
    bd_mrx_verdict_need,
    bd_mrx_verdict_head_bad,
    bd_mrx_verdict_bad_now
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer FILL_W = BD_MRX_VERDICT_FILL_W;

  input wire clk;
  input wire rst_n;

  // verdicts from the corrector, one a bypass codeword
  input wire bd_cdc_verdict_valid;
  input wire bd_cdc_verdict_bad;

  // first beat of a bypass codeword and the verdict it takes
  input wire bd_mrx_verdict_need;
  output wire bd_mrx_verdict_head_bad;
  output wire bd_mrx_verdict_bad_now;

  // Verdicts wait here for the first beat of their codeword
  reg  [BD_MRX_VERDICT_DEPTH-1:0] verdict_q;
  reg  [              FILL_W-1:0] verdict_fill;
  reg                             cw_bad;
  wire                            need = bd_mrx_verdict_need;
  wire                            q_empty = (verdict_fill == {FILL_W{1'b0}});
  wire                            head_bad = q_empty ? bd_cdc_verdict_bad : verdict_q[0];
  wire                            bad_now = need ? head_bad : cw_bad;
  wire                            q_pop = need & ~q_empty;
  wire                            q_push = bd_cdc_verdict_valid & ~(need & q_empty);

  reg  [BD_MRX_VERDICT_DEPTH-1:0] verdict_shift;
  reg  [              FILL_W-1:0] verdict_fill_n;
  always @(*) begin
    verdict_shift  = q_pop ? {1'b0, verdict_q[BD_MRX_VERDICT_DEPTH-1:1]} : verdict_q;
    verdict_fill_n = verdict_fill - {{(FILL_W - 1) {1'b0}}, q_pop};
    if (q_push) begin
      verdict_shift[verdict_fill_n[FILL_W-2:0]] = bd_cdc_verdict_bad;
      verdict_fill_n = verdict_fill_n + {{(FILL_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= {BD_MRX_VERDICT_DEPTH{1'b0}};
      verdict_fill <= {FILL_W{1'b0}};
      cw_bad       <= 1'b0;
    end else begin
      verdict_q    <= verdict_shift;
      verdict_fill <= verdict_fill_n;
      if (need) cw_bad <= head_bad;
    end
  end

  assign bd_mrx_verdict_head_bad = head_bad;
  assign bd_mrx_verdict_bad_now  = bad_now;

endmodule
