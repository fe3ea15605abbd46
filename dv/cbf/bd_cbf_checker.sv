// Credit flow control checkers

module bd_cbf_tx_checker #(
    parameter int CLASSES = 8,
    parameter int CLASS_W = 3,
    parameter int SEGS    = 8,
    parameter int SEG_W   = 128,
    parameter int CNT_W   = 16,
    parameter int BUF_W   = 15,
    parameter int HELD_W  = 17,
    parameter int UNITS_W = 7
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cfg_credit_en,
    input logic                    tx_valid,
    input logic                    tx_ready,
    input logic [        SEGS-1:0] tx_sop,
    input logic [SEGS*CLASS_W-1:0] tx_class,
    input logic                    bd_llr_tx_ready,
    input logic                    bd_cbf_tx_valid,
    input logic [  SEGS*SEG_W-1:0] bd_cbf_tx_data,
    input logic [        SEGS-1:0] bd_cbf_tx_sop,
    input logic [        SEGS-1:0] bd_cbf_tx_eop,
    input logic [SEGS*CLASS_W-1:0] bd_cbf_tx_class,
    input logic                    bd_llr_tx_init_done,
    input logic                    retry_start_discard,
    input logic [       CNT_W-1:0] charged_q          [CLASSES],
    input logic [       CNT_W-1:0] released_q         [CLASSES],
    input logic [       BUF_W-1:0] buf_q              [CLASSES],
    input logic [      HELD_W-1:0] held_q             [CLASSES],
    input logic [      HELD_W-1:0] adjust_s2          [CLASSES],
    input logic [     UNITS_W-1:0] refund_s2          [CLASSES],
    input logic [      HELD_W-1:0] pending_units      [CLASSES],
    input logic                    first_charged,
    input logic                    second_charged,
    input logic [     CLASS_W-1:0] first_class,
    input logic [     CLASS_W-1:0] second_class,
    input logic                    accept,
    input logic [     CLASSES-1:0] class_open_q,
    input logic [     CLASSES-1:0] tx_credit_ok
);

  localparam int FRAME_UNITS = 36;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic        [ CNT_W-1:0] held_side;
    logic        [ CNT_W-1:0] buffer_side;
    logic signed [HELD_W-1:0] balance;
    logic signed [HELD_W-1:0] charge;
    logic                     lowered;
    logic                     unguarded;
    logic        [ BUF_W-1:0] buf_before;

    // Held credit plus credit in flight equals the buffer. Terms still in the
    // update pipeline are added on the side that has not yet seen them.
    assign held_side   = held_q[c][CNT_W-1:0] + adjust_s2[c][CNT_W-1:0];
    assign buffer_side = CNT_W'(buf_q[c]) - (charged_q[c] - CNT_W'(refund_s2[c]) - released_q[c]);

    a_cbf_held_flight :
    assert property (@(posedge clk) disable iff (!rst_n) held_side == buffer_side);

    // A charge never takes the balance below zero. Charges of the beat taken
    // last cycle are still pending.
    assign balance = held_q[c] - pending_units[c];
    assign charge  = HELD_W'(FRAME_UNITS) * (HELD_W'(first_charged && first_class == c) +
        HELD_W'(second_charged && second_class == c));

    a_charge_covered :
    assert property (@(posedge clk) disable iff (!rst_n)
        (accept && cfg_credit_en) |-> (balance >= charge));

    // The balance of an open class stays at or above zero unless software
    // lowered the buffer size, or credit was off, since the session started
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lowered    <= 1'b0;
        buf_before <= '0;
        unguarded  <= 1'b0;
      end else begin
        buf_before <= buf_q[c];
        if (bd_llr_tx_init_done) lowered <= 1'b0;
        else if (buf_q[c] < buf_before) lowered <= 1'b1;
        if (bd_llr_tx_init_done) unguarded <= 1'b0;
        else if (!cfg_credit_en) unguarded <= 1'b1;
      end
    end

    a_balance_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        (cfg_credit_en && class_open_q[c] && !lowered && !unguarded) |-> (balance >= 0));

    // A lower buffer reaches the balance only after the flag was low for the
    // beat on the bus and for the next one
    logic [1:0] flag_before;
    logic       credit_before;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_before   <= '0;
        credit_before <= 1'b0;
      end else begin
        flag_before   <= {flag_before[0], tx_credit_ok[c]};
        credit_before <= cfg_credit_en;
      end
    end

    a_lower_after_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        (credit_before && (buf_q[c] < buf_before)) |-> (flag_before == 2'b00));
  end

  // Every start sent fits the balance of its class when its beat was taken, as proved by
  // formal-cbf under the same label
  logic taken_d;
  logic credit_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_d  <= 1'b0;
      credit_d <= 1'b0;
    end else begin
      taken_d  <= accept;
      credit_d <= cfg_credit_en;
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_sent
    logic signed [HELD_W-1:0] balance_d;
    logic signed [HELD_W-1:0] sent_units;
    logic        [       2:0] sent;

    always_ff @(posedge clk) balance_d <= held_q[c] - pending_units[c];

    always_comb begin
      sent = 3'd0;
      for (int s = 0; s < SEGS; s++) begin
        if (bd_cbf_tx_sop[s] && bd_cbf_tx_class[CLASS_W*s+:CLASS_W] == CLASS_W'(c))
          sent = sent + 3'd1;
      end
    end

    assign sent_units = HELD_W'(FRAME_UNITS) * HELD_W'(sent);

    a_cbf_start_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken_d && credit_d && bd_cbf_tx_valid |-> balance_d >= sent_units);
  end

  // No start of a gated or low class leaves the unit
  for (genvar s = 0; s < SEGS; s++) begin : g_seg
    logic        [CLASS_W-1:0] seg_class;
    logic signed [ HELD_W-1:0] seg_balance;
    assign seg_class   = tx_class[CLASS_W*s+:CLASS_W];
    assign seg_balance = held_q[seg_class] - pending_units[seg_class];

    a_gated_start_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tx_valid && bd_llr_tx_ready && tx_sop[s] && cfg_credit_en && !class_open_q[seg_class])
        |=> !bd_cbf_tx_sop[s]);

    a_low_start_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (tx_valid && bd_llr_tx_ready && tx_sop[s] && cfg_credit_en &&
         (seg_balance < FRAME_UNITS)) |=> !bd_cbf_tx_sop[s]);
  end

  // Ready follows retry, and no beat is taken in reset
  a_ready_from_retry :
  assert property (@(posedge clk) tx_ready |-> bd_llr_tx_ready);

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_ready);

  // No beat is taken in the cycle of a session start
  a_no_take_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) bd_llr_tx_init_done |-> !tx_ready);

  // The output beat is held while retry is not ready, except that a retry
  // session start discards its starts. A session start with retry off keeps it.
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bd_cbf_tx_valid && !bd_llr_tx_ready && !retry_start_discard) |=> bd_cbf_tx_valid && $stable(
      bd_cbf_tx_sop
  ) && $stable(
      bd_cbf_tx_eop
  ) && $stable(
      bd_cbf_tx_data
  ));

  a_output_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bd_cbf_tx_valid && !bd_llr_tx_ready && retry_start_discard) |=> (bd_cbf_tx_sop == '0));

  // At most two starts leave in a beat
  a_output_starts :
  assert property (@(posedge clk) disable iff (!rst_n) bd_cbf_tx_valid |-> ($countones(
      bd_cbf_tx_sop
  ) <= 2));

endmodule

module bd_cbf_rx_checker #(
    parameter int CLASSES = 8,
    parameter int CLASS_W = 3,
    parameter int CNT_W   = 16,
    parameter int BUF_W   = 15
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [CLASSES*BUF_W-1:0] cfg_cbf_rx_buf,
    input logic                     cr_release_valid,
    input logic [      CLASS_W-1:0] cr_release_class,
    input logic [      CLASSES-1:0] cr_drained,
    input logic                     bd_llr_rx_reset_mark,
    input logic                     bd_llr_cr_sent,
    input logic [      CLASS_W-1:0] bd_llr_cr_sent_class,
    input logic                     bd_cbf_cr_due,
    input logic                     bd_cbf_cr_urgent,
    input logic [      CLASS_W-1:0] bd_cbf_cr_class,
    input logic [        CNT_W-1:0] bd_cbf_cr_count,
    input logic                     bd_cbf_hold_init_ack,
    input logic                     bd_cbf_alarm_overflow,
    input logic                     release_valid_s1,
    input logic                     rebase,
    input logic [        CNT_W-1:0] delivered_q          [CLASSES],
    input logic [        CNT_W-1:0] released_q           [CLASSES],
    input logic [      CLASSES-1:0] offered
);

  // Track the end mark and the drained inputs independently of the design
  logic               mark_seen;
  logic [CLASSES-1:0] drained_seen;
  logic               started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_seen    <= 1'b0;
      drained_seen <= '0;
      started      <= 1'b0;
    end else begin
      started <= 1'b1;
      if (bd_llr_rx_reset_mark) mark_seen <= 1'b1;
      if (mark_seen) drained_seen <= drained_seen | cr_drained;
    end
  end

  // INIT_ACK is withheld until every class was seen drained
  a_hold_until_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started && !(&drained_seen)) |-> bd_cbf_hold_init_ack);

  // Releases of a class not yet seen drained are ignored
  a_release_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cr_release_valid && !drained_seen[cr_release_class]) |=> !release_valid_s1);

  // Candidate rules
  a_urgent_is_due :
  assert property (@(posedge clk) disable iff (!rst_n) bd_cbf_cr_urgent |-> bd_cbf_cr_due);

  a_count_is_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_cbf_cr_count == released_q[bd_cbf_cr_class]);

  a_changed_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offered != '0) |-> (bd_cbf_cr_due && offered[bd_cbf_cr_class]));

  // A sent class leaves the turn unless it is the only one changed
  a_turn_moves :
  assert property (@(posedge clk) disable iff (!rst_n) (bd_llr_cr_sent && ($countones(
      offered
  ) > 1) && offered[bd_llr_cr_sent_class]) |=> (bd_cbf_cr_class != $past(
      bd_llr_cr_sent_class
  )));

  // An offered class is sent before 17 counts of other classes, however many
  // classes stay low
  for (genvar c = 0; c < CLASSES; c++) begin : g_wait
    logic [4:0] others;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) others <= '0;
      else if (!offered[c] || (bd_llr_cr_sent && bd_llr_cr_sent_class == c)) others <= '0;
      else if (bd_llr_cr_sent && others != 5'd31) others <= others + 5'd1;
    end

    a_offered_sent :
    assert property (@(posedge clk) disable iff (!rst_n) others <= 5'd16);
  end

  // Rebase clears every delivered count
  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [CNT_W-1:0] occupancy;
    assign occupancy = delivered_q[c] - released_q[c];

    a_rebase_clears :
    assert property (@(posedge clk) disable iff (!rst_n) rebase |=> (delivered_q[c] == '0));

    // The alarm follows occupancy over the buffer
    a_overflow_alarm :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!occupancy[CNT_W-1] && (occupancy[CNT_W-2:0] > cfg_cbf_rx_buf[BUF_W*c+:BUF_W]))
        |=> bd_cbf_alarm_overflow);
  end

endmodule
