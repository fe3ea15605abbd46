// Lane unit assertions

module bd_lane_checker (
    input logic        clk_core,
    input logic        rst_core_n,
    input logic        clk_rx,
    input logic        rst_rx_n,
    input logic        bd_lane_req,
    input logic        bd_lane_req_reseed,
    input logic        bd_lane_mk_debt,
    input logic        bd_lane_tx_beat_valid,
    input logic        bd_lane_tx_beat_marker,
    input logic [ 4:0] bd_lane_ev_inj_sym,
    input logic        bd_lane_rx_valid,
    input logic        bd_lane_rx_cw_start,
    input logic [ 6:0] bd_lane_rx_cw_off,
    input logic        bd_lane_rx_cw_marker,
    input logic [ 7:0] bd_lane_rx_lock,
    input logic        bd_lane_rx_align,
    input logic [ 5:0] bd_lane_rx_skew,
    input logic [71:0] bd_lane_rx_stamp_shift
);

  // Every request or marker beat returns as a beat six cycles later
  a_req_one :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(bd_lane_req && bd_lane_mk_debt));
  a_beat_return :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      (bd_lane_req || bd_lane_mk_debt) |-> ##6 bd_lane_tx_beat_valid);
  a_beat_marker :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      bd_lane_mk_debt |-> ##6 bd_lane_tx_beat_marker);
  a_beat_only :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) bd_lane_tx_beat_valid |-> $past(
      bd_lane_req || bd_lane_mk_debt, 6
  ));
  a_reseed :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      bd_lane_req_reseed |-> bd_lane_req);

  // RX output framing
  a_valid_aligned :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n) bd_lane_rx_valid |-> $past(
      bd_lane_rx_align
  ));
  a_off_grid :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_cw_start |-> (bd_lane_rx_cw_off[1:0] == 2'd0) && (bd_lane_rx_cw_off <= 7'd96));
  a_start_valid :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_cw_start |-> bd_lane_rx_valid);
  a_marker_start :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_cw_marker |-> bd_lane_rx_cw_start);
  a_codeword_gap :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_cw_start && bd_lane_rx_valid ##1 bd_lane_rx_valid |-> !bd_lane_rx_cw_start);
  a_align_locked :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_align && (bd_lane_rx_lock != 8'hFF) |=> !bd_lane_rx_align);
  a_skew_range :
  assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      bd_lane_rx_align |-> (bd_lane_rx_skew <= 6'd32));

  // Stamp cycles stay within the three that the fcor age counts, and shifts within a word
  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_stamp
      a_stamp_range :
      assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
          bd_lane_rx_valid |-> (bd_lane_rx_stamp_shift[9*lane+7+:2] <= 2'd2) &&
          (bd_lane_rx_stamp_shift[9*lane+:7] >= 7'd1) && (bd_lane_rx_stamp_shift[9*lane+:7] <= 7'd125));
    end
  endgenerate

endmodule

bind bd_lane bd_lane_checker u_lane_checker (
    .clk_core              (clk_core),
    .rst_core_n            (rst_core_n),
    .clk_rx                (clk_rx),
    .rst_rx_n              (rst_rx_n),
    .bd_lane_req           (bd_lane_req),
    .bd_lane_req_reseed    (bd_lane_req_reseed),
    .bd_lane_mk_debt       (bd_lane_mk_debt),
    .bd_lane_tx_beat_valid (bd_lane_tx_beat_valid),
    .bd_lane_tx_beat_marker(bd_lane_tx_beat_marker),
    .bd_lane_ev_inj_sym    (bd_lane_ev_inj_sym),
    .bd_lane_rx_valid      (bd_lane_rx_valid),
    .bd_lane_rx_cw_start   (bd_lane_rx_cw_start),
    .bd_lane_rx_cw_off     (bd_lane_rx_cw_off),
    .bd_lane_rx_cw_marker  (bd_lane_rx_cw_marker),
    .bd_lane_rx_lock       (bd_lane_rx_lock),
    .bd_lane_rx_align      (bd_lane_rx_align),
    .bd_lane_rx_skew       (bd_lane_rx_skew),
    .bd_lane_rx_stamp_shift(bd_lane_rx_stamp_shift)
);

// Lock state machine assertions, the same properties as the formal proof
module bd_lane_lock_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        lock,
    input logic        ev_bad_mk,
    input logic        group_aligned,
    input logic        aligned_d,
    input logic        verdict_valid,
    input logic        verdict_good,
    input logic        force_relock,
    input logic [ 3:0] bad_count,
    input logic [ 3:0] need_bad,
    input logic [22:0] period,
    input logic [22:0] period_split
);

  a_bad_only_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_bad_mk && group_aligned |-> verdict_valid && !verdict_good);
  a_loss_needs_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock && !force_relock && !ev_bad_mk |=> lock);
  a_loss_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock && group_aligned && aligned_d && !force_relock ##1 !lock
      |-> $past(
      verdict_valid && !verdict_good && (bad_count + 4'd1 >= need_bad)
  ));
  a_count_below :
  assert property (@(posedge clk) disable iff (!rst_n) lock |-> bad_count < need_bad);
  a_period_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      125 * int'(period_split[22:7]) + int'(period_split[6:0]) == int'(period));

endmodule

bind bd_lane_rx_lock bd_lane_lock_checker u_lock_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .lock         (lock),
    .ev_bad_mk    (ev_bad_mk),
    .group_aligned(group_aligned),
    .aligned_d    (aligned_d),
    .verdict_valid(verdict_valid),
    .verdict_good (verdict_good),
    .force_relock (force_relock),
    .bad_count    (bad_count),
    .need_bad     (need_bad),
    .period       (period),
    .period_split (period_split)
);

// Marker candidate tracker assertions, the same properties as the formal proof
module bd_lane_track_checker #(
    parameter integer DEPTH   = 64,
    parameter integer DEPTH_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [       15:0] period_words,
    input logic [        6:0] period_rest,
    input logic [        3:0] need_good,
    input logic               first_hit,
    input logic [        6:0] first_off,
    input logic [        2:0] first_lane,
    input logic               second_hit,
    input logic [        6:0] second_off,
    input logic [        2:0] second_lane,
    input logic               found,
    input logic [        6:0] found_off,
    input logic [        2:0] found_lane,
    input logic [  DEPTH_W:0] fill,
    input logic [DEPTH_W-1:0] read_ptr,
    input logic [DEPTH_W-1:0] write_ptr
);

  // Record the hits since the last clear by line position
  longint position = 0;
  logic [2:0] hit_lane[longint];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= 0;
      hit_lane.delete();
    end else begin
      position <= position + 125;
      if (clear) hit_lane.delete();
      else begin
        if (first_hit) hit_lane[position+first_off] = first_lane;
        if (second_hit) hit_lane[position+second_off] = second_lane;
        if (hit_lane.num() > 4 * DEPTH) begin
          longint oldest;
          void'(hit_lane.first(oldest));
          hit_lane.delete(oldest);
        end
      end
    end
  end

  function automatic bit seen_before(longint at, logic [2:0] lane);
    return hit_lane.exists(at) && (hit_lane[at] == lane);
  endfunction

  a_found_at_hit :
  assert property (@(posedge clk) disable iff (!rst_n) found |->
      (first_hit && (found_off == first_off) && (found_lane == first_lane)) ||
      (second_hit && (found_off == second_off) && (found_lane == second_lane)));
  a_found_seen :
  assert property (@(posedge clk) disable iff (!rst_n) found && (need_good >= 4'd2) |-> seen_before(
      position + found_off - 125 * longint'(period_words) - longint'(period_rest), found_lane
  ));
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= (DEPTH_W + 1)'(DEPTH));
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) write_ptr == read_ptr + fill[DEPTH_W-1:0]);

endmodule

bind bd_lane_rx_track bd_lane_track_checker #(
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W)
) u_track_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .period_words(period_words),
    .period_rest (period_rest),
    .need_good   (need_good),
    .first_hit   (first_hit),
    .first_off   (first_off),
    .first_lane  (first_lane),
    .second_hit  (second_hit),
    .second_off  (second_off),
    .second_lane (second_lane),
    .found       (found),
    .found_off   (found_off),
    .found_lane  (found_lane),
    .fill        (fill),
    .read_ptr    (read_ptr),
    .write_ptr   (write_ptr)
);
