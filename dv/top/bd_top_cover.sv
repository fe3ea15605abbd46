// Port cover points

module bd_top_cover (
    input logic                                           clk_core,
    input logic                                           rst_core_n,
    input logic                                           clk_rx,
    input logic                                           rst_rx_n,
    // Decoder
    input logic                                           bd_fsyn_syn_valid,
    input logic                                           bd_fsyn_syn_marker,
    input logic                                           bd_fkes_valid,
    input logic [                                    4:0] bd_fkes_deg,
    input logic                                           bd_fkes_fail,
    input logic                                           bd_fsyn_dly_valid,
    input logic                                           bd_fsyn_dly_cw_start,
    input logic [                                    6:0] bd_fsyn_dly_cw_off,
    input logic                                           cfg_rx_bypass,
    // Lanes
    input logic                                           bd_lane_rx_valid,
    input logic                                           bd_lane_rx_cw_start,
    input logic [                                    6:0] bd_lane_rx_cw_off,
    input logic                                           bd_lane_rx_cw_marker,
    input logic                                           bd_lane_rx_align,
    input logic [                                    5:0] bd_lane_rx_skew,
    input logic                                           bd_lane_rx_skew_err,
    // Receive path into the MAC
    input logic                                           bd_cdc_valid,
    input logic [                                 1023:0] bd_cdc_words,
    input logic [                                   15:0] bd_cdc_ctrl,
    input logic [                                    3:0] bd_cdc_poison,
    input logic                                           bd_mrx_rx_valid,
    input logic [                                    7:0] bd_mrx_rx_eop,
    input logic [                                   23:0] bd_mrx_rx_status,
    input logic [                                   15:0] bd_mrx_rx_replay,
    input logic [                                    1:0] bd_mrx_ev_retry,
    // Retry
    input logic                                           bd_mtx_tx_ready,
    input logic                                           bd_llr_tx_valid,
    input logic [                                    7:0] bd_llr_tx_sop,
    input logic [                                   95:0] bd_llr_seq,
    input logic                                           bd_llr_abort,
    input logic [                                    3:0] bd_llr_ev_dup,
    input logic                                           bd_llr_ev_future,
    input logic                                           bd_llr_ev_replay,
    input logic                                           bd_llr_ev_nack_sent,
    input logic                                           bd_llr_ev_nack_taken,
    // Credits, client and stamps
    input logic                                           cfg_credit_en,
    input logic [                                    7:0] tx_credit_ok,
    input logic [                                    7:0] cr_drained,
    input logic                                           tx_valid,
    input logic                                           txts_valid,
    input logic [                                    1:0] txts_replay,
    input logic [                                    1:0] rx_ts_valid,
    input logic [                                    3:0] rx_ts_replay,
    input logic                                           rx_valid,
    input logic [                                    7:0] rx_sop,
    input logic [                                    7:0] rx_eop,
    input logic [                                   23:0] rx_status
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  localparam int SYMS = BD_LINE_SYMS;
  `include "bd_fkes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SKEW_MAX = 32;

  // Mark marker codewords through the solver, which has a fixed latency
  logic [BD_FKES_LAT-1:0] marker_pipe;
  always_ff @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) marker_pipe <= '0;
    else marker_pipe <= {marker_pipe[BD_FKES_LAT-2:0], bd_fsyn_syn_valid && bd_fsyn_syn_marker};
  end

  // Count the located errors of each codeword
  // Covergroup expansion leaves members unused, so UNUSEDSIGNAL is off
  // for the rest of the file
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_codeword_errors;
    coverpoint bd_fkes_deg {bins errors[] = {[0 : 15]};}
  endgroup
  cg_codeword_errors cg_codeword_errors_i = new;
  always @(posedge clk_rx) if (rst_rx_n && bd_fkes_valid && !bd_fkes_fail) cg_codeword_errors_i.sample();

  // Sample the start position of every codeword in the decoder line
  covergroup cg_codeword_phase;
    coverpoint bd_fsyn_dly_cw_off {
      bins phase[] = {0, 4, 8, 12, 16, 20, 24, 28, 32, 36, 40, 44, 48, 52, 56, 60, 64, 68, 72, 76, 80,
                      84, 88, 92, 96};
    }
  endgroup
  cg_codeword_phase cg_codeword_phase_i = new;
  always @(posedge clk_rx) begin
    if (rst_rx_n && bd_fsyn_dly_valid && bd_fsyn_dly_cw_start) cg_codeword_phase_i.sample();
  end

  cp_marker_15_errors :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_fkes_valid && marker_pipe[BD_FKES_LAT-1] && !bd_fkes_fail && bd_fkes_deg == 5'd15);

  // Lane skew at and past the limit
  cp_skew_max :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_align && bd_lane_rx_skew == 6'(SKEW_MAX));

  cp_skew_over :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n) bd_lane_rx_skew_err);

  // A marker codeword that starts in the last line of the codeword before it, at maximum skew
  cp_marker_last_cycle_max_skew :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_valid && bd_lane_rx_cw_start && bd_lane_rx_cw_marker && bd_lane_rx_cw_off != 7'd0
      && bd_lane_rx_align && bd_lane_rx_skew == 6'(SKEW_MAX));

  // Bypass switched while the lanes carry codewords
  cp_bypass_on_in_traffic :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_valid && cfg_rx_bypass && !$past(cfg_rx_bypass));

  cp_bypass_off_in_traffic :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_valid && !cfg_rx_bypass && $past(cfg_rx_bypass));

  // One domain in reset while the other carries traffic
  cp_reset_core_alone :
  cover property (@(posedge clk_rx) disable iff (!rst_rx_n) !rst_core_n && bd_lane_rx_valid);

  cp_reset_rx_alone :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) !rst_rx_n && tx_valid);

  // Segment fields of the client and MAC buses
  function automatic int count_status(input logic [7:0] eop, input logic [23:0] status, input logic [2:0] code);
    count_status = 0;
    for (int s = 0; s < 8; s++) if (eop[s] && status[3*s+:3] == code) count_status++;
  endfunction

  function automatic bit replay_lost(input logic [7:0] eop, input logic [23:0] status,
                                     input logic [15:0] replay);
    replay_lost = 0;
    for (int s = 0; s < 8; s++) begin
      if (eop[s] && status[3*s+:3] == BD_ST_POISON && replay[2*s+:2] != 2'd0) replay_lost = 1;
    end
  endfunction

  // An ACK and credit message in a poisoned block, which the MAC receiver must drop
  function automatic bit credit_in_poison(input logic [1023:0] words, input logic [15:0] ctrl,
                                          input logic [3:0] poison);
    credit_in_poison = 0;
    for (int w = 0; w < 16; w++) begin
      if (ctrl[w] && poison[w/4] && words[64*w+:4] == BD_T_MSG
          && words[64*w+8+BD_MSG_KIND_LSB+:4] == BD_MSG_ACK_CREDIT) begin
        credit_in_poison = 1;
      end
    end
  endfunction

  // Two frames end in one cycle, both with FCS errors
  cp_fcs_pair :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      rx_valid && count_status(rx_eop, rx_status, BD_ST_FCS) >= 2);

  cp_poisoned_delivered :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      rx_valid && count_status(rx_eop, rx_status, BD_ST_POISON) >= 1);

  cp_credit_lost_uncorrectable :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      bd_cdc_valid && credit_in_poison(bd_cdc_words, bd_cdc_ctrl, bd_cdc_poison));

  // Retry events
  cp_duplicate :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_ev_dup != 4'd0);

  cp_future :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_ev_future);

  cp_retry_end :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_mrx_ev_retry != 2'd0);

  cp_abort :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_abort);

  cp_rewind :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_ev_replay);

  cp_nack_sent :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_ev_nack_sent);

  cp_nack_taken :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) bd_llr_ev_nack_taken);

  cp_replay_lost_again :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      bd_mrx_rx_valid && replay_lost(bd_mrx_rx_eop, bd_mrx_rx_status, bd_mrx_rx_replay));

  // Sequence wrap at the MAC input: a start numbered 0 after one numbered 4095
  logic seen_last_seq;
  logic start_zero;
  always_comb begin
    start_zero = 0;
    for (int s = 0; s < 8; s++) begin
      if (bd_llr_tx_sop[s] && bd_llr_seq[BD_SEQ_W*s+:BD_SEQ_W] == '0) start_zero = 1;
    end
  end
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) seen_last_seq <= 0;
    else if (bd_llr_tx_valid && bd_mtx_tx_ready) begin
      for (int s = 0; s < 8; s++) begin
        if (bd_llr_tx_sop[s] && bd_llr_seq[BD_SEQ_W*s+:BD_SEQ_W] == '1) seen_last_seq <= 1;
      end
    end
  end

  cp_sequence_wrap :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      bd_llr_tx_valid && bd_mtx_tx_ready && seen_last_seq && start_zero);

  // Credit gating
  cp_class_gated :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      cfg_credit_en && tx_credit_ok != 8'hFF);

  cp_class_reopened :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      cfg_credit_en && (tx_credit_ok & ~$past(tx_credit_ok)) != 8'h00);

  // Core reset with a client frame open and frames held by the client
  function automatic int last_segment(input logic [7:0] marks);
    last_segment = -1;
    for (int s = 0; s < 8; s++) if (marks[s]) last_segment = s;
  endfunction

  logic rx_open;
  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) rx_open <= 0;
    else if (rx_valid && (rx_sop != 8'h00 || rx_eop != 8'h00)) begin
      rx_open <= last_segment(rx_sop) > last_segment(rx_eop);
    end
  end

  // The client holds frames from before a core reset while cr_drained is low, which the
  // interface allows only after the reset, so the frame open at the reset is kept until then
  logic open_q;
  logic open_at_reset;
  always_ff @(posedge clk_core) begin
    open_q <= rx_open;
    if (!rst_core_n && $past(rst_core_n)) open_at_reset <= open_q;
    else if (rst_core_n && cr_drained == 8'hFF) open_at_reset <= 0;
  end

  cp_core_reset_open :
  cover property (@(posedge clk_core) !rst_core_n && $past(rst_core_n) && open_q);

  cp_core_reset_held :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) cr_drained != 8'hFF);

  cp_core_reset_open_held :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) open_at_reset && cr_drained != 8'hFF);

  // Stamps of replayed copies
  cp_tx_stamp_replay :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) txts_valid && txts_replay != 2'd0);

  cp_rx_stamp_replay :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      (rx_ts_valid[0] && rx_ts_replay[1:0] != 2'd0) || (rx_ts_valid[1] && rx_ts_replay[3:2] != 2'd0));

endmodule

bind bd_port bd_top_cover u_top_cover (.*);
