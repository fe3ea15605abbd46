// Retry message composer

module bd_llr_msg (
    clk,
    rst_n,
    retry_on,
    rx_up,
    rx_start,
    link_session,
    cfg_llr_ack_frames,
    cfg_llr_ack_time,
    cfg_llr_nack_resend,
    cfg_llr_refresh,
    expected,
    advance,
    ev_dup,
    ev_future,
    ev_corrupt,
    uncorr,
    init_due,
    tx_epoch,
    init_ack_due,
    rx_epoch,
    bd_cbf_hold_init_ack,
    bd_cbf_cr_due,
    bd_cbf_cr_urgent,
    bd_cbf_cr_class,
    bd_cbf_cr_count,
    bd_cbf_cr_ahead,
    bd_llr_msg_valid,
    bd_llr_msg_data,
    bd_llr_msg_urgent,
    bd_llr_msg_nack,
    bd_pcs_msg_ready,
    bd_llr_cr_sent,
    bd_llr_cr_sent_class,
    bd_llr_cr_sent_count,
    bd_llr_cr_sent_ahead,
    bd_llr_refresh,
    init_sent,
    init_ack_sent,
    ev_nack_sent,
    ev_init_sent
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire retry_on;
  input wire rx_up;
  input wire rx_start;
  input wire link_session;
  input wire [BD_LLR_ACK_FRAMES_W-1:0] cfg_llr_ack_frames;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_ack_time;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_nack_resend;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_refresh;
  input wire [BD_SEQ_W-1:0] expected;
  input wire [1:0] advance;
  input wire [BD_LLR_SEG_W:0] ev_dup;
  input wire ev_future;
  input wire ev_corrupt;
  input wire uncorr;
  input wire init_due;
  input wire [BD_MSG_EPOCH_W-1:0] tx_epoch;
  input wire init_ack_due;
  input wire [BD_MSG_EPOCH_W-1:0] rx_epoch;
  input wire bd_cbf_hold_init_ack;
  input wire bd_cbf_cr_due;
  input wire bd_cbf_cr_urgent;
  input wire [BD_CLASS_W-1:0] bd_cbf_cr_class;
  input wire [BD_MSG_COUNT_W-1:0] bd_cbf_cr_count;
  input wire bd_cbf_cr_ahead;
  output reg bd_llr_msg_valid;
  output wire [BD_MSG_W-1:0] bd_llr_msg_data;
  output reg bd_llr_msg_urgent;
  output reg bd_llr_msg_nack;
  input wire bd_pcs_msg_ready;
  output reg bd_llr_cr_sent;
  output reg [BD_CLASS_W-1:0] bd_llr_cr_sent_class;
  output reg [BD_MSG_COUNT_W-1:0] bd_llr_cr_sent_count;
  output reg bd_llr_cr_sent_ahead;
  output wire bd_llr_refresh;
  output wire init_sent;
  output wire init_ack_sent;
  output reg ev_nack_sent;
  output reg ev_init_sent;

  wire active = retry_on && rx_up;

  // Loss events: every uncorrectable pulse, a bad end or a future frame when no
  // NACK is outstanding, and every expiry of the resend timer
  reg [BD_MSG_EVENT_W-1:0] event_number;
  reg nack_due;
  reg nack_out;
  reg nack_resend;
  reg [BD_LLR_TIMER_W-1:0] resend_timer;
  wire resend_fire = nack_out && (resend_timer >= cfg_llr_nack_resend);
  wire loss_new = uncorr || ((ev_future || ev_corrupt) && !nack_out);
  wire loss = active && (loss_new || resend_fire);

  // ACK coalescing
  reg [BD_SEQ_W-1:0] acked;
  reg ack_due;
  reg [BD_LLR_TIMER_W-1:0] ack_timer;
  reg [BD_LLR_TIMER_W-1:0] refresh_timer;
  reg refresh_hit;
  reg [3:0] refresh_left;
  wire [BD_SEQ_W-1:0] unacked = expected - acked;
  wire unacked_any = (unacked != {BD_SEQ_W{1'b0}});
  wire ack_frames_hit = unacked_any && (unacked >= {4'd0, cfg_llr_ack_frames});
  wire ack_time_hit = unacked_any && (ack_timer >= cfg_llr_ack_time);
  // A refresh round starts every LLR_REFRESH cycles, busy or not, and sends one
  // ACK_CREDIT for each class. The credit unit offers every class once at the
  // start of a round, so a class whose last count was lost is repeated even
  // while the counts of other classes keep changing. A round that has not
  // finished when the next one starts is started again. The compare with the
  // round length is made a cycle ahead, on the next timer value, and only the
  // session flag follows it.
  wire refresh_on = retry_on ? rx_up : link_session;
  wire refresh_due = refresh_on && (refresh_left != 4'd0);
  wire refresh_start = refresh_on && refresh_hit;
  wire [BD_LLR_TIMER_W-1:0] refresh_timer_next =
      (!refresh_on || refresh_start) ? {BD_LLR_TIMER_W{1'b0}} : refresh_timer + 1'b1;
  wire credit_want = (active && ack_due) || refresh_due || bd_cbf_cr_due;

  // Pick one message: NACK, INIT_ACK, INIT, then ACK_CREDIT. The offer is
  // registered, so the PCS ready and the credit unit's candidate reach no
  // output through gates. A count is not picked while the credit unit takes
  // the last one, because its candidate moves on only a cycle later.
  // A NACK or a count is offered only while its session is up, so no offer
  // of a session that a link drop ended is left over when the link returns.
  wire pick_nack = nack_due && active;
  wire pick_init_ack = !pick_nack && init_ack_due && !bd_cbf_hold_init_ack;
  wire pick_init = !pick_nack && !pick_init_ack && init_due;
  wire pick_credit = !pick_nack && !pick_init_ack && !pick_init && credit_want && refresh_on && !bd_llr_cr_sent;
  wire pick_any = pick_nack || pick_init_ack || pick_init || pick_credit;

  reg offer_init_ack;
  reg offer_init;
  reg offer_credit;
  reg offer_ahead;
  wire accept = bd_llr_msg_valid && bd_pcs_msg_ready;
  wire credit_sent = accept && offer_credit;
  wire nack_sent = accept && bd_llr_msg_nack;
  reg [BD_MSG_W-1:0] offer_data;
  wire [BD_MSG_EVENT_W-1:0] offer_event = offer_data[BD_LLR_PL_EVENT+:BD_MSG_EVENT_W];

  // An ACK_CREDIT or NACK carries E as it stands when the PCS takes it. E is a
  // register, so this adds one mux behind the offer and no path from an input.
  wire offer_seq = offer_credit || bd_llr_msg_nack;

  assign bd_llr_msg_data = offer_seq ? {
    offer_data[BD_MSG_W-1:BD_LLR_PL_SEQ+BD_SEQ_W], expected, offer_data[BD_LLR_PL_SEQ-1:0]
  } : offer_data;

  assign bd_llr_refresh = refresh_start;
  assign init_sent = accept && offer_init;
  assign init_ack_sent = accept && offer_init_ack;

  // Build the next offer
  reg [BD_MSG_W-1:0] pick_data;
  reg pick_urgent;

  always @(*) begin
    pick_data   = {BD_MSG_W{1'b0}};
    pick_urgent = 1'b1;
    if (pick_nack) begin
      pick_data[BD_LLR_PL_KIND+:4] = BD_MSG_NACK;
      pick_data[BD_LLR_PL_EVENT+:BD_MSG_EVENT_W] = event_number;
      // A resend asks the PCS to wait while slot debt is owed
      pick_urgent = !nack_resend;
    end else if (pick_init_ack) begin
      pick_data[BD_LLR_PL_KIND+:4] = BD_MSG_INIT_ACK;
      pick_data[BD_LLR_PL_EPOCH+:BD_MSG_EPOCH_W] = rx_epoch;
    end else if (pick_init) begin
      pick_data[BD_LLR_PL_KIND+:4] = BD_MSG_INIT;
      pick_data[BD_LLR_PL_EPOCH+:BD_MSG_EPOCH_W] = tx_epoch;
    end else begin
      pick_data[BD_LLR_PL_KIND+:4] = BD_MSG_ACK_CREDIT;
      pick_data[BD_LLR_PL_CLASS+:BD_CLASS_W] = bd_cbf_cr_class;
      pick_data[BD_LLR_PL_COUNT+:BD_MSG_COUNT_W] = bd_cbf_cr_count;
      // Only a class whose credit may run out forces a slot
      pick_urgent = bd_cbf_cr_urgent;
    end
  end

  // Offer it from a register. The cycle after a message is taken offers
  // nothing, so nothing is offered twice before the state behind it moves.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_llr_msg_valid <= 1'b0;
      bd_llr_msg_nack <= 1'b0;
      bd_llr_msg_urgent <= 1'b0;
      offer_init_ack <= 1'b0;
      offer_init <= 1'b0;
      offer_credit <= 1'b0;
      offer_ahead <= 1'b0;
      bd_llr_cr_sent <= 1'b0;
      bd_llr_cr_sent_ahead <= 1'b0;
      ev_init_sent <= 1'b0;
    end else begin
      bd_llr_msg_valid <= pick_any && !accept;
      bd_llr_msg_nack <= pick_nack && !accept;
      bd_llr_msg_urgent <= pick_urgent;
      offer_init_ack <= pick_init_ack && !accept;
      offer_init <= pick_init && !accept;
      offer_credit <= pick_credit && !accept;
      offer_ahead <= bd_cbf_cr_ahead;
      bd_llr_cr_sent <= credit_sent;
      bd_llr_cr_sent_ahead <= offer_ahead;
      ev_init_sent <= init_sent;
    end
  end

  // Message fields need no reset
  always @(posedge clk) begin
    offer_data <= pick_data;
    bd_llr_cr_sent_class <= offer_data[BD_LLR_PL_CLASS+:BD_CLASS_W];
    bd_llr_cr_sent_count <= offer_data[BD_LLR_PL_COUNT+:BD_MSG_COUNT_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_number <= {BD_MSG_EVENT_W{1'b0}};
      nack_due <= 1'b0;
      nack_out <= 1'b0;
      nack_resend <= 1'b0;
      resend_timer <= {BD_LLR_TIMER_W{1'b0}};
      acked <= {BD_SEQ_W{1'b0}};
      ack_due <= 1'b0;
      ack_timer <= {BD_LLR_TIMER_W{1'b0}};
      refresh_timer <= {BD_LLR_TIMER_W{1'b0}};
      refresh_hit <= 1'b0;
      refresh_left <= 4'd0;
      ev_nack_sent <= 1'b0;
    end else begin
      ev_nack_sent <= nack_sent;

      // NACK state
      if (!active || rx_start) begin
        event_number <= {BD_MSG_EVENT_W{1'b0}};
        nack_due <= 1'b0;
        nack_out <= 1'b0;
        nack_resend <= 1'b0;
        resend_timer <= {BD_LLR_TIMER_W{1'b0}};
      end else if (loss) begin
        event_number <= event_number + 1'b1;
        nack_due <= 1'b1;
        nack_out <= 1'b1;
        nack_resend <= !loss_new;
        resend_timer <= {BD_LLR_TIMER_W{1'b0}};
      end else begin
        // A NACK offered before the latest loss event leaves that one due
        if (nack_sent && offer_event == event_number) nack_due <= 1'b0;
        if (advance != 2'd0) nack_out <= 1'b0;
        if (nack_out && advance == 2'd0) resend_timer <= resend_timer + 1'b1;
        else resend_timer <= {BD_LLR_TIMER_W{1'b0}};
      end

      // ACK state
      if (!active || rx_start) begin
        acked <= {BD_SEQ_W{1'b0}};
        ack_due <= 1'b0;
        ack_timer <= {BD_LLR_TIMER_W{1'b0}};
      end else if (credit_sent) begin
        acked <= expected;
        ack_due <= (ev_dup != {(BD_LLR_SEG_W + 1) {1'b0}});
        ack_timer <= {BD_LLR_TIMER_W{1'b0}};
      end else begin
        ack_due <= ack_due || ack_frames_hit || ack_time_hit || (ev_dup != {(BD_LLR_SEG_W + 1) {1'b0}});
        if (unacked_any) ack_timer <= ack_timer + 1'b1;
        else ack_timer <= {BD_LLR_TIMER_W{1'b0}};
      end

      // Refresh timer
      refresh_timer <= refresh_timer_next;
      refresh_hit   <= (refresh_timer_next >= cfg_llr_refresh);
      if (!refresh_on) refresh_left <= 4'd0;
      else if (refresh_start) refresh_left <= BD_LLR_REFRESH_MSGS;
      else if (credit_sent && refresh_due) refresh_left <= refresh_left - 1'b1;
    end
  end

endmodule
