// MAC receive checker

module bd_mrx_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bd_cdc_valid,
    input logic        bd_cdc_first,
    input logic        bd_cdc_byp,
    input logic        bd_cdc_verdict_valid,
    input logic [ 2:0] verdict_fill,
    input logic [ 3:0] delin_count,
    input logic [ 6:0] fifo_fill,
    input logic        fifo_cut,
    input logic        fifo_cut_open,
    input logic        fifo_ptrs_agree,
    input logic        fifo_carry_refused,
    input logic        fifo_carried_drop,
    input logic        fifo_ts_full,
    input logic        fifo_carry_miss,
    input logic [ 4:0] ts_fill,
    input logic [ 1:0] ts_pop,
    input logic        rx_valid,
    input logic [ 7:0] rx_sop,
    input logic [ 7:0] rx_eop,
    input logic [31:0] rx_empty,
    input logic [23:0] rx_status
);

  // A bypass codeword's verdict is there by its first beat
  a_verdict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bd_cdc_valid && bd_cdc_byp && bd_cdc_first) |-> (verdict_fill != 0 || bd_cdc_verdict_valid));
  a_verdict_bound :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_fill <= 3'd4);

  // Segment buffer never overflows
  a_delin_bound :
  assert property (@(posedge clk) disable iff (!rst_n) delin_count <= 4'd9);
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill <= 7'd64);
  a_cut_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_cut |-> fifo_fill < 7'd64);

  // Incoming segments are written from the write pointer whatever the accept decision, so it
  // must stay exactly the fill past the read pointer
  a_fifo_ptrs :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ptrs_agree);

  // A stamped start kept in its half segment finds the slot reserved for it
  a_carry_fits :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_carry_miss);

  // Overflow cases of the segment buffer
  c_fifo_cut :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_cut);
  c_fifo_cut_patch :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_cut_open);
  c_carry_refused :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_carry_refused);
  c_carried_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_carried_drop);
  c_ts_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_ts_full);

  // Every start segment finds its stamp, and the queue never wraps
  a_ts_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ts_fill <= 5'd16);
  a_stamp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) {3'd0, ts_pop} <= ts_fill);

  // Client bus shape
  a_two_sop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> $countones(rx_sop) <= 2);
  a_two_eop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> $countones(rx_eop) <= 2);
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_valid |-> (rx_sop == 8'd0 && rx_eop == 8'd0));

  // Status and empty only on end segments
  genvar s;
  generate
    for (s = 0; s < 8; s++) begin : g_seg
      a_status_on_eop :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rx_eop[s] |-> (rx_status[3*s+:3] == 3'd0 && rx_empty[4*s+:4] == 4'd0));
    end
  endgenerate

endmodule

bind bd_mrx bd_mrx_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bd_cdc_valid        (bd_cdc_valid),
    .bd_cdc_first        (bd_cdc_first),
    .bd_cdc_byp          (bd_cdc_byp),
    .bd_cdc_verdict_valid(bd_cdc_verdict_valid),
    .verdict_fill        (u_delin.u_verdict.verdict_fill),
    .delin_count         (bd_mrx_delin_count),
    .fifo_fill           (u_fifo.u_ctrl.fill),
    .fifo_cut            (u_fifo.u_ctrl.cut),
    .fifo_cut_open       (u_fifo.u_ctrl.cut_open),
    .fifo_ptrs_agree     (u_fifo.u_ctrl.wr_ptr == u_fifo.u_ctrl.rd_ptr + u_fifo.u_ctrl.fill[5:0]),
    .fifo_carry_refused  (u_fifo.u_ctrl.carry_refused),
    .fifo_carried_drop   (u_fifo.u_ctrl.carried_drop),
    .fifo_ts_full        (u_fifo.u_ctrl.ts_room == 7'd0),
    .fifo_carry_miss     (u_fifo.u_ctrl.carried & ~u_fifo.u_ctrl.carry_drop &
                          ~u_fifo.u_ctrl.fits[0] & u_fifo.u_ctrl.in_seg[BD_MRX_SE_SOP] &
                          u_fifo.u_ctrl.in_seg[BD_MRX_SE_TS]),
    .ts_fill             (u_ts.fill),
    .ts_pop              (bd_mrx_ts_pop),
    .rx_valid            (rx_valid),
    .rx_sop              (rx_sop),
    .rx_eop              (rx_eop),
    .rx_empty            (rx_empty),
    .rx_status           (rx_status)
);
