// MAC transmit checker

module bd_mtx_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_valid,
    input logic       tx_ready,
    input logic [7:0] tx_sop,
    input logic [7:0] tx_eop,
    input logic       bd_pcs_req,
    input logic       bd_mtx_beat_valid,
    input logic [7:0] fifo_fill,
    input logic [5:0] merge_count,
    input logic [5:0] group_total,
    input logic [7:0] group_end,
    input logic       group_valid,
    input logic [6:0] tag_fill,
    input logic [1:0] fire,
    input logic       link_ok,
    input logic       link_next,
    input logic       client_in_frame,
    input logic       client_in_frame_next,
    input logic       mk_debt,
    input logic       slot_debt,
    input logic       msg_wait,
    input logic [7:0] debt_mk,
    input logic [7:0] debt_slot,
    input logic [1:0] share,
    input logic [4:0] filler,
    input logic       slot_debt_copy,
    input logic [4:0] filler_copy,
    input logic       slot_owed
);

  // Exactly two cycles from request to beat
  a_req_to_beat :
  assert property (@(posedge clk) disable iff (!rst_n) bd_pcs_req |-> ##2 bd_mtx_beat_valid);
  a_beat_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) bd_mtx_beat_valid |-> $past(bd_pcs_req, 2));

  // Client rules the design relies on
  a_client_limits :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> ($countones(
      tx_sop
  ) <= 2) && ($countones(
      tx_eop
  ) <= 2));

  // No transfer while in reset or while the link is down between frames
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_ready);
  a_ready_link_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!link_next && !client_in_frame_next) |=> !tx_ready);

  // A beat with no frame open is taken only while the link flag that judges it is up
  a_take_link_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && tx_ready && !client_in_frame) |-> link_ok);

  // Word buffer and lists stay inside their bounds
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill <= 8'd128);
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) merge_count <= 6'd36);
  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n) group_total <= 6'd36);
  a_two_ends :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid |-> $countones(group_end) <= 2);

  // Tag queue neither overflows nor fires without a tag
  a_tag_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fill <= 7'd64);
  a_fire_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) {5'd0, fire} <= tag_fill);

  // Debt grows only with a marker beat or a slot beat
  a_mk_debt_source :
  assert property (@(posedge clk) disable iff (!rst_n) (debt_mk > $past(debt_mk)) |-> $past(mk_debt));
  a_slot_debt_source :
  assert property (@(posedge clk) disable iff (!rst_n) (debt_slot > $past(debt_slot)) |-> $past(slot_debt));

  // Slot debt is paid only once the marker debt is paid
  a_marker_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (debt_slot < $past(debt_slot)) |-> (debt_mk == 8'd0 || $past(mk_debt)));

  // Filler words pay the debt while no message waits
  a_filler_pays :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!msg_wait && filler != 5'd0 && (debt_mk != 8'd0 || debt_slot != 8'd0) && !mk_debt && !slot_debt) |=>
      ({1'b0, debt_mk} + {1'b0, debt_slot} < $past({1'b0, debt_mk} + {1'b0, debt_slot})));

  // Credit slots are held back exactly while 16 or more slot words are owed
  a_slot_owed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_owed == (debt_slot >= 8'd16));

  // The count stage keeps exact copies of the slot beat and filler words
  a_debt_copies :
  assert property (@(posedge clk) disable iff (!rst_n) slot_debt_copy == slot_debt && filler_copy == filler);

  // The share count moves only while a message waits
  a_share_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(msg_wait) |-> (share == $past(share)));

endmodule

bind bd_mtx bd_mtx_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tx_valid            (tx_valid),
    .tx_ready            (tx_ready),
    .tx_sop              (tx_sop),
    .tx_eop              (tx_eop),
    .bd_pcs_req          (bd_pcs_req),
    .bd_mtx_beat_valid   (bd_mtx_beat_valid),
    .fifo_fill           (bd_mtx_fifo_fill),
    .merge_count         (bd_mtx_merge_count_s3),
    .group_total         (bd_mtx_group_total_s2),
    .group_end           (u_head.bd_mtx_in_end_s1),
    .group_valid         (u_head.bd_mtx_in_valid_s1),
    .tag_fill            (u_ts.tag_fill),
    .fire                (bd_fenc_ts_fire),
    .link_ok             (u_head.u_admit.u_in.link_ok),
    .link_next           (u_head.u_admit.u_in.link_next),
    .client_in_frame     (u_head.u_admit.u_in.client_in_frame),
    .client_in_frame_next(u_head.u_admit.u_in.client_in_frame_next),
    .mk_debt             (bd_lane_mk_debt),
    .slot_debt           (bd_mtx_slot_debt),
    .msg_wait            (bd_pcs_msg_wait),
    .debt_mk             (u_head.u_group.debt_mk),
    .debt_slot           (u_head.u_group.debt_slot),
    .share               (u_head.u_group.share),
    .filler              (bd_mtx_ev_filler),
    .slot_debt_copy      (u_head.u_group.slot_debt),
    .filler_copy         (u_head.u_group.filler_words),
    .slot_owed           (bd_mtx_slot_owed)
);
