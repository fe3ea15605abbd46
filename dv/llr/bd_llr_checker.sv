// Retry unit checker

module bd_llr_checker (
    input logic clk,
    input logic rst_n,
    input logic retry_on,
    input logic rx_cut_open,
    input logic rx_link_down,
    // client TX handshake
    input logic bd_cbf_tx_valid,
    input logic bd_llr_tx_ready,
    input logic client_hand,
    input logic client_open,
    input logic ready_link,
    // MAC TX handshake
    input logic bd_llr_tx_valid,
    input logic bd_mtx_tx_ready,
    input logic [7:0] bd_llr_tx_sop,
    input logic [7:0] bd_llr_tx_eop,
    input logic [1023:0] bd_llr_tx_data,
    input logic [95:0] bd_llr_seq,
    input logic [15:0] bd_llr_replay,
    input logic bd_llr_abort,
    // TX state
    input logic tx_live,
    input logic tx_flush,
    input logic tx_trigger,
    input logic tx_session_start,
    input logic [11:0] tx_seq_next,
    input logic [11:0] tx_seq_acked,
    input logic [10:0] tx_write_ptr,
    input logic [10:0] tx_tail_ptr,
    input logic tx_store,
    input logic tx_read,
    input logic [7:0] tx_store_sop,
    input logic tx_line_open,
    input logic [10:0] tx_replay_seq,
    input logic tx_nack_take,
    input logic tx_nack_early,
    input logic [7:0] tx_nack_event,
    input logic [1:0] tx_queue_count,
    input logic tx_start,
    input logic tx_steady_up,
    input logic [10:0] tx_read_addr,
    input logic tx_replay_table,
    input logic tx_nack_ok,
    input logic [4:0] tx_nack_newest,
    input logic [59:0] tx_nack_seq,
    input logic [2:0] tx_arrive_seg,
    // RX
    input logic bd_mrx_rx_valid,
    input logic [7:0] bd_mrx_rx_sop,
    input logic [23:0] bd_mrx_rx_status,
    input logic [95:0] bd_mrx_rx_seq,
    input logic rx_valid,
    input logic [7:0] rx_sop,
    input logic [7:0] rx_eop,
    input logic [23:0] rx_status,
    input logic [1:0] rx_ts_valid,
    input logic [5:0] rx_ts_seg,
    input logic bd_llr_rx_reset_mark,
    input logic rx_up,
    input logic msg_up,
    input logic rx_start,
    input logic rx_restart,
    input logic [11:0] rx_expected,
    // messages
    input logic bd_llr_msg_valid,
    input logic bd_llr_msg_nack,
    input logic [47:0] bd_llr_msg_data,
    input logic bd_pcs_msg_ready,
    input logic cr_sent,
    // refresh round
    input logic bd_llr_refresh,
    input logic refresh_on,
    input logic refresh_due
);

  localparam logic [11:0] WINDOW_MAX = 12'd2047;
  localparam logic [10:0] BUFFER_BEATS = 11'd1024;

  // Start beat and segment of every stored frame, kept apart from the design's own table
  logic [10:0] start_beat[2048];
  logic [2:0] start_seg[2048];
  logic [11:0] next_first;
  logic first_seen;
  logic [2:0] store_first;
  logic [2:0] store_second;

  always_comb begin
    store_first  = 3'd0;
    store_second = 3'd0;
    for (int s = 7; s >= 0; s--) begin
      if (tx_store_sop[s]) begin
        store_second = store_first;
        store_first  = 3'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_store && tx_store_sop != 8'd0) begin
      start_beat[tx_seq_next[10:0]] <= tx_write_ptr;
      start_seg[tx_seq_next[10:0]]  <= store_first;
      if ($countones(tx_store_sop) == 2) begin
        start_beat[tx_seq_next[10:0]+11'd1] <= tx_write_ptr;
        start_seg[tx_seq_next[10:0]+11'd1]  <= store_second;
      end
    end
  end

  // Window and buffer
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_on |-> (tx_seq_next - tx_seq_acked) <= WINDOW_MAX);

  a_buffer_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_on |-> (tx_write_ptr - tx_tail_ptr) <= BUFFER_BEATS);

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_store |-> (tx_write_ptr - tx_tail_ptr) < BUFFER_BEATS);

  a_tail_behind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_live && (tx_seq_next != tx_seq_acked) |->
      (start_beat[tx_seq_acked[10:0]] - tx_tail_ptr) < BUFFER_BEATS);

  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_store && tx_read));

  // With retry off, a client beat with no frame open is taken only for the link
  a_hand_link_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      !retry_on && client_hand && !client_open |-> ready_link);

  a_no_client_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) tx_read |-> !bd_llr_tx_ready);

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) tx_queue_count <= 2'd3);

  // MAC handshake: a beat waits unchanged unless a replay or drop empties the queue
  a_mtx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_llr_tx_valid && !bd_mtx_tx_ready && !tx_flush |=>
      bd_llr_tx_valid && $stable(
      bd_llr_tx_sop
  ) && $stable(
      bd_llr_tx_eop
  ) && $stable(
      bd_llr_seq
  ) && $stable(
      bd_llr_replay
  ) && $stable(
      bd_llr_tx_data
  ));

  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) bd_llr_abort |-> !bd_llr_tx_valid);

  a_abort_open :
  assert property (@(posedge clk) disable iff (!rst_n) bd_llr_abort |-> $past(tx_line_open));

  // Starts leave in sequence, or from the replay start after a rewind
  logic [7:0] take_sop;
  logic seq_ok;
  logic [11:0] walk;
  logic walk_any;

  assign take_sop = (bd_llr_tx_valid && bd_mtx_tx_ready) ? bd_llr_tx_sop : 8'd0;

  always_comb begin
    seq_ok = 1'b1;
    walk = next_first;
    walk_any = first_seen;
    for (int s = 0; s < 8; s++) begin
      if (take_sop[s]) begin
        if (walk_any && bd_llr_seq[12*s+:12] != walk) seq_ok = 1'b0;
        walk = bd_llr_seq[12*s+:12] + 12'd1;
        walk_any = 1'b1;
      end
    end
  end

  logic rewind;
  logic [10:0] rewind_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_first <= 12'd0;
      first_seen <= 1'b0;
      rewind <= 1'b0;
      rewind_seq <= 11'd0;
    end else if (tx_session_start) begin
      next_first <= 12'd0;
      first_seen <= 1'b1;
      rewind <= 1'b0;
    end else if (tx_trigger) begin
      first_seen <= 1'b0;
      rewind <= 1'b1;
      rewind_seq <= tx_replay_seq;
    end else if (take_sop != 8'd0) begin
      next_first <= walk;
      first_seen <= 1'b1;
      rewind <= 1'b0;
    end
  end

  logic [10:0] first_taken_seq;
  always_comb begin
    first_taken_seq = 11'd0;
    for (int s = 7; s >= 0; s--) if (take_sop[s]) first_taken_seq = bd_llr_seq[12*s+:11];
  end

  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n) !tx_trigger |-> seq_ok);

  a_replay_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind && !tx_trigger && take_sop != 8'd0 |-> first_taken_seq == rewind_seq);

  // One action per loss event at the sender: a number taken from the corrected path is newer
  // than the last, and one from the early path differs from it
  logic [7:0] last_taken;
  logic taken_any;
  logic [7:0] taken_ahead;
  assign taken_ahead = tx_nack_event - last_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken <= 8'd0;
      taken_any  <= 1'b0;
    end else if (tx_session_start) begin
      taken_any <= 1'b0;
    end else if (tx_nack_take) begin
      last_taken <= tx_nack_event;
      taken_any  <= 1'b1;
    end
  end

  a_event_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_nack_take && taken_any |-> taken_ahead != 8'd0 && (tx_nack_early || !taken_ahead[7]));

  // One NACK per loss event at the receiver
  logic [7:0] last_sent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_sent <= 8'd0;
    else if (rx_start) last_sent <= 8'd0;
    else if (bd_llr_msg_valid && bd_pcs_msg_ready && bd_llr_msg_nack)
      last_sent <= bd_llr_msg_data[23:16];
  end

  a_nack_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_llr_msg_valid && bd_pcs_msg_ready && bd_llr_msg_nack |-> bd_llr_msg_data[23:16] != last_sent);

  a_nack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_llr_msg_valid && bd_llr_msg_nack && !bd_pcs_msg_ready && msg_up && !rx_start |=>
      bd_llr_msg_valid && bd_llr_msg_nack);

  // RX: one cycle from the MAC, starts delivered in sequence while retry is on
  a_rx_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !bd_llr_rx_reset_mark |-> $past(
      bd_mrx_rx_valid
  ));

  // With retry off every frame passes with the MAC's status
  a_rx_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n) !retry_on && $past(
      !retry_on
  ) && !bd_llr_rx_reset_mark |-> rx_sop == ($past(
      bd_mrx_rx_valid
  ) ? $past(
      bd_mrx_rx_sop
  ) : 8'd0));

  // except that a frame open when the link fell, started after it or ended by ABORT ends with
  // error status
  for (genvar s = 0; s < 8; s++) begin : g_pass
    wire first_end = (rx_eop & ((8'd1 << s) - 8'd1)) == 8'd0;
    a_rx_pass_status :
    assert property (@(posedge clk) disable iff (!rst_n) !retry_on && $past(
        !retry_on
    ) && rx_valid && rx_eop[s] && !bd_llr_rx_reset_mark |-> rx_status[3*s+:3] == (($past(
        rx_cut_open
    ) && first_end || $past(
        rx_link_down
    ) || $past(
        bd_mrx_rx_status[3*s+:3]
    ) == 3'd4) ? 3'd5 : $past(
        bd_mrx_rx_status[3*s+:3]
    )));
  end

  logic [11:0] expect_seq;
  logic [11:0] expect_walk;
  logic order_ok;
  logic [95:0] seq_seen;

  always_ff @(posedge clk) seq_seen <= bd_mrx_rx_seq;

  always_comb begin
    order_ok = 1'b1;
    expect_walk = expect_seq;
    for (int s = 0; s < 8; s++) begin
      if (rx_valid && rx_sop[s] && seq_seen[12*s+:12] != expect_walk) order_ok = 1'b0;
      if (rx_valid && rx_eop[s] && (rx_status[3*s+:3] == 3'd0 || rx_status[3*s+:3] == 3'd5))
        expect_walk = expect_walk + 12'd1;
    end
  end

  logic rx_on_seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_seq <= 12'd0;
      rx_on_seen <= 1'b0;
    end else begin
      rx_on_seen <= retry_on && rx_up;
      if (rx_start) expect_seq <= 12'd0;
      else expect_seq <= expect_walk;
    end
  end

  a_rx_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_on && rx_on_seen && !bd_llr_rx_reset_mark |-> order_ok);

  // Stamps belong to a delivered start of the same beat
  for (genvar i = 0; i < 2; i++) begin : g_stamp
    a_stamp_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_ts_valid[i] |-> rx_valid && rx_sop[rx_ts_seg[3*i+:3]]);
  end

  // No transfer is offered to the client before the first cycle out of reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !bd_llr_tx_ready);

  // Sender properties proved by formal-llr-tx, under the same labels. They hold while the send
  // session is up, outside its first cycle.
  logic [11:0] tx_used;
  logic [10:0] tx_fill;
  logic tx_steady;
  logic [11:0] tx_picked;
  logic [11:0] tx_replay_full;
  logic tx_replay_first_d;
  logic [2:0] tx_replay_seg_d;

  assign tx_used   = tx_seq_next - tx_seq_acked;
  assign tx_fill   = tx_write_ptr - tx_tail_ptr;
  assign tx_steady = tx_steady_up && !tx_start;

  always_comb begin
    tx_picked = 12'd0;
    for (int n = 4; n >= 0; n--) if (tx_nack_newest[n]) tx_picked = tx_nack_seq[12*n+:12];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_replay_full <= 12'd0;
      tx_replay_first_d <= 1'b0;
      tx_replay_seg_d <= 3'd0;
    end else begin
      if (tx_trigger) tx_replay_full <= tx_nack_ok ? tx_picked : tx_seq_acked;
      tx_replay_first_d <= tx_replay_table && tx_read;
      tx_replay_seg_d   <= start_seg[tx_replay_full[10:0]];
    end
  end

  a_tx_window :
  assert property (@(posedge clk) disable iff (!rst_n) tx_steady |-> tx_used <= WINDOW_MAX);

  a_tx_fill :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fill <= BUFFER_BEATS);

  a_tx_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) tx_store |-> tx_fill < BUFFER_BEATS);

  a_tx_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_steady && tx_used != 12'd0 |-> (start_beat[tx_seq_acked[10:0]] - tx_tail_ptr) < tx_fill);

  a_tx_read_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_read |-> (tx_write_ptr - tx_read_addr - 11'd1) < BUFFER_BEATS);

  a_tx_nack_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_nack_ok |-> tx_replay_seq == tx_picked[10:0] && (tx_picked - tx_seq_acked) < tx_used);

  a_tx_replay_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_replay_table && tx_read |-> tx_read_addr == start_beat[tx_replay_full[10:0]]);

  a_tx_replay_seg :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_replay_first_d |-> tx_arrive_seg == tx_replay_seg_d);

  a_tx_ack_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      tx_session_start
  ) |-> (tx_seq_acked - $past(
      tx_seq_acked
  )) <= ($past(
      tx_seq_next
  ) - $past(
      tx_seq_acked
  )));

  // Receive properties proved by formal-llr-rx, under the same labels. E is counted from the
  // client bus: a delivered frame ended OK or ERROR with retry on, and not cut by a session
  // change, takes the next number. Starts delivered in a session's first cycle are cut.
  logic rxm_valid_d;
  logic [7:0] rxm_sop_d;
  logic rxm_retry_d;
  logic rxm_up_d;
  logic rxm_restart_d;
  logic rxm_start_d;
  logic [11:0] rxm_expected_d;
  logic [11:0] rxm_model;
  logic rxm_current;
  logic [11:0] rxm_frame_seq;
  logic rxm_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_valid_d <= 1'b0;
      rxm_sop_d <= 8'd0;
      rxm_retry_d <= 1'b0;
      rxm_up_d <= 1'b0;
      rxm_restart_d <= 1'b0;
      rxm_start_d <= 1'b0;
      rxm_expected_d <= 12'd0;
      rxm_first <= 1'b1;
    end else begin
      rxm_valid_d <= bd_mrx_rx_valid;
      rxm_sop_d <= bd_mrx_rx_sop;
      rxm_retry_d <= retry_on;
      rxm_up_d <= rx_up;
      rxm_restart_d <= rx_start || rx_restart;
      rxm_start_d <= rx_start;
      rxm_expected_d <= rx_expected;
      rxm_first <= 1'b0;
    end
  end

  logic rxm_numbered;
  logic [11:0] rxm_walk;
  logic rxm_walk_current;
  logic [11:0] rxm_walk_seq;
  logic rxm_start_ok;
  logic rxm_end_ok;

  assign rxm_numbered = rxm_retry_d && rxm_up_d && !rxm_start_d;

  always_comb begin
    rxm_walk = rxm_model;
    rxm_walk_current = rxm_current;
    rxm_walk_seq = rxm_frame_seq;
    rxm_start_ok = 1'b1;
    rxm_end_ok = 1'b1;
    for (int s = 0; s < 8; s++) begin
      if (rxm_valid_d && rxm_sop_d[s]) begin
        rxm_walk_current = rxm_numbered && rx_valid && rx_sop[s];
        rxm_walk_seq = seq_seen[12*s+:12];
      end
      if (rx_valid && !bd_llr_rx_reset_mark && rx_sop[s] && rxm_retry_d) begin
        rxm_start_ok = rxm_start_ok && rxm_up_d && (rxm_start_d || seq_seen[12*s+:12] == rxm_walk);
      end
      if (rx_valid && !bd_llr_rx_reset_mark && rx_eop[s]) begin
        if (rxm_walk_current && rxm_retry_d &&
            (rx_status[3*s+:3] == 3'd0 || rx_status[3*s+:3] == 3'd5)) begin
          rxm_end_ok = rxm_end_ok && (rxm_walk_seq == rxm_walk);
          rxm_walk   = rxm_walk + 12'd1;
        end
        rxm_walk_current = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_model <= 12'd0;
      rxm_current <= 1'b0;
      rxm_frame_seq <= 12'd0;
    end else begin
      rxm_model <= rxm_start_d ? 12'd0 : rxm_walk;
      rxm_current <= rxm_walk_current && !rxm_restart_d;
      rxm_frame_seq <= rxm_walk_seq;
    end
  end

  a_rx_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_start_ok);

  a_rx_once :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_end_ok);

  a_rx_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rxm_first && rxm_numbered |-> rxm_model == rxm_expected_d);

  a_rx_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rxm_first && !rxm_start_d |-> (rx_expected - rxm_expected_d) <= 12'd8);

  // Refresh round: the offer is registered, and nothing is offered in the cycle after a take or
  // while the credit unit takes the count sent last
  a_refresh_offers :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_due && !(bd_llr_msg_valid && bd_pcs_msg_ready) && !cr_sent |=> bd_llr_msg_valid);

  a_refresh_round :
  assert property (@(posedge clk) disable iff (!rst_n) bd_llr_refresh |=> refresh_due || !refresh_on);

endmodule
