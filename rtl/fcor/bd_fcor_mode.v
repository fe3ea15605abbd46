// fcor bypass mode control

module bd_fcor_mode (
    input  wire clk,
    input  wire rst_n,
    input  wire cfg_bypass,
    input  wire bd_fsyn_raw_valid,
    input  wire bd_fsyn_raw_cw_start,
    input  wire bd_fsyn_raw_cw_marker,
    input  wire bd_fsyn_dly_valid,
    input  wire bd_fsyn_dly_cw_start,
    input  wire bd_fsyn_syn_valid,
    input  wire bd_fsyn_syn_nz,
    input  wire bd_fkes_valid,
    output reg  bd_fcor_md_src_raw,
    output reg  bd_fcor_md_kill,
    output reg  bd_fcor_md_nostart,
    output reg  bd_fcor_md_hold,
    output wire bd_fcor_md_switch,
    output wire bd_fcor_md_skip,
    output wire bd_fcor_byp_valid,
    output wire bd_fcor_byp_bad
);

  localparam [1:0] ST_NORMAL = 2'd0;
  localparam [1:0] ST_BYPASS = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam integer CNT_W = 4;
  localparam integer KES_DEPTH = 8;

  reg  [      1:0] state;
  reg  [CNT_W-1:0] inflight;
  reg  [CNT_W-1:0] wait_count;
  wire             raw_start;
  wire             dly_start;
  wire             marker_start;
  wire             to_bypass;
  wire             to_normal;
  wire             reach;
  wire             raw_flag;
  reg              open_flag;
  reg              syn_flag;
  wire             unused_kes_empty;
  wire             unused_kes_full;
  wire [      3:0] unused_kes_count;

  assign raw_start = bd_fsyn_raw_valid && bd_fsyn_raw_cw_start;
  assign dly_start = bd_fsyn_dly_valid && bd_fsyn_dly_cw_start;
  assign marker_start = raw_start && bd_fsyn_raw_cw_marker;
  assign to_bypass = state == ST_NORMAL && marker_start && cfg_bypass;
  assign to_normal = state == ST_BYPASS && marker_start && !cfg_bypass;
  assign reach = state == ST_WAIT && dly_start && wait_count == {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign bd_fcor_md_switch = to_bypass;

  // Pick the line source for this cycle
  always @(*) begin
    bd_fcor_md_src_raw = 1'b0;
    bd_fcor_md_kill    = 1'b0;
    bd_fcor_md_nostart = 1'b0;
    bd_fcor_md_hold    = 1'b0;
    case (state)
      ST_NORMAL: begin
        bd_fcor_md_src_raw = to_bypass;
        bd_fcor_md_kill    = to_bypass;
      end
      ST_BYPASS: begin
        bd_fcor_md_src_raw = 1'b1;
        bd_fcor_md_nostart = to_normal;
      end
      default: begin
        bd_fcor_md_hold = !reach;
        bd_fcor_md_kill = reach;
      end
    endcase
  end

  // Count codewords between the raw tap and the buffer output
  // On the way back to normal, the codewords still in the buffer were already sent from the
  // raw tap, so the buffer output is ignored until the marker codeword of the switch leaves it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_NORMAL;
      inflight   <= {CNT_W{1'b0}};
      wait_count <= {CNT_W{1'b0}};
    end else begin
      inflight <= inflight + {{(CNT_W - 1) {1'b0}}, raw_start} - {{(CNT_W - 1) {1'b0}}, dly_start};
      case (state)
        ST_NORMAL: begin
          if (to_bypass) state <= ST_BYPASS;
        end
        ST_BYPASS: begin
          if (to_normal) begin
            state <= ST_WAIT;
            wait_count <= inflight + {{(CNT_W - 1) {1'b0}}, 1'b1} - {{(CNT_W - 1) {1'b0}}, dly_start};
          end
        end
        default: begin
          if (reach) state <= ST_NORMAL;
          else if (dly_start) wait_count <= wait_count - 1'b1;
        end
      endcase
    end
  end

  // Mark the codewords whose beats come from the raw tap
  assign raw_flag = to_bypass || (state == ST_BYPASS && !to_normal);

  // Keep the flag of the codeword open on the raw tap
  // Syndromes come out one cycle after the line that holds the last symbol, and they belong to
  // the codeword open before that line, so the flag is read one cycle late. A codeword cut by a
  // gap gets no syndromes, and the next start replaces its flag.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_flag <= 1'b0;
      syn_flag  <= 1'b0;
    end else begin
      if (raw_start) open_flag <= raw_flag;
      syn_flag <= open_flag;
    end
  end

  bd_fcor_flagq #(
      .DEPTH  (KES_DEPTH),
      .COUNT_W(4)
  ) u_kes_q (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bd_fcor_fq_push     (bd_fsyn_syn_valid),
      .bd_fcor_fq_push_flag(syn_flag),
      .bd_fcor_fq_pop      (bd_fkes_valid),
      .bd_fcor_fq_head     (bd_fcor_md_skip),
      .bd_fcor_fq_empty    (unused_kes_empty),
      .bd_fcor_fq_full     (unused_kes_full),
      .bd_fcor_fq_count    (unused_kes_count)
  );

  // Report the syndrome verdict of bypassed codewords
  // The verdict leaves unregistered, because it must cross ahead of its codeword's first beat
  // and every cycle here costs bypass latency on the core side.
  assign bd_fcor_byp_valid = bd_fsyn_syn_valid && syn_flag;
  assign bd_fcor_byp_bad   = bd_fsyn_syn_valid && syn_flag && bd_fsyn_syn_nz;

endmodule
