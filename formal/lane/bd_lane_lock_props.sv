// Lock state machine properties

module bd_lane_lock_props (
    input logic         clk,
    input logic         rst_n,
    input logic [249:0] window_s4,
    input logic [124:0] hit_s4,
    input logic         first_hit_s4,
    input logic [  6:0] first_off_s4,
    input logic         second_hit_s4,
    input logic [  6:0] second_off_s4,
    input logic [  3:0] cfg_rx_mk_period_log2,
    input logic [  3:0] cfg_lock_good,
    input logic [  3:0] cfg_lock_bad,
    input logic         group_aligned,
    input logic         verdict_valid,
    input logic         verdict_good,
    input logic         force_relock
);

  logic       lock;
  logic [2:0] lane_id;
  logic       mk_evt;
  logic [6:0] mk_off;
  logic       ev_bad_mk;
  logic       ev_bip_err;

  bd_lane_rx_lock u_lock (
      .clk                  (clk),
      .rst_n                (rst_n),
      .window_s4            (window_s4),
      .hit_s4               (hit_s4),
      .first_hit_s4         (first_hit_s4),
      .first_off_s4         (first_off_s4),
      .second_hit_s4        (second_hit_s4),
      .second_off_s4        (second_off_s4),
      .cfg_rx_mk_period_log2(cfg_rx_mk_period_log2),
      .cfg_lock_good        (cfg_lock_good),
      .cfg_lock_bad         (cfg_lock_bad),
      .group_aligned        (group_aligned),
      .verdict_valid        (verdict_valid),
      .verdict_good         (verdict_good),
      .force_relock         (force_relock),
      .lock                 (lock),
      .lane_id              (lane_id),
      .mk_evt               (mk_evt),
      .mk_off               (mk_off),
      .ev_bad_mk            (ev_bad_mk),
      .ev_bip_err           (ev_bip_err)
  );

  // Hold configuration and start in reset
  logic started = 1'b0;
  logic [3:0] good_cfg;
  logic [3:0] bad_cfg;
  always @(posedge clk) begin
    started  <= 1'b1;
    good_cfg <= cfg_lock_good;
    bad_cfg  <= cfg_lock_bad;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started) assume (cfg_lock_good == good_cfg);
    if (started) assume (cfg_lock_bad == bad_cfg);
  end

  wire  [3:0] need_bad = (bad_cfg == 4'd0) ? 4'd1 : bad_cfg;

  // Count bad verdicts in a row while locked and aligned
  logic [3:0] run;
  logic       prev_lock;
  logic       prev_force;
  logic       prev_bad_verdict;
  logic       prev_aligned;
  logic       prev_ev_bad;
  logic       prev_rst_n;
  always @(posedge clk) begin
    prev_rst_n <= rst_n;
    prev_lock <= lock;
    prev_force <= force_relock;
    prev_aligned <= group_aligned;
    prev_ev_bad <= ev_bad_mk;
    prev_bad_verdict <= lock && group_aligned && prev_aligned && verdict_valid && !verdict_good;
    if (!rst_n || !lock || force_relock || !group_aligned || !prev_aligned) run <= 4'd0;
    else if (verdict_valid) run <= verdict_good ? 4'd0 : ((run == 4'd15) ? run : run + 4'd1);
  end

  // Aligned lanes never lose lock on raw markers, and lose it on the
  // configured number of bad verdicts in a row
  always @(posedge clk) begin
    if (started && rst_n) begin
      a_bad_only_verdict :
      assert (!(ev_bad_mk && group_aligned) || (verdict_valid && !verdict_good));
      a_run_match : assert (!(lock && prev_aligned) || (run == u_lock.bad_count));
      a_state_legal : assert ((u_lock.state == 2'd0) || (u_lock.state == 2'd2));
      a_count_below : assert (!lock || (u_lock.bad_count < need_bad));
      a_count_idle : assert (lock || (u_lock.bad_count == 4'd0));
      a_run_zero : assert ((prev_lock && prev_rst_n) || (run == 4'd0));
      a_aligned_copy : assert (!prev_rst_n || (u_lock.aligned_d == prev_aligned));
      a_loss_needs_bad : assert (!(prev_rst_n && prev_lock && !lock && !prev_force) || prev_ev_bad);
      a_loss_after_run :
      assert (!(prev_rst_n && prev_lock && !lock && !prev_force && prev_aligned) || (run == need_bad && prev_bad_verdict));
      a_run_below : assert (!(lock && prev_aligned) || (run < need_bad));
      c_loss_aligned :
      cover (prev_rst_n && prev_lock && !lock && !prev_force && prev_aligned && (need_bad == 4'd4));
      c_kept_raw_bad : cover (lock && group_aligned && prev_aligned && mk_evt && !u_lock.raw_good);
      c_expect : cover (lock && mk_evt);
    end
  end

endmodule
