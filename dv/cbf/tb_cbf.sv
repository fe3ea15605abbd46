// Credit flow control testbench

`timescale 1ns / 1ps

module tb_cbf;
  import cbf_ref_pkg::*;

  localparam int SEGS = 8;
  localparam int SLOTS = 4;
  localparam int MAX_BYTES = 9212;
  localparam int ERROR_STATUS = 5;
  localparam int KIND_ACK_CREDIT = 1;
  localparam int KIND_INIT_ACK = 4;

  // Cycles cbf may take to act on a message, release, refund or drained input
  localparam int LAT = 8;
  localparam int LOW_UNITS = 288;

  // Credit at which a class must be open: two starts fit in one beat
  localparam int LIVE_UNITS = 2 * MAX_UNITS;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  longint now = 0;

  // Configuration
  logic cfg_credit_en = 1'b1;
  logic cfg_retry_en = 1'b1;
  logic [CLASSES*15-1:0] cfg_cbf_tx_buf = '0;
  logic [CLASSES*15-1:0] cfg_cbf_rx_buf = '0;
  logic [15:0] cfg_cbf_deadline = 16'd64;
  logic [15:0] cfg_llr_refresh = 16'd1024;

  // Client TX bus
  logic tx_valid = 1'b0;
  wire tx_ready;
  logic [SEGS*128-1:0] tx_data = '0;
  logic [SEGS-1:0] tx_sop = '0;
  logic [SEGS-1:0] tx_eop = '0;
  logic [SEGS-1:0] tx_err = '0;
  logic [SEGS*4-1:0] tx_empty = '0;
  logic [SEGS*3-1:0] tx_class = '0;
  logic [SEGS-1:0] tx_ts_req = '0;
  logic [SEGS*16-1:0] tx_ts_tag = '0;
  wire [CLASSES-1:0] tx_credit_ok;

  // TX bus to retry
  wire bd_cbf_tx_valid;
  logic bd_llr_tx_ready = 1'b0;
  wire [SEGS*128-1:0] bd_cbf_tx_data;
  wire [SEGS-1:0] bd_cbf_tx_sop;
  wire [SEGS-1:0] bd_cbf_tx_eop;
  wire [SEGS-1:0] bd_cbf_tx_err;
  wire [SEGS*4-1:0] bd_cbf_tx_empty;
  wire [SEGS*3-1:0] bd_cbf_tx_class;
  wire [SEGS-1:0] bd_cbf_tx_ts_req;
  wire [SEGS*16-1:0] bd_cbf_tx_ts_tag;

  // Client RX bus
  logic rx_valid = 1'b0;
  logic [SEGS-1:0] rx_sop = '0;
  logic [SEGS-1:0] rx_eop = '0;
  logic [SEGS*4-1:0] rx_empty = '0;
  logic [SEGS*3-1:0] rx_class = '0;
  logic [SEGS*3-1:0] rx_status = '0;

  // Credit release
  logic cr_release_valid = 1'b0;
  logic [2:0] cr_release_class = '0;
  logic [7:0] cr_release_units = '0;
  logic [CLASSES-1:0] cr_drained = '1;

  // Messages and retry events
  logic [SLOTS-1:0] bd_mrx_msg_valid = '0;
  logic [SLOTS*48-1:0] bd_mrx_msg = '0;
  logic bd_llr_cr_sent = 1'b0;
  logic [2:0] bd_llr_cr_sent_class = '0;
  logic [15:0] bd_llr_cr_sent_count = '0;
  logic bd_llr_cr_sent_ahead = 1'b0;
  logic bd_llr_tx_session_up = 1'b0;
  logic bd_llr_tx_init_done = 1'b0;
  logic bd_llr_rx_init = 1'b0;
  logic bd_llr_rx_reset_mark = 1'b0;
  logic bd_llr_refresh = 1'b0;
  logic bd_llr_link_drop = 1'b0;

  // Credit candidate and events
  wire bd_cbf_cr_due;
  wire bd_cbf_cr_urgent;
  wire [2:0] bd_cbf_cr_class;
  wire [15:0] bd_cbf_cr_count;
  wire bd_cbf_cr_ahead;
  wire bd_cbf_hold_init_ack;
  wire [1:0] bd_cbf_ev_drop;
  wire bd_cbf_ev_overflow;
  wire bd_cbf_alarm_overflow;

  bd_cbf dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_credit_en        (cfg_credit_en),
      .cfg_retry_en         (cfg_retry_en),
      .cfg_cbf_tx_buf       (cfg_cbf_tx_buf),
      .cfg_cbf_rx_buf       (cfg_cbf_rx_buf),
      .cfg_cbf_deadline     (cfg_cbf_deadline),
      .cfg_llr_refresh      (cfg_llr_refresh),
      .tx_valid             (tx_valid),
      .tx_ready             (tx_ready),
      .tx_data              (tx_data),
      .tx_sop               (tx_sop),
      .tx_eop               (tx_eop),
      .tx_err               (tx_err),
      .tx_empty             (tx_empty),
      .tx_class             (tx_class),
      .tx_ts_req            (tx_ts_req),
      .tx_ts_tag            (tx_ts_tag),
      .tx_credit_ok         (tx_credit_ok),
      .bd_cbf_tx_valid      (bd_cbf_tx_valid),
      .bd_llr_tx_ready      (bd_llr_tx_ready),
      .bd_cbf_tx_data       (bd_cbf_tx_data),
      .bd_cbf_tx_sop        (bd_cbf_tx_sop),
      .bd_cbf_tx_eop        (bd_cbf_tx_eop),
      .bd_cbf_tx_err        (bd_cbf_tx_err),
      .bd_cbf_tx_empty      (bd_cbf_tx_empty),
      .bd_cbf_tx_class      (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req     (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag     (bd_cbf_tx_ts_tag),
      .rx_valid             (rx_valid),
      .rx_sop               (rx_sop),
      .rx_eop               (rx_eop),
      .rx_empty             (rx_empty),
      .rx_class             (rx_class),
      .rx_status            (rx_status),
      .cr_release_valid     (cr_release_valid),
      .cr_release_class     (cr_release_class),
      .cr_release_units     (cr_release_units),
      .cr_drained           (cr_drained),
      .bd_mrx_msg_valid     (bd_mrx_msg_valid),
      .bd_mrx_msg           (bd_mrx_msg),
      .bd_llr_cr_sent       (bd_llr_cr_sent),
      .bd_llr_cr_sent_class (bd_llr_cr_sent_class),
      .bd_llr_cr_sent_count (bd_llr_cr_sent_count),
      .bd_llr_cr_sent_ahead (bd_llr_cr_sent_ahead),
      .bd_llr_tx_session_up (bd_llr_tx_session_up),
      .bd_llr_tx_init_done  (bd_llr_tx_init_done),
      .bd_llr_rx_init       (bd_llr_rx_init),
      .bd_llr_rx_reset_mark (bd_llr_rx_reset_mark),
      .bd_llr_link_drop     (bd_llr_link_drop),
      .bd_llr_refresh       (bd_llr_refresh),
      .bd_cbf_cr_due        (bd_cbf_cr_due),
      .bd_cbf_cr_urgent     (bd_cbf_cr_urgent),
      .bd_cbf_cr_class      (bd_cbf_cr_class),
      .bd_cbf_cr_count      (bd_cbf_cr_count),
      .bd_cbf_cr_ahead      (bd_cbf_cr_ahead),
      .bd_cbf_hold_init_ack (bd_cbf_hold_init_ack),
      .bd_cbf_ev_drop       (bd_cbf_ev_drop),
      .bd_cbf_ev_overflow   (bd_cbf_ev_overflow),
      .bd_cbf_alarm_overflow(bd_cbf_alarm_overflow)
  );

  // Frames of the client TX bus
  class tx_frame;
    int id;
    int bytes;
    int cls;
    bit err;
    bit ts_req;
    bit [15:0] tag;
    int nseg;
    int units;
    bit fwd;
    bit optional;
    bit ended;
    longint taken;
    int session;
    int start_seg;
    bit promised;
    longint flag_cycle;
    int out_session;
  endclass

  // Frames presented on the client RX bus
  class rx_frame;
    int cls;
    int len;
    int status;
    bit mark;
  endclass

  typedef struct {
    int cls;
    int units;
    int session;
    longint due;
  } arrival_t;

  typedef struct {
    int cls;
    int len;
    int status;
    longint due;
  } rx_arrival_t;

  typedef struct {
    int cls;
    int units;
    longint due;
    bit old;
  } release_t;

  typedef struct {
    logic [47:0] msg;
    longint due;
    int epoch;
  } msg_t;

  typedef struct {
    int cls;
    bit [15:0] count;
    bit init_ack;
    longint due;
  } count_t;

  cbf_ref model;

  // Test knobs
  string test_name;
  int seed;
  int client_mode;  // 0 idle, 1 obeys tx_credit_ok, 2 ignores it, 3 directed queue
  bit client_late;  // builds each beat from the flag of the cycle before, as late as allowed
  bit late_default;
  int class_mask;
  int favour_class;
  int len_mode;  // 0 mixed, 1 jumbo only
  int llr_ready_pct;
  int tx_idle_pct;
  int tx_gap_pct;
  int err_pct;
  int remote_msg_pct;
  int loss_pct;
  int repeat_pct;
  int noise_pct;
  int link_min;
  int link_max;
  int remote_rel_min;
  int remote_rel_max;
  int slow_class;
  int slow_period;
  int remote_refresh;
  int rx_gen_pct;
  int rx_class_mask;
  int rx_len_mode;
  int rx_idle_pct;
  int retry_pct;
  int local_rel_min;
  int local_rel_max;
  int local_rel_auto;
  int slot_pct;
  int cr_refresh;
  int cr_min_gap;
  bit auto_session;
  bit check_loop_a;
  bit check_loop_b;
  bit remote_sender_obeys;

  // Results
  int errors = 0;
  int frames_started = 0;
  int frames_forwarded = 0;
  int frames_dropped = 0;
  int frames_out = 0;
  int frames_discarded = 0;
  int rx_frames = 0;
  int releases = 0;
  int counts_sent = 0;
  int msgs_delivered = 0;
  int msgs_lost = 0;
  int dut_drops = 0;
  int dut_overflows = 0;
  int model_overflows = 0;
  int stall_cycles = 0;
  longint wrap_charged = 0;
  longint wrap_rel = 0;
  bit alarm_seen = 0;

  // Client TX state
  int next_id = 1;
  tx_frame tx_cur;
  int tx_seg;
  int tx_gap;
  bit tx_pending;
  tx_frame beat_start[SEGS];
  tx_frame beat_end[SEGS];
  tx_frame directed_q[$];

  // Output monitor state
  tx_frame expect_q[$];
  tx_frame out_cur;
  int out_seg;
  logic out_prev_stall;
  logic [SEGS*128-1:0] out_prev_data;
  logic [SEGS*(1+1+1+4+3+1+16)-1:0] out_prev_flags;
  longint out_wait_since;

  // Partner receiver of the TX direction
  arrival_t link_a[$];
  bit [15:0] remote_d[CLASSES];
  bit [15:0] remote_rel[CLASSES];
  release_t remote_pending[$];
  bit remote_changed[CLASSES];
  int remote_rr;
  longint remote_refresh_at;
  longint slow_next;
  msg_t msg_pipe[$];
  int msg_epoch;
  int pipeline_a[CLASSES];
  bit lose_next[CLASSES];
  bit a_up;
  longint a_init_at;
  longint a_resend_at;
  longint msg_hold_until;
  int held_hist[CLASSES][LAT];
  int live_since[CLASSES];

  // Partner sender of the RX direction
  bit [15:0] r_charged[CLASSES];
  bit [15:0] r_released[CLASSES];
  bit r_opened[CLASSES];
  bit b_up;
  bit b_init_pending;
  longint b_init_at;
  rx_arrival_t link_b[$];
  rx_frame rx_q[$];
  int linkb_units[CLASSES];
  count_t ret_pipe[$];

  // RX bus driver and monitor
  rx_frame rx_cur;
  int rx_seg;
  bit rx_open;
  int rx_open_cls;
  int rx_open_nseg;
  bit mark_pending;
  longint mark_at;
  bit cut_pending;
  longint last_rx_end;
  bit drop_request;
  bit client_stop;
  bit rx_init_request;
  bit refresh_request;
  int sent_class;
  longint init_done_at;
  int held_before[CLASSES];
  bit held_waiting[CLASSES];
  bit [CLASSES-1:0] unpromised;
  bit [CLASSES-1:0] unpromised_next;
  int trace_class = -1;
  longint trace_from;
  bit drained_early;
  int drops_cut;
  int drop_count;
  int reset_count;
  longint rx_init_time = -100;
  longint opt_time[CLASSES];
  bit hold_was;
  int release_pick = -1;
  int low_gate_forwarded;
  logic [CLASSES-1:0] ok_hist[4];
  bit cr_force;
  bit pick_pending = 0;
  longint pick_at;
  logic [2:0] pick_class;
  logic [15:0] pick_count;
  logic pick_ahead;
  bit remote_hold;
  int local_slow_class = -1;
  int local_slow_delay;
  release_t release_requests[$];
  longint a_up_since;
  longint class_bytes[CLASSES];
  int class_frames[CLASSES];
  int ok_low_cycles[CLASSES];
  longint buf_lowered_at[CLASSES];
  int buf_pending_class = -1;
  int buf_pending_units;
  longint buf_pending_at;

  // Local client of the RX direction
  release_t local_pending[$];
  int client_occ[CLASSES];
  int old_units[CLASSES];

  // Credit candidate bookkeeping
  bit changed_req[CLASSES];
  bit changed_opt[CLASSES];
  longint changed_time[CLASSES];
  longint cleared_time[CLASSES];
  bit [15:0] rel_hist_value[CLASSES][$];
  longint rel_hist_time[CLASSES][$];
  longint last_sent;
  longint refresh_at;
  longint hold_low_since;
  int reset_left;
  bit in_reset;

  // Report one failure
  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR %s cycle %0d: %s", test_name, now, text);
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // Segment k of frame id
  function automatic logic [127:0] seg_data(int id, int k);
    logic [127:0] d;
    logic [31:0] h;
    for (int w = 0; w < 4; w++) begin
      h = (id * 32'h9E3779B1) ^ (k * 32'h85EBCA77) ^ ((w + 1) * 32'hC2B2AE3D);
      h = h ^ (h >> 15);
      h = h * 32'h2C1B3C6D;
      h = h ^ (h >> 12);
      d[32*w+:32] = h;
    end
    return d;
  endfunction

  function automatic int tx_buf(int c);
    return int'(cfg_cbf_tx_buf[15*c+:15]);
  endfunction

  function automatic int rx_buf(int c);
    return int'(cfg_cbf_rx_buf[15*c+:15]);
  endfunction

  function automatic int pick_bytes(int mode);
    int r;
    if (mode == 1) return MAX_BYTES;
    if (mode == 2) return MIN_CLIENT;
    r = int'($urandom % 100);
    if (r < 25) return rand_range(1, 60);
    if (r < 35) return rand_range(248, 256);
    if (r < 55) return rand_range(61, 600);
    if (r < 75) return rand_range(601, 3000);
    if (r < 90) return rand_range(3001, MAX_BYTES - 1);
    return MAX_BYTES;
  endfunction

  function automatic tx_frame new_frame(int cls, int bytes);
    tx_frame f;
    f = new();
    f.id = next_id++;
    f.cls = cls;
    f.bytes = bytes;
    f.err = chance(err_pct);
    f.ts_req = chance(20);
    f.tag = 16'($urandom);
    f.nseg = (bytes + 15) / 16;
    f.units = sent_units(bytes, f.err);
    return f;
  endfunction

  // Credit the partner sender holds in the RX direction
  function automatic int r_held(int c);
    if (!r_opened[c]) return GATED;
    return rx_buf(c) - diff16(r_charged[c], r_released[c]);
  endfunction

  function automatic logic [47:0] credit_word(int c, bit [15:0] count);
    logic [47:0] m;
    m = '0;
    m[3:0] = 4'(KIND_ACK_CREDIT);
    m[15:4] = 12'($urandom);
    m[18:16] = 3'(c);
    m[34:19] = count;
    return m;
  endfunction

  // Enqueue an ACK_CREDIT from the partner receiver
  function automatic void push_credit(int c, bit [15:0] count, int delay);
    msg_t m;
    m.msg = credit_word(c, count);
    m.due = now + delay;
    m.epoch = msg_epoch;
    if (msg_pipe.size() > 0 && msg_pipe[$].due > m.due) m.due = msg_pipe[$].due;
    msg_pipe.push_back(m);
  endfunction

  function automatic void push_init_ack();
    msg_t m;
    m.msg = '0;
    m.msg[3:0] = 4'(KIND_INIT_ACK);
    m.msg[11:4] = 8'(msg_epoch);
    m.due = now + rand_range(link_min, link_max) / 4 + 1;
    m.epoch = msg_epoch;
    if (msg_pipe.size() > 0 && msg_pipe[$].due > m.due) m.due = msg_pipe[$].due;
    msg_pipe.push_back(m);
  endfunction

  // Record a change of the released count of a class
  function automatic void rel_changed(int c);
    rel_hist_value[c].push_back(model.rel[c]);
    rel_hist_time[c].push_back(now);
    while (rel_hist_time[c].size() > 2 && rel_hist_time[c][1] < now - 4 * LAT) begin
      void'(rel_hist_value[c].pop_front());
      void'(rel_hist_time[c].pop_front());
    end
  endfunction

  function automatic void rel_all_changed();
    for (int c = 0; c < CLASSES; c++) rel_changed(c);
  endfunction

  // Is value the released count of class c within the last LAT cycles
  function automatic bit rel_recent(int c, bit [15:0] value);
    for (int i = rel_hist_value[c].size() - 1; i >= 0; i--) begin
      if (rel_hist_value[c][i] == value) return 1;
      if (rel_hist_time[c][i] <= now - LAT) return 0;
    end
    return 0;
  endfunction

  // Loss of the link in both directions
  function automatic void link_lost(bit cut_open);
    a_up = 0;
    init_done_at = 0;
    b_up = 0;
    link_a.delete();
    link_b.delete();
    rx_q.delete();
    for (int c = 0; c < CLASSES; c++) begin
      pipeline_a[c] = 0;
      linkb_units[c] = 0;
      r_opened[c] = 0;
    end
    if (cut_open && rx_cur != null) cut_pending = 1;
    msg_epoch++;
    a_init_at = now + rand_range(20, 200);
    b_init_at = now + rand_range(20, 200);
    b_init_pending = 1;
  endfunction

  // Drive the next cycle's inputs
  task automatic drive();
    bd_llr_tx_init_done = 0;
    bd_llr_rx_init = 0;
    bd_llr_rx_reset_mark = 0;
    bd_llr_link_drop = 0;
    bd_llr_cr_sent = 0;
    bd_llr_refresh = 0;

    // Reset in progress
    if (reset_left > 0) begin
      rst_n = 0;
      reset_left--;
      pick_pending = 0;
      drive_idle();
      return;
    end
    rst_n = 1;

    // Refresh round start, as the retry unit pulses it
    bd_llr_refresh = refresh_request;
    refresh_request = 0;

    drive_sessions();
    drive_partner_a();
    drive_messages();
    bd_llr_tx_session_up = a_up;
    drive_partner_b();
    drive_rx_bus();
    drive_release();
    drive_cr_sent();
    drive_client();
    // The retry unit is not ready while its session is down or starting
    bd_llr_tx_ready = a_up && !bd_llr_tx_init_done && chance(llr_ready_pct);
  endtask

  task automatic drive_idle();
    bd_mrx_msg_valid = '0;
    rx_valid = 0;
    rx_sop = '0;
    rx_eop = '0;
    bd_llr_tx_session_up = 0;
    // The retry unit shares the reset, so its ready is low
    bd_llr_tx_ready = 0;
    // A release and a beat during reset must be ignored
    cr_release_valid = chance(30);
    cr_release_class = 3'($urandom);
    cr_release_units = 8'($urandom);
    if (!tx_pending) begin
      tx_valid = chance(50);
      tx_sop = 8'($urandom);
      tx_eop = '0;
    end
  endtask

  // Session bring-up of both directions as the retry unit would report it
  task automatic drive_sessions();
    if (drop_request) begin
      drop_request = 0;
      bd_llr_link_drop = 1;
      link_lost(1);
    end
    if (rx_init_request) begin
      rx_init_request = 0;
      bd_llr_rx_init = 1;
    end
    if (!auto_session) return;

    // Sender direction: the partner answers INIT and rebases its counts
    if (!a_up && now >= a_init_at && a_init_at != 0) begin
      for (int c = 0; c < CLASSES; c++) begin
        remote_rel[c] -= remote_d[c];
        remote_d[c] = 0;
      end
      msg_epoch++;
      push_init_ack();
      a_init_at = 0;
    end

    // Receiver direction: INIT arrives, answered once the hold is off
    if (b_init_pending && now >= b_init_at && !mark_pending && rx_cur == null && now - last_rx_end > LAT) begin
      bd_llr_rx_init = 1;
      b_init_pending = 0;
      b_init_at = now + 1;
    end else if (!b_up && !b_init_pending && b_init_at != 0 && now >= b_init_at) begin
      if (!bd_cbf_hold_init_ack) begin
        count_t k;
        k.init_ack = 1;
        k.due = now + rand_range(link_min, link_max) / 4 + 1;
        k.cls = 0;
        k.count = 0;
        ret_pipe.push_back(k);
        b_init_at = 0;
      end else begin
        b_init_at = now + 50;
      end
    end
  endtask

  // Partner receiver: deliveries, releases and its credit messages
  task automatic drive_partner_a();
    while (link_a.size() > 0 && link_a[0].due <= now) begin
      arrival_t a;
      release_t r;
      a = link_a.pop_front();
      if (a.session != model.session || !a_up) continue;
      remote_d[a.cls] += 16'(a.units);
      pipeline_a[a.cls] -= a.units;
      if (check_loop_a && diff16(remote_d[a.cls], remote_rel[a.cls]) > tx_buf(a.cls))
        fail($sformatf("class %0d overflows the partner buffer: %0d units of %0d", a.cls,
                       diff16(remote_d[a.cls], remote_rel[a.cls]), tx_buf(a.cls)));
      r.cls = a.cls;
      r.units = a.units;
      r.due = now + rand_range(remote_rel_min, remote_rel_max);
      r.old = 0;
      remote_pending.push_back(r);
    end

    // Release in due order, one frame at a time for the slow class
    for (int i = 0; i < remote_pending.size() && !remote_hold; i++) begin
      if (remote_pending[i].due > now) continue;
      if (remote_pending[i].cls == slow_class) begin
        if (now < slow_next) continue;
        slow_next = now + slow_period;
      end
      remote_rel[remote_pending[i].cls] += 16'(remote_pending[i].units);
      remote_changed[remote_pending[i].cls] = 1;
      remote_pending.delete(i);
      i--;
    end

    // Counts: changed classes round robin, then a rotating refresh
    if (remote_msg_pct > 0 && chance(remote_msg_pct)) begin
      int c;
      c = -1;
      for (int k = 1; k <= CLASSES; k++)
        if (remote_changed[(remote_rr+k)%CLASSES]) begin
          c = (remote_rr + k) % CLASSES;
          break;
        end
      // Refresh: every class again
      if (c < 0 && now >= remote_refresh_at) begin
        for (int k = 0; k < CLASSES; k++) remote_changed[k] = 1;
        c = (remote_rr + 1) % CLASSES;
        remote_refresh_at = now + remote_refresh;
      end
      if (c >= 0) begin
        remote_rr = c;
        remote_changed[c] = 0;
        if (lose_next[c] || chance(loss_pct)) begin
          lose_next[c] = 0;
          msgs_lost++;
        end else begin
          push_credit(c, remote_rel[c], rand_range(link_min, link_max) / 4 + 1);
          if (chance(repeat_pct)) push_credit(c, remote_rel[c], 0);
        end
      end
    end
  endtask

  // Corrected messages into cbf, up to four a cycle in word order
  task automatic drive_messages();
    int n;
    int pos[$];
    bd_mrx_msg_valid = '0;
    for (int i = 0; i < SLOTS; i++) begin
      bd_mrx_msg[48*i+:48] = chance(noise_pct) ? {$urandom, $urandom} : '0;
      // Noise words of other kinds, valid but of no concern to cbf
      if (chance(noise_pct)) begin
        bd_mrx_msg_valid[i] = 1;
        bd_mrx_msg[48*i+:4] = 4'(rand_range(2, 15));
      end
    end
    if (init_done_at != 0 && now >= init_done_at) begin
      bd_llr_tx_init_done = 1;
      a_up = 1;
      init_done_at = 0;
    end
    if (now < msg_hold_until) return;
    // An INIT_ACK opens a cycle, so older counts never meet the session start
    n = 0;
    while (n < msg_pipe.size() && n < SLOTS && msg_pipe[n].due <= now
           && (n == 0 || msg_pipe[n].msg[3:0] != 4'(KIND_INIT_ACK)))
      n++;
    if (n > 1 && chance(50)) n = rand_range(1, n);
    if (n == 0) return;

    // Ascending slots for the messages in stream order
    for (int i = 0; i < SLOTS; i++) pos.push_back(i);
    pos.shuffle();
    pos = pos[0:n-1];
    pos.sort();
    for (int k = 0; k < n; k++) begin
      msg_t m;
      m = msg_pipe.pop_front();
      bd_mrx_msg_valid[pos[k]] = 1;
      bd_mrx_msg[48*pos[k]+:48] = m.msg;
      // Bits outside the fields are ignored on receipt
      if (chance(noise_pct)) bd_mrx_msg[48*pos[k]+35+:13] = 13'($urandom);
      msgs_delivered++;
      if (m.msg[3:0] == 4'(KIND_INIT_ACK)) begin
        // The retry unit raises the session two cycles after the INIT_ACK word
        if (m.epoch == msg_epoch && !a_up && auto_session) begin
          init_done_at = now + 2;
          msg_hold_until = now + 4;
          // Later words wait until the session is up
          for (int j = pos[k] + 1; j < SLOTS; j++) bd_mrx_msg_valid[j] = 0;
          break;
        end
      end
    end
  endtask

  // Partner sender of the RX direction and its link
  task automatic drive_partner_b();
    while (ret_pipe.size() > 0 && ret_pipe[0].due <= now) begin
      count_t k;
      k = ret_pipe.pop_front();
      if (k.init_ack) begin
        b_up = 1;
        for (int c = 0; c < CLASSES; c++) begin
          r_charged[c] = 0;
          r_opened[c] = 0;
          linkb_units[c] = 0;
        end
      end else if (b_up) begin
        r_released[k.cls] = k.count;
        r_opened[k.cls] = 1;
      end
    end

    // New frames while the partner holds credit
    if (b_up && rx_gen_pct > 0 && link_b.size() + rx_q.size() < 12 && chance(rx_gen_pct)) begin
      int c;
      int bytes;
      int len;
      rx_arrival_t a;
      c = rand_range(0, CLASSES - 1);
      if ((rx_class_mask >> c) & 1) begin
        bytes = pick_bytes(rx_len_mode);
        len = ((bytes < MIN_CLIENT) ? MIN_CLIENT : bytes) + FCS_BYTES;
        if (!remote_sender_obeys || r_held(c) >= MAX_UNITS) begin
          r_charged[c] += 16'(line_units(len));
          linkb_units[c] += line_units(len);
          a.cls = c;
          a.len = len;
          a.status = rand_range(0, 4);
          if (a.status == STATUS_RETRY) a.status = ERROR_STATUS;
          a.due = now + rand_range(link_min, link_max);
          if (link_b.size() > 0 && link_b[$].due > a.due) a.due = link_b[$].due;
          link_b.push_back(a);
        end
      end
    end

    // Arrivals, with copies the retry unit will deliver again
    while (link_b.size() > 0 && link_b[0].due <= now) begin
      rx_arrival_t a;
      rx_frame f;
      a = link_b.pop_front();
      while (chance(retry_pct)) begin
        f = new();
        f.cls = a.cls;
        f.len = rand_range(16, a.len);
        f.status = STATUS_RETRY;
        rx_q.push_back(f);
      end
      f = new();
      f.cls = a.cls;
      f.len = a.len;
      f.status = a.status;
      rx_q.push_back(f);
    end
  endtask

  // Client RX bus as the retry unit presents it
  task automatic drive_rx_bus();
    int sops;
    int eops;
    rx_valid = 0;
    rx_sop = '0;
    rx_eop = '0;
    rx_empty = 32'($urandom);
    rx_class = 24'($urandom);
    rx_status = 24'($urandom);

    // End mark, the first beat after a core reset
    if (mark_pending) begin
      if (now >= mark_at) begin
        rx_valid = 1;
        rx_eop[0] = 1;
        rx_status[2:0] = 3'(ERROR_STATUS);
        bd_llr_rx_reset_mark = 1;
        mark_pending = 0;
      end
      return;
    end
    if (rx_cur == null && rx_q.size() == 0) return;
    // Frames and the INIT rebase never meet in one cycle
    if (bd_llr_rx_init) return;
    if (!cut_pending && chance(rx_idle_pct)) return;
    sops = 0;
    eops = 0;
    for (int s = 0; s < SEGS; s++) begin
      if (rx_cur == null) begin
        int nseg;
        if (cut_pending || rx_q.size() == 0 || sops == 2) break;
        nseg = (rx_q[0].len + 15) / 16;
        if (s + nseg - 1 < SEGS && eops == 2) break;
        rx_cur = rx_q.pop_front();
        rx_seg = 0;
        rx_sop[s] = 1;
        rx_class[3*s+:3] = 3'(rx_cur.cls);
        sops++;
      end
      rx_valid = 1;
      rx_seg++;
      // A link drop ends the open frame here with error status
      if (cut_pending) begin
        rx_cur.len = rx_seg * 16 - rand_range(0, 15);
        rx_cur.status = ERROR_STATUS;
        cut_pending = 0;
      end
      if (rx_seg * 16 >= rx_cur.len) begin
        rx_eop[s] = 1;
        last_rx_end = now;
        rx_empty[4*s+:4] = 4'(rx_seg * 16 - rx_cur.len);
        rx_status[3*s+:3] = 3'(rx_cur.status);
        eops++;
        rx_cur = null;
        if (chance(20)) s++;
      end
    end
  endtask

  // Local client releases, one a cycle
  task automatic drive_release();
    cr_release_valid = 0;
    release_pick = -1;
    cr_release_class = 3'($urandom);
    cr_release_units = 8'($urandom);
    // Drained inputs before the end mark must not be sampled
    for (int c = 0; c < CLASSES; c++) cr_drained[c] = (old_units[c] == 0) || (mark_pending && drained_early);
    if (release_requests.size() > 0) begin
      release_t r;
      r = release_requests.pop_front();
      cr_release_valid = 1;
      cr_release_class = 3'(r.cls);
      cr_release_units = 8'(r.units);
      return;
    end
    if (!local_rel_auto) return;
    for (int i = 0; i < local_pending.size(); i++) begin
      int units;
      if (local_pending[i].due > now) continue;
      units = local_pending[i].units;
      // Split some releases and merge others of the same class
      if (units > 1 && chance(20)) units = rand_range(1, units - 1);
      cr_release_valid = 1;
      cr_release_class = 3'(local_pending[i].cls);
      cr_release_units = 8'(units);
      release_pick = i;
      break;
    end
  endtask

  // Retry unit sends the candidate on idle words, slots and refreshes. Its
  // offer is registered, so a count taken from the candidate now is reported
  // two cycles later with its class, value and turn, and no count is taken in
  // the cycle of a report.
  task automatic drive_cr_sent();
    bit send;
    send = 0;
    if (pick_pending) begin
      if (now >= pick_at) begin
        pick_pending = 0;
        bd_llr_cr_sent = 1;
        bd_llr_cr_sent_class = pick_class;
        bd_llr_cr_sent_count = pick_count;
        bd_llr_cr_sent_ahead = pick_ahead;
      end
      return;
    end
    if (cr_force) begin
      cr_force = 0;
      send = 1;
    end else begin
      if (cr_min_gap < 0) return;
      if (now - last_sent < cr_min_gap) return;
      if (bd_cbf_cr_urgent) send = chance(60);
      else if (bd_cbf_cr_due) send = chance(slot_pct);
      else if (now >= refresh_at) begin
        send = 1;
        refresh_at = now + cr_refresh;
      end
    end
    if (send) begin
      pick_pending = 1;
      pick_at = now + 2;
      pick_class = bd_cbf_cr_class;
      pick_count = bd_cbf_cr_count;
      pick_ahead = bd_cbf_cr_ahead;
      last_sent = now;
    end
  endtask

  // Client TX bus
  task automatic drive_client();
    int sops;
    int eops;
    if (tx_pending) return;
    tx_valid = 0;
    tx_sop = '0;
    tx_eop = '0;
    tx_err = '0;
    tx_ts_req = '0;
    tx_data = {32{$urandom}};
    tx_empty = 32'($urandom);
    tx_class = 24'($urandom);
    tx_ts_tag = {4{$urandom}};
    for (int s = 0; s < SEGS; s++) begin
      beat_start[s] = null;
      beat_end[s] = null;
    end
    if (client_mode == 0) return;
    if (chance(tx_idle_pct)) return;
    sops = 0;
    eops = 0;
    for (int s = 0; s < SEGS; s++) begin
      if (tx_cur == null) begin
        tx_frame f;
        if (tx_gap > 0) begin
          tx_gap--;
          continue;
        end
        if (sops == 2) break;
        f = next_client_frame();
        if (f == null) break;
        if (s + f.nseg - 1 < SEGS && eops == 2) begin
          if (client_mode == 3) directed_q.push_front(f);
          break;
        end
        tx_cur = f;
        tx_seg = 0;
        f.promised = client_flag(f.cls);
        f.flag_cycle = client_late ? now : now + 1;
        tx_sop[s] = 1;
        tx_class[3*s+:3] = 3'(f.cls);
        tx_ts_req[s] = f.ts_req;
        tx_ts_tag[16*s+:16] = f.tag;
        f.start_seg = s;
        beat_start[s] = f;
        sops++;
      end
      tx_valid = 1;
      tx_data[128*s+:128] = seg_data(tx_cur.id, tx_seg);
      tx_seg++;
      if (tx_seg == tx_cur.nseg) begin
        tx_eop[s] = 1;
        tx_err[s] = tx_cur.err;
        tx_empty[4*s+:4] = 4'(tx_cur.nseg * 16 - tx_cur.bytes);
        beat_end[s] = tx_cur;
        eops++;
        tx_cur = null;
        if (chance(tx_gap_pct)) tx_gap = rand_range(1, 3);
      end
    end
    tx_pending = tx_valid;
  endtask

  // Flag the client builds its beat from
  function automatic bit client_flag(int c);
    return client_late ? ok_hist[0][c] : tx_credit_ok[c];
  endfunction

  // Next frame of the client, or null to leave the rest of the beat idle
  function automatic tx_frame next_client_frame();
    int c;
    int tries;
    // The directed client waits for its class to open
    if (directed_q.size() > 0) begin
      if (client_mode == 3 && !client_flag(directed_q[0].cls)) return null;
      return directed_q.pop_front();
    end
    if (client_mode == 3 || client_stop) return null;
    if (favour_class >= 0 && (client_mode == 2 || client_flag(favour_class)) && chance(50))
      return new_frame(favour_class, pick_bytes(len_mode));
    for (tries = 0; tries < 16; tries++) begin
      c = rand_range(0, CLASSES - 1);
      if (!((class_mask >> c) & 1)) continue;
      if (client_mode == 1 && !client_flag(c)) continue;
      return new_frame(c, pick_bytes(len_mode));
    end
    return null;
  endfunction

  // Sample the cycle just before its rising edge and check it
  task automatic sample();
    now++;
    // The flag takes a written buffer size into account from the next cycle
    if (buf_pending_class >= 0 && now >= buf_pending_at) begin
      model.tx_buf[buf_pending_class] = buf_pending_units;
      buf_pending_class = -1;
    end
    if (!rst_n) begin
      if (tx_ready && now > 1) fail("tx_ready is high in reset");
      if (bd_cbf_tx_valid && now > 1) fail("bd_cbf_tx_valid is high in reset");
      if (!in_reset) enter_reset();
      return;
    end
    in_reset = 0;
    for (int c = 0; c < CLASSES; c++) begin
      held_before[c] = model.held(c);
      held_waiting[c] = 0;
    end
    // Starts of a beat held by tx_ready are promised credit already
    if (tx_valid && !tx_ready)
      for (int s = 0; s < SEGS; s++) if (tx_sop[s]) held_waiting[int'(tx_class[3*s+:3])] = 1;
    if (trace_class >= 0 && now >= trace_from && now < trace_from + 200)
      $display("trace %0d: ok %b ready %b valid %b sop %b class %h eop %b held %0d msgs %b init %b", now, tx_credit_ok,
               tx_ready, tx_valid, tx_sop, tx_class, tx_eop, model.held(trace_class), bd_mrx_msg_valid,
               bd_llr_tx_init_done);
    sample_session();
    sample_tx_in();
    sample_tx_out();
    sample_messages();
    sample_rx();
    sample_candidate();
    check_gate();
    check_loops();
    sample_events();
  endtask

  // Everything behind the core reset is lost
  task automatic enter_reset();
    release_t r;
    in_reset = 1;
    // A dropped frame cut by the reset may go uncounted
    if (tx_cur != null && tx_cur.start_seg < 0 && !tx_cur.fwd) drops_cut++;
    model.core_reset();
    tx_pending = 0;
    unpromised = '0;
    unpromised_next = '0;
    tx_cur = null;
    out_cur = null;
    out_prev_stall = 0;
    expect_q.delete();
    rx_cur = null;
    rx_open = 0;
    cut_pending = 0;
    mark_pending = 1;
    mark_at = now + reset_left + rand_range(1, 6);
    drained_early = chance(50);
    ret_pipe.delete();
    link_lost(0);
    // The client's frames from before the reset become old
    for (int i = 0; i < local_pending.size(); i++) begin
      if (!local_pending[i].old) old_units[local_pending[i].cls] += local_pending[i].units;
      local_pending[i].old = 1;
    end
    for (int c = 0; c < CLASSES; c++) begin
      changed_req[c] = 0;
      begin changed_opt[c] = 1; opt_time[c] = now; end
    end
    rel_all_changed();
  endtask

  task automatic sample_session();
    model.credit_en = cfg_credit_en;
    if (bd_llr_tx_init_done) begin
      model.init_done();
      for (int c = 0; c < CLASSES; c++) pipeline_a[c] = 0;
      // The starts of a beat still waiting for the retry unit belong to the old
      // session and are discarded. With retry off the session start follows the
      // link, and the beat is sent whole.
      if (bd_cbf_tx_valid && !bd_llr_tx_ready && cfg_retry_en) begin
        frames_discarded += expect_q.size();
        expect_q.delete();
      end
    end
    if (bd_llr_tx_session_up && !model.session_up) a_up_since = now;
    model.session_up = bd_llr_tx_session_up;
    // Every class may be offered again after a drop or the end of the hold
    if (bd_llr_link_drop || (hold_was && !model.hold()))
      for (int c = 0; c < CLASSES; c++) begin changed_opt[c] = 1; opt_time[c] = now; end
    hold_was = model.hold();
    if (bd_llr_refresh)
      for (int c = 0; c < CLASSES; c++) begin changed_opt[c] = 1; opt_time[c] = now; end
    if (bd_llr_rx_init) begin
      model.rx_init();
      rx_init_time = now;
      rel_all_changed();
      for (int c = 0; c < CLASSES; c++) begin changed_opt[c] = 1; opt_time[c] = now; end
    end
  endtask

  // Client beat taken by cbf
  task automatic sample_tx_in();
    // The flag counts a beat as two starts only if the flag was high for it, so a
    // start taken against a low flag leaves the next beat of its class unpromised
    unpromised = unpromised_next;
    unpromised_next = '0;
    if (!(tx_valid && tx_ready)) begin
      if (tx_valid && bd_llr_tx_ready && a_up) stall_cycles++;
      return;
    end
    tx_pending = 0;
    for (int s = 0; s < SEGS; s++) begin
      tx_frame f;
      if (tx_eop[s] && beat_end[s] != null && beat_end[s].start_seg < 0) begin
        f = beat_end[s];
        f.ended = 1;
        if (f.fwd) begin
          frame_counted(f);
          model.finish(f.cls, f.session, f.units);
          if (f.session == model.session) pipeline_a[f.cls] -= MAX_UNITS - f.units;
        end
      end
      if (tx_sop[s] && beat_start[s] != null) begin
        int held;
        f = beat_start[s];
        frames_started++;
        held = model.held(f.cls);
        // A beat held on the bus keeps the promise of the flag it was built from
        f.fwd = !cfg_credit_en || ((tx_credit_ok[f.cls] || f.promised) && !unpromised[f.cls]);
        if (cfg_credit_en && !tx_credit_ok[f.cls]) unpromised_next[f.cls] = 1;
        f.taken = now;
        // A start against a low gate must be dropped; if cbf forwards it, the output tells
        if (!f.fwd && cfg_credit_en && held >= MAX_UNITS) begin
          f.optional = 1;
          expect_q.push_back(f);
        end
        if (f.fwd) begin
          // A start promised by a flag from before a lower buffer size is gated
          // by the old size
          if (cfg_credit_en && model.session_up && held < MAX_UNITS
              && !(f.promised && f.flag_cycle <= buf_lowered_at[f.cls] + 1))
            fail($sformatf("class %0d starts frame %0d with %0d units held", f.cls, f.id, held));
          f.session = model.start(f.cls);
          pipeline_a[f.cls] += MAX_UNITS;
          expect_q.push_back(f);
          frames_forwarded++;
        end else begin
          frames_dropped++;
        end
        // Mark the start as taken; the end may sit in this beat
        f.start_seg = -1 - s;
        if (tx_eop[s] && beat_end[s] == f) begin
          f.ended = 1;
          if (f.fwd) begin
            frame_counted(f);
            model.finish(f.cls, f.session, f.units);
            if (f.session == model.session) pipeline_a[f.cls] -= MAX_UNITS - f.units;
          end
        end
      end
    end
  endtask

  function automatic void frame_counted(tx_frame f);
    class_bytes[f.cls] += f.bytes;
    class_frames[f.cls]++;
    wrap_charged += f.units;
  endfunction

  function automatic logic [127:0] first_mask(tx_frame f);
    return (f.bytes >= 16) ? '1 : ((128'd1 << (8 * f.bytes)) - 1);
  endfunction

  // Beats forwarded to the retry unit
  task automatic sample_tx_out();
    logic [SEGS*(1+1+1+4+3+1+16)-1:0] flags;
    int sops;
    int eops;
    flags = {
      bd_cbf_tx_sop, bd_cbf_tx_eop, bd_cbf_tx_err, bd_cbf_tx_empty, bd_cbf_tx_class,
      bd_cbf_tx_ts_req, bd_cbf_tx_ts_tag
    };
    if (out_prev_stall && (!bd_cbf_tx_valid || flags != out_prev_flags
        || bd_cbf_tx_data != out_prev_data))
      fail("bd_cbf_tx beat changed while bd_llr_tx_ready was low");
    // A retry session start discards the starts of a waiting beat
    out_prev_stall = bd_cbf_tx_valid && !bd_llr_tx_ready && !(bd_llr_tx_init_done && cfg_retry_en);
    out_prev_flags = flags;
    out_prev_data = bd_cbf_tx_data;

    while (expect_q.size() > 0 && expect_q[0].optional && now - expect_q[0].taken > 1000)
      void'(expect_q.pop_front());
    if (expect_q.size() == 0 && out_cur == null) out_wait_since = now;
    else if (now - out_wait_since > 2000 && llr_ready_pct > 0) begin
      fail("no forwarded segment for 2000 cycles with frames waiting");
      out_wait_since = now;
    end
    if (!(bd_cbf_tx_valid && bd_llr_tx_ready)) return;
    out_wait_since = now;
    if ($countones(bd_cbf_tx_sop) > 2 || $countones(bd_cbf_tx_eop) > 2)
      fail("more than two starts or ends in a forwarded beat");
    for (int s = 0; s < SEGS; s++) begin
      if (out_cur == null) begin
        if (bd_cbf_tx_eop[s] && !bd_cbf_tx_sop[s]) fail($sformatf("end without start in segment %0d", s));
        if (!bd_cbf_tx_sop[s]) continue;
        while (expect_q.size() > 0 && expect_q[0].optional) begin
          tx_frame g;
          g = expect_q[0];
          if (bd_cbf_tx_class[3*s+:3] == 3'(g.cls) && -1 - g.start_seg == s
              && (bd_cbf_tx_data[128*s+:128] & first_mask(g)) == (seg_data(g.id, 0) & first_mask(g))) begin
            low_gate_forwarded++;
            g.optional = 0;
            g.fwd = 1;
            frames_dropped--;
            frames_forwarded++;
            g.session = model.start(g.cls);
            pipeline_a[g.cls] += MAX_UNITS;
            if (g.ended) begin
              frame_counted(g);
              model.finish(g.cls, g.session, g.units);
              if (g.session == model.session) pipeline_a[g.cls] -= MAX_UNITS - g.units;
            end
            break;
          end
          void'(expect_q.pop_front());
        end
        if (expect_q.size() == 0) begin
          fail($sformatf("unexpected start in segment %0d (class %0d)", s, bd_cbf_tx_class[3*s+:3]));
          continue;
        end
        out_cur = expect_q.pop_front();
        out_cur.out_session = a_up ? model.session : -1;
        out_seg = 0;
        if (-1 - out_cur.start_seg != s)
          fail($sformatf("frame %0d starts in segment %0d, taken in %0d", out_cur.id, s,
                         -1 - out_cur.start_seg));
        if (bd_cbf_tx_class[3*s+:3] != 3'(out_cur.cls) || bd_cbf_tx_ts_req[s] != out_cur.ts_req
            || (out_cur.ts_req && bd_cbf_tx_ts_tag[16*s+:16] != out_cur.tag))
          fail($sformatf("frame %0d start fields differ (class %0d, expected %0d)", out_cur.id,
                         bd_cbf_tx_class[3*s+:3], out_cur.cls));
      end else if (bd_cbf_tx_sop[s]) begin
        fail($sformatf("start inside frame %0d in segment %0d", out_cur.id, s));
      end
      begin
        logic [127:0] want;
        logic [127:0] mask;
        int valid_bytes;
        want = seg_data(out_cur.id, out_seg);
        valid_bytes = (out_seg == out_cur.nseg - 1) ? out_cur.bytes - 16 * out_seg : 16;
        mask = (valid_bytes == 16) ? '1 : ((128'd1 << (8 * valid_bytes)) - 1);
        if ((bd_cbf_tx_data[128*s+:128] & mask) != (want & mask))
          fail($sformatf("frame %0d segment %0d data differs", out_cur.id, out_seg));
        if (out_seg == out_cur.nseg - 1) begin
          if (!bd_cbf_tx_eop[s]) fail($sformatf("frame %0d does not end in segment %0d", out_cur.id, s));
          else if (bd_cbf_tx_empty[4*s+:4] != 4'(16 - valid_bytes) || bd_cbf_tx_err[s] != out_cur.err)
            fail($sformatf("frame %0d end fields differ", out_cur.id));
          frames_out++;
          frame_left_cbf(out_cur);
          out_cur = null;
        end else begin
          if (bd_cbf_tx_eop[s]) fail($sformatf("frame %0d ends early in segment %0d", out_cur.id, s));
          out_seg++;
        end
      end
    end
  endtask

  // A frame whole on the retry side goes onto the link
  function automatic void frame_left_cbf(tx_frame f);
    arrival_t a;
    // The retry unit sends a frame in the session in which it took its start
    if (!a_up || f.out_session != model.session) return;
    a.cls = f.cls;
    a.units = f.units;
    a.session = f.out_session;
    a.due = now + rand_range(link_min, link_max);
    if (link_a.size() > 0 && link_a[$].due > a.due) a.due = link_a[$].due;
    link_a.push_back(a);
  endfunction

  task automatic sample_messages();
    for (int i = 0; i < SLOTS; i++) begin
      logic [47:0] m;
      m = bd_mrx_msg[48*i+:48];
      if (bd_mrx_msg_valid[i] && m[3:0] == 4'(KIND_ACK_CREDIT)) model.credit_msg(int'(m[18:16]), m[34:19]);
    end
  endtask

  // Client RX bus, end mark, drained inputs and releases
  task automatic sample_rx();
    if (bd_llr_rx_reset_mark) model.reset_mark();
    model.drained(cr_drained);
    if (rx_valid) begin
      for (int s = 0; s < SEGS; s++) begin
        if (rx_sop[s]) begin
          if (rx_open) fail("testbench: RX start inside a frame");
          rx_open = 1;
          rx_open_cls = int'(rx_class[3*s+:3]);
          rx_open_nseg = 0;
        end
        if (rx_open) rx_open_nseg++;
        if (rx_eop[s] && rx_open) begin
          int len;
          int status;
          len = rx_open_nseg * 16 - int'(rx_empty[4*s+:4]);
          status = int'(rx_status[3*s+:3]);
          rx_open = 0;
          rx_frames++;
          if (model.frame_end(rx_open_cls, len, status)) model_overflows++;
          if (status != STATUS_RETRY) rx_delivered(rx_open_cls, len);
        end
      end
    end
    if (cr_release_valid) begin
      int c;
      c = int'(cr_release_class);
      if (release_pick >= 0) begin
        int i;
        i = release_pick;
        if (local_pending[i].old) old_units[c] -= int'(cr_release_units);
        local_pending[i].units -= int'(cr_release_units);
        if (local_pending[i].units == 0) local_pending.delete(i);
      end
      client_occ[c] -= int'(cr_release_units);
      releases++;
      if (model.release_units(c, int'(cr_release_units)) && cr_release_units != 0) begin
        rel_changed(c);
        changed_req[c] = 1;
        changed_time[c] = now;
        wrap_rel += cr_release_units;
      end
    end
  endtask

  // A counted frame enters the client's buffer
  function automatic void rx_delivered(int c, int len);
    release_t r;
    int units;
    units = line_units(len);
    client_occ[c] += units;
    if (check_loop_b && client_occ[c] > rx_buf(c))
      fail($sformatf("client buffer of class %0d overflows: %0d units of %0d", c, client_occ[c], rx_buf(c)));
    linkb_units[c] -= units;
    if (linkb_units[c] < 0) linkb_units[c] = 0;
    r.cls = c;
    r.units = units;
    r.due = now + rand_range(local_rel_min, local_rel_max);
    if (c == local_slow_class) r.due = now + local_slow_delay;
    r.old = 0;
    local_pending.push_back(r);
  endfunction

  // Candidate count, due flag and the counts the retry unit sends
  task automatic sample_candidate();
    int c;
    c = int'(bd_cbf_cr_class);
    // The rebase may take a few cycles; INIT_ACK is held meanwhile
    if (now - rx_init_time > LAT && !rel_recent(c, bd_cbf_cr_count))
      fail($sformatf("candidate class %0d count %04h, released count is %04h", c, bd_cbf_cr_count,
                     model.rel[c]));
    if (bd_cbf_cr_urgent && !bd_cbf_cr_due) fail("cr_urgent without cr_due");
    if (bd_cbf_cr_urgent && model.rx_buf[c] < LOW_UNITS)
      fail($sformatf("urgent count of class %0d, whose buffer of %0d units is under the low mark", c, model.rx_buf[c]));
    for (int k = 0; k < CLASSES; k++)
      if (changed_req[k] && now - changed_time[k] > LAT && now - last_sent > LAT && now - rx_init_time > 2 * LAT
          && !bd_cbf_cr_due)
        fail($sformatf("class %0d released units but no count is due", k));
    if (bd_cbf_cr_due && !changed_req[c] && !changed_opt[c] && now - cleared_time[c] > LAT
        && now - changed_time[c] > LAT)
      fail($sformatf("due candidate class %0d has not changed%s", c,
                     model.drained_seen[c] ? "" : " (its releases are ignored until drained)"));
    if (!bd_llr_cr_sent) return;
    counts_sent++;
    c = int'(bd_llr_cr_sent_class);
    sent_class = c;
    if (changed_req[c] && bd_llr_cr_sent_count == model.rel[c]) begin
      changed_req[c] = 0;
      cleared_time[c] = now;
    end
    // A send just after the event may carry the count from before it
    if (changed_opt[c] && now - opt_time[c] > LAT) begin
      changed_opt[c] = 0;
      cleared_time[c] = now;
    end
    if (!chance(loss_pct)) begin
      count_t k;
      k.cls = c;
      k.count = bd_llr_cr_sent_count;
      k.init_ack = 0;
      k.due = now + rand_range(link_min, link_max) / 4 + 1;
      if (ret_pipe.size() > 0 && ret_pipe[$].due > k.due) k.due = ret_pipe[$].due;
      ret_pipe.push_back(k);
      if (chance(repeat_pct)) ret_pipe.push_back(k);
    end
  endtask

  // Gate of each class against the model
  task automatic check_gate();
    for (int c = 0; c < CLASSES; c++) begin
      int low;
      for (int i = LAT - 1; i > 0; i--) held_hist[c][i] = held_hist[c][i-1];
      held_hist[c][0] = model.session_up ? model.held(c) : GATED;
      low = held_hist[c][0];
      for (int i = 1; i < LAT; i++) if (held_hist[c][i] < low) low = held_hist[c][i];
      if (!tx_credit_ok[c]) ok_low_cycles[c]++;
      if (!cfg_credit_en) begin
        if (now > LAT && !tx_credit_ok[c]) fail($sformatf("tx_credit_ok[%0d] low with credit off", c));
      end else if (model.session_up && now - a_up_since > 2 && tx_credit_ok[c] && held_before[c] < MAX_UNITS) begin
        if (model.opened[c]) fail($sformatf("tx_credit_ok[%0d] high with %0d units held", c, held_before[c]));
        else if (now - a_up_since > LAT) fail($sformatf("tx_credit_ok[%0d] high before the first count of the session", c));
      end else if (low >= LIVE_UNITS && !tx_credit_ok[c] && !held_waiting[c]) begin
        if (live_since[c] < 0) live_since[c] = int'(now);
        if (now - live_since[c] == LAT)
          fail($sformatf("tx_credit_ok[%0d] low with at least %0d units held for %0d cycles", c, low, 2 * LAT));
      end else live_since[c] = -1;
    end
  endtask

  // Credit held plus in flight equals the buffer in both directions
  task automatic check_loops();
    for (int c = 0; c < CLASSES; c++) begin
      if (check_loop_a && a_up && model.opened[c]) begin
        int held;
        int occ;
        int unreported;
        held = model.held(c);
        occ = diff16(remote_d[c], remote_rel[c]);
        unreported = diff16(remote_rel[c], model.released[c]);
        if (held + pipeline_a[c] + occ + unreported != tx_buf(c) || held > tx_buf(c) || unreported < 0)
          fail($sformatf("class %0d sender: held %0d + on link %0d + in buffer %0d + unreported %0d != %0d",
                         c, held, pipeline_a[c], occ, unreported, tx_buf(c)));
      end
      if (check_loop_b && b_up && r_opened[c]) begin
        int held;
        int occ;
        int unreported;
        held = r_held(c);
        occ = model.occupancy(c);
        unreported = diff16(model.rel[c], r_released[c]);
        if (held + linkb_units[c] + occ + unreported != rx_buf(c) || unreported < 0 || held < 0)
          fail($sformatf("class %0d receiver: held %0d + on link %0d + in buffer %0d + unreported %0d != %0d",
                         c, held, linkb_units[c], occ, unreported, rx_buf(c)));
      end
    end
  endtask

  // Open means tx_credit_ok was high in one of the last four cycles
  function automatic bit class_open(int c);
    for (int i = 0; i < 4; i++) if (ok_hist[i][c]) return 1;
    return 0;
  endfunction

  task automatic sample_events();
    ok_hist[3] = ok_hist[2];
    ok_hist[2] = ok_hist[1];
    ok_hist[1] = ok_hist[0];
    ok_hist[0] = tx_credit_ok;
    dut_drops += int'(bd_cbf_ev_drop);
    if (dut_drops > frames_dropped) fail($sformatf("%0d drops counted, %0d frames dropped", dut_drops, frames_dropped));
    if (bd_cbf_ev_overflow) dut_overflows++;
    if (dut_overflows > model_overflows) fail("overflow event without an overflow");
    if (bd_cbf_alarm_overflow) alarm_seen = 1;
    if (bd_cbf_alarm_overflow && model_overflows == 0) fail("overflow alarm without an overflow");

    // INIT_ACK is held exactly until every class was seen drained
    if (!bd_cbf_hold_init_ack && model.hold()) fail("hold_init_ack is low before every class was seen drained");
    if (model.hold() || !bd_cbf_hold_init_ack) hold_low_since = now;
    else if (bd_cbf_hold_init_ack && now - hold_low_since > LAT)
      fail($sformatf("hold_init_ack high for %0d cycles after every class was seen drained", now - hold_low_since));
  endtask

  // Every cycle: drive after the falling edge, sample before the rising edge
  initial begin
    wait (model != null);
    forever begin
      @(negedge clk);
      drive();
      #0.75;
      sample();
      if (now % 50000 == 0)
        $display("%s: cycle %0d, %0d frames forwarded, %0d dropped, %0d RX frames, %0d counts sent",
                 test_name, now, frames_forwarded, frames_dropped, rx_frames, counts_sent);
    end
  end

  // Wait for the end of the cycle just sampled
  task automatic step();
    @(posedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Wait for the cbf side to drain and compare the totals
  task automatic finish_traffic();
    client_stop = 1;
    rx_gen_pct = 0;
    llr_ready_pct = 100;
    for (int i = 0; i < 200000 && (tx_pending || tx_cur != null || expect_q.size() > 0 || out_cur != null); i++)
      step();
    while (expect_q.size() > 0 && expect_q[0].optional) void'(expect_q.pop_front());
    run(4 * LAT);
    if (expect_q.size() > 0 || out_cur != null) fail($sformatf("%0d frames never left cbf", expect_q.size()));
    if (dut_drops > frames_dropped || dut_drops < frames_dropped - drops_cut)
      fail($sformatf("drop count %0d, expected %0d (%0d cut by a reset)", dut_drops, frames_dropped, drops_cut));
    if (dut_overflows != model_overflows)
      fail($sformatf("overflow events %0d, expected %0d", dut_overflows, model_overflows));
  endtask

  task automatic core_reset(int cycles);
    reset_left = cycles;
  endtask

  function automatic void set_buffers(int tx_lo, int tx_hi, int rx_lo, int rx_hi);
    for (int c = 0; c < CLASSES; c++) begin
      cfg_cbf_tx_buf[15*c+:15] = 15'(rand_range(tx_lo, tx_hi));
      cfg_cbf_rx_buf[15*c+:15] = 15'(rand_range(rx_lo, rx_hi));
      model.tx_buf[c] = tx_buf(c);
      model.rx_buf[c] = rx_buf(c);
    end
  endfunction

  function automatic void set_buffer(int c, int tx_units, int rx_units);
    cfg_cbf_tx_buf[15*c+:15] = 15'(tx_units);
    cfg_cbf_rx_buf[15*c+:15] = 15'(rx_units);
    model.tx_buf[c] = tx_units;
    model.rx_buf[c] = rx_units;
  endfunction

  // Closed-loop traffic settings shared by the random tests
  function automatic void defaults();
    client_mode = 1;
    client_late = late_default;
    class_mask = 8'hFF;
    favour_class = -1;
    len_mode = 0;
    llr_ready_pct = 80;
    tx_idle_pct = 5;
    tx_gap_pct = 10;
    err_pct = 5;
    remote_msg_pct = 30;
    loss_pct = 15;
    repeat_pct = 10;
    noise_pct = 10;
    link_min = 20;
    link_max = 200;
    remote_rel_min = 10;
    remote_rel_max = 400;
    slow_class = -1;
    slow_period = 0;
    remote_refresh = 300;
    rx_gen_pct = 40;
    rx_class_mask = 8'hFF;
    rx_len_mode = 0;
    rx_idle_pct = 10;
    retry_pct = 10;
    local_rel_min = 5;
    local_rel_max = 300;
    local_rel_auto = 1;
    slot_pct = 10;
    cr_refresh = 400;
    cr_min_gap = 1;
    auto_session = 1;
    check_loop_a = 1;
    check_loop_b = 1;
    remote_sender_obeys = 1;
    cfg_credit_en = 1;
    cfg_cbf_deadline = 16'd64;
    cfg_llr_refresh = 16'd1024;
    set_buffers(100, 600, 100, 600);
  endfunction

  // Reset, end mark and both sessions up
  task automatic bring_up();
    core_reset(rand_range(2, 5));
    for (int i = 0; i < 20000 && !(a_up && b_up); i++) step();
    if (!(a_up && b_up)) fail("sessions did not come up");
    $display("%s: sessions up at cycle %0d", test_name, now);
  endtask

  // Random closed-loop traffic with an obeying or a careless client
  task automatic test_random(bit obey, int cycles, int drops, int resets);
    defaults();
    client_mode = obey ? 1 : 2;
    bring_up();
    for (int i = 0; i < cycles; i += 1000) begin
      run(1000);
      // Drops and resets at even spacing
      if (drops > 0 && (i / 1000) % (cycles / 1000 / drops) == 2) begin
        drop_count++;
        $display("%s: link drop at cycle %0d", test_name, now);
        drop_request = 1;
      end
      if (resets > 0 && (i / 1000) % (cycles / 1000 / resets) == 3) begin
        reset_count++;
        // Reset while a received frame is open
        for (int k = 0; k < 2000 && !rx_open; k++) step();
        $display("%s: core reset at cycle %0d, RX frame open %0d", test_name, now, rx_open);
        core_reset(rand_range(1, 6));
        run(1);
      end
    end
    finish_traffic();
    if (drop_count < drops || reset_count < resets)
      fail($sformatf("%0d link drops and %0d resets made, %0d and %0d planned", drop_count, reset_count, drops, resets));
    if (obey && frames_dropped != 0 && drops == 0 && resets == 0)
      fail($sformatf("%0d frames of an obeying client were dropped", frames_dropped));
    if (!obey && frames_dropped == 0) fail("no frame was started against a low gate");
  endtask

  // Send the count that leaves class c holding exactly held units
  task automatic set_held(int c, int held);
    push_credit(c, 16'(model.charged[c] + held - tx_buf(c)), 0);
    run(LAT + 4);
    if (model.held(c) != held) fail($sformatf("testbench: class %0d holds %0d, wanted %0d", c, model.held(c), held));
  endtask

  // Send one frame and wait until it has left cbf
  task automatic send_frame(int c, int bytes);
    tx_frame f;
    f = new_frame(c, bytes);
    directed_q.push_back(f);
    for (int i = 0; i < 5000 && (directed_q.size() > 0 || tx_pending || tx_cur != null || expect_q.size() > 0
         || out_cur != null); i++)
      step();
    run(LAT + 4);
  endtask

  // Threshold of the gate, then the refund of each frame length, of good or
  // of bad frames
  task automatic test_charge(bit bad);
    int c;
    int thr;
    int lens[$];
    defaults();
    err_pct = bad ? 100 : 0;
    client_mode = 3;
    remote_msg_pct = 0;
    check_loop_a = 0;
    llr_ready_pct = 100;
    loss_pct = 0;
    repeat_pct = 0;
    c = rand_range(0, CLASSES - 1);
    set_buffer(c, 200, 128);
    bring_up();

    // Raise the credit one unit at a time until the class opens
    thr = -1;
    for (int h = 0; h <= 200 && thr < 0; h++) begin
      set_held(c, h);
      if (class_open(c)) thr = h;
    end
    $display("MEASURED %s: class %0d opens at %0d units held", test_name, c, thr);
    if (thr < LIVE_UNITS) fail($sformatf("class opens at %0d units, below the two starts of one beat", thr));
    if (thr < 0) return;

    // Each length: the class holds thr again after the refund, thr - 1 with one unit less
    lens = '{1, 59, 60, 61, 188, 192, 193, 252, 253, 508, 509, 2000, 4604, 9211, 9212};
    // Bad frames whose last L mod 8 bytes fill a unit of their own, and frames
    // longer than the maximum
    if (bad) lens = '{1, 3, 4, 61, 252, 253, 255, 256, 259, 260, 509, 515, 516, 4861, 9211, 9212, 9213, 9300};
    foreach (lens[i]) begin
      int u;
      u = sent_units(lens[i], bad);
      set_held(c, thr + u);
      if (!class_open(c)) fail($sformatf("class closed with %0d units held", thr + u));
      send_frame(c, lens[i]);
      if (!class_open(c))
        fail($sformatf("%0d-byte frame (%0d units): class closed after the refund", lens[i], u));
      set_held(c, thr + u - 1);
      send_frame(c, lens[i]);
      if (class_open(c))
        fail($sformatf("%0d-byte frame (%0d units): class open after the refund with one unit less", lens[i], u));
      $display("%s: %0d-byte frame costs %0d units", test_name, lens[i], u);
    end
    if (frames_dropped != 0) fail($sformatf("%0d frames dropped", frames_dropped));
    finish_traffic();
  endtask

  // One class with a small buffer and a slow release beside seven at full rate
  task automatic test_gated(int cycles);
    longint bytes0[CLASSES];
    int frames0[CLASSES];
    int low0[CLASSES];
    int stall0;
    longint other;
    real gbps;
    defaults();
    client_mode = 1;
    favour_class = 0;
    llr_ready_pct = 100;
    tx_idle_pct = 0;
    tx_gap_pct = 0;
    link_min = 20;
    link_max = 100;
    remote_rel_min = 10;
    remote_rel_max = 50;
    remote_msg_pct = 60;
    loss_pct = 10;
    slow_class = 0;
    slow_period = 3000;
    set_buffer(0, 80, 128);
    for (int c = 1; c < CLASSES; c++) set_buffer(c, 4000, 600);
    bring_up();
    run(20000);
    bytes0 = class_bytes;
    frames0 = class_frames;
    low0 = ok_low_cycles;
    stall0 = stall_cycles;
    run(cycles);
    other = 0;
    for (int c = 1; c < CLASSES; c++) begin
      other += class_bytes[c] - bytes0[c];
      if (ok_low_cycles[c] != low0[c])
        fail($sformatf("class %0d was gated for %0d cycles", c, ok_low_cycles[c] - low0[c]));
    end
    gbps = real'(other) * 8.0 * 0.425 / real'(cycles);
    $display("MEASURED gated: classes 1 to 7 carried %0.1f Gb/s of client bytes at 425 MHz, %0d stall cycles",
             gbps, stall_cycles - stall0);
    $display("MEASURED gated: class 0 sent %0d frames and was gated %0d of %0d cycles",
             class_frames[0] - frames0[0], ok_low_cycles[0] - low0[0], cycles);
    if (stall_cycles != stall0) fail("cbf held tx_ready low while the retry unit was ready");
    if (class_frames[0] == frames0[0]) fail("class 0 sent nothing");
    if (ok_low_cycles[0] - low0[0] < cycles / 2) fail("class 0 was not gated");
    finish_traffic();
    if (frames_dropped != 0) fail($sformatf("%0d frames dropped", frames_dropped));
  endtask

  // First counts after INIT lost, then a lost update after a drained class
  task automatic test_lost();
    int c;
    defaults();
    remote_msg_pct = 0;
    remote_refresh = 1500;
    loss_pct = 0;
    bring_up();

    // Lose the first count of every class
    for (int k = 0; k < CLASSES; k++) lose_next[k] = 1;
    remote_msg_pct = 30;
    for (int i = 0; i < 30000 && !(&tx_credit_ok); i++) step();
    for (int k = 0; k < CLASSES; k++) if (!model.opened[k] || !tx_credit_ok[k]) fail($sformatf("class %0d never opened", k));
    $display("lost: every class opened at cycle %0d after its first count was lost", now);

    // Drain one class with its releases held, then lose the update that frees it
    c = rand_range(0, CLASSES - 1);
    class_mask = 1 << c;
    remote_hold = 1;
    client_mode = 3;
    for (int i = 0; i < 200 && model.held(c) >= LIVE_UNITS; i++) send_frame(c, MAX_BYTES);
    run(2000);
    if (class_open(c)) fail($sformatf("class %0d never closed (held %0d, %0d frames)", c, model.held(c), class_frames[c]));
    lose_next[c] = 1;
    remote_refresh = 4000;
    remote_refresh_at = now + 4000;
    remote_hold = 0;
    run(3000);
    if (!lose_next[c] && model.held(c) < LIVE_UNITS) $display("lost: the update of class %0d was lost", c);
    else fail($sformatf("the update was not lost (lose_next %0d, held %0d)", lose_next[c], model.held(c)));
    for (int i = 0; i < 10000 && !class_open(c); i++) step();
    if (!class_open(c)) fail($sformatf("class %0d stays gated after the refresh", c));
    else $display("lost: class %0d opened at cycle %0d from the refresh", c, now);
    finish_traffic();
  endtask

  // Present one frame on the client RX bus as delivered
  function automatic void rx_push(int c, int len, int status);
    rx_frame f;
    f = new();
    f.cls = c;
    f.len = len;
    f.status = status;
    rx_q.push_back(f);
  endfunction

  task automatic rx_wait();
    for (int i = 0; i < 5000 && (rx_q.size() > 0 || rx_cur != null); i++) step();
    run(LAT + 4);
  endtask

  task automatic release_now(int c, int units);
    release_t r;
    r.cls = c;
    r.units = units;
    r.due = now;
    r.old = 0;
    release_requests.push_back(r);
    run(1);
  endtask

  // Pulse cr_sent and return the class it carried
  task automatic send_count(output int c);
    int sent_before;
    sent_before = counts_sent;
    cr_force = 1;
    for (int i = 0; i < 8 && counts_sent == sent_before; i++) step();
    if (counts_sent == sent_before) fail("no count sent");
    c = sent_class;
    run(5);
  endtask

  // Send counts until nothing is due and every class went out once
  task automatic settle_counts();
    bit seen[CLASSES];
    int c;
    for (int i = 0; i < 40; i++) begin
      send_count(c);
      seen[c] = 1;
      if (!bd_cbf_cr_due && seen.and() != 0) break;
    end
    if (bd_cbf_cr_due) fail("counts stay due");
  endtask

  // Counting by status, rebase, round robin, refresh, deadline and overflow
  task automatic test_rxcount();
    int c;
    int lens[$];
    int set[$];
    int order[$];
    int t0;
    int t1;
    int ov;
    defaults();
    client_mode = 0;
    rx_gen_pct = 0;
    local_rel_auto = 0;
    cr_min_gap = -1;
    check_loop_b = 0;
    cfg_cbf_deadline = 16'd40;
    set_buffers(100, 600, 500, 600);
    ov = rand_range(0, CLASSES - 1);
    set_buffer(ov, 128, 20);
    bring_up();
    settle_counts();

    // Frames of every status, lengths around the unit, counted at INIT
    lens = '{64, 255, 256, 257, 511, 512, 513, 1500, 9216};
    for (int i = 0; i < 60; i++) begin
      c = rand_range(0, CLASSES - 1);
      if (c == ov) continue;
      rx_push(c, lens[rand_range(0, lens.size() - 1)], rand_range(0, 5));
    end
    rx_wait();
    rx_init_request = 1;
    run(LAT + 4);
    begin
      bit seen[CLASSES];
      for (int i = 0; i < 24 && seen.and() == 0; i++) begin
        send_count(c);
        seen[c] = 1;
      end
      for (int i = 0; i < CLASSES; i++) if (!seen[i]) fail($sformatf("count of class %0d never offered after INIT", i));
    end
    settle_counts();
    $display("rxcount: counts after INIT checked");

    // Changed classes go out round robin, each once
    set = {};
    for (int i = 0; i < CLASSES; i++) if (i != ov && chance(50)) set.push_back(i);
    if (set.size() == 0) set.push_back((ov + 1) % CLASSES);
    foreach (set[i]) release_now(set[i], rand_range(1, 255));
    run(LAT + 4);
    if (!bd_cbf_cr_due) fail("no count due after releases");
    order = {};
    for (int i = 0; i < 2 * CLASSES && bd_cbf_cr_due; i++) begin
      send_count(c);
      order.push_back(c);
    end
    run(LAT);
    if (bd_cbf_cr_due) fail("a count is still due after every changed class was sent");
    if (order.size() != set.size()) fail($sformatf("%0d counts sent for %0d changed classes", order.size(), set.size()));
    else begin
      int steps;
      steps = 0;
      for (int i = 1; i < order.size(); i++) steps += (order[i] - order[i-1] + CLASSES) % CLASSES;
      if (steps >= CLASSES) fail($sformatf("changed classes not sent in round robin (%p)", order));
      order.sort();
      if (order != set) fail($sformatf("classes sent %p, changed %p", order, set));
    end
    $display("rxcount: round robin over %0d changed classes", set.size());

    // Refresh moves through every class in turn
    send_count(c);
    for (int i = 0; i < 2 * CLASSES; i++) begin
      int next;
      send_count(next);
      if (next != (c + 1) % CLASSES) fail($sformatf("refresh went from class %0d to %0d", c, next));
      c = next;
    end
    $display("rxcount: refresh rotation checked");

    // A count waits for its deadline, then becomes urgent
    c = (ov + rand_range(1, CLASSES - 1)) % CLASSES;
    release_now(c, 3);
    t0 = int'(now);
    t1 = -1;
    for (int i = 0; i < 400 && t1 < 0; i++) begin
      step();
      if (bd_cbf_cr_urgent) t1 = int'(now);
    end
    $display("MEASURED rxcount: count urgent %0d cycles after the release (deadline %0d)", t1 - t0, cfg_cbf_deadline);
    if (t1 < 0 || t1 - t0 < int'(cfg_cbf_deadline) - LAT || t1 - t0 > int'(cfg_cbf_deadline) + LAT)
      fail($sformatf("urgent after %0d cycles, deadline %0d", t1 - t0, cfg_cbf_deadline));
    settle_counts();
    if (bd_cbf_cr_urgent) fail("urgent stays high after the count was sent");

    // A class whose buffer is under the low mark is low throughout, and its count never turns urgent
    rx_push(ov, 256, 0);
    rx_wait();
    release_now(ov, 1);
    t0 = int'(now);
    for (int i = 0; i < 400; i++) begin
      step();
      if (bd_cbf_cr_urgent) fail($sformatf("count of class %0d urgent with a buffer of %0d units", ov, rx_buf(ov)));
    end
    if (!bd_cbf_cr_due || int'(bd_cbf_cr_class) != ov) fail($sformatf("count of class %0d is not the candidate", ov));
    $display("rxcount: class %0d with a buffer of %0d units not urgent %0d cycles after its release (deadline %0d)",
             ov, rx_buf(ov), int'(now) - t0, cfg_cbf_deadline);
    settle_counts();

    // Overflow when the occupancy first exceeds the buffer
    for (int i = 0; i < 20; i++) rx_push(ov, 256, 0);
    rx_push(ov, 9216, STATUS_RETRY);
    rx_wait();
    run(2 * LAT);
    if (dut_overflows != 0) fail("overflow at the buffer size");
    rx_push(ov, 64, 0);
    rx_wait();
    if (dut_overflows != 1 || !alarm_seen) fail($sformatf("%0d overflow events one unit above the buffer", dut_overflows));
    release_now(ov, 21);
    run(2 * LAT);
    settle_counts();
    $display("rxcount: overflow checked in class %0d", ov);
    finish_traffic();
  endtask

  // A refresh round beside a low class whose count keeps changing. Classes 0 to 2
  // change between sends and class 0 is low throughout, so it goes ahead of its
  // turn every other send, and the turn must still reach every class.
  task automatic test_turn();
    int c;
    int order[$];
    bit seen[CLASSES];
    defaults();
    client_mode = 0;
    rx_gen_pct = 0;
    local_rel_auto = 0;
    cr_min_gap = -1;
    check_loop_b = 0;
    set_buffers(512, 512, 512, 512);
    set_buffer(0, 512, 100);
    bring_up();
    settle_counts();

    // Deliver one-unit frames to release one at a time
    for (int i = 0; i < 24; i++) for (c = 0; c < 3; c++) rx_push(c, 64, 0);
    rx_wait();
    settle_counts();

    // Start a round and send one count every eight cycles
    refresh_request = 1;
    run(LAT);
    for (int i = 0; i < 2 * CLASSES - 1; i++) begin
      for (c = 0; c < 3; c++) release_now(c, 1);
      send_count(c);
      order.push_back(c);
      seen[c] = 1;
    end
    $display("turn: classes sent in the refresh round %p", order);
    for (c = 0; c < CLASSES; c++)
      if (!seen[c]) fail($sformatf("class %0d not sent within %0d counts of the round start", c, 2 * CLASSES - 1));
    settle_counts();
    finish_traffic();
  endtask

  // Three classes low throughout beside five that keep changing. Every class
  // changes before each send, so each must be sent within 16 counts and a low
  // class within 6, however the low classes go ahead of their turn.
  task automatic test_lowmany();
    int c;
    int since_sent[CLASSES];
    int worst_low;
    int worst_other;
    bit is_low[CLASSES];
    defaults();
    client_mode = 0;
    rx_gen_pct = 0;
    local_rel_auto = 0;
    cr_min_gap = -1;
    check_loop_b = 0;
    set_buffers(512, 512, 512, 512);
    for (c = 0; c < CLASSES; c++) is_low[c] = 0;
    for (int k = 0; k < 3; k++) begin
      c = (3 * k + rand_range(0, 2)) % CLASSES;
      is_low[c] = 1;
      set_buffer(c, 512, 100);
    end
    bring_up();
    settle_counts();

    // Deliver one-unit frames in every class to release one at a time
    for (int i = 0; i < 48; i++) for (c = 0; c < CLASSES; c++) rx_push(c, 64, 0);
    rx_wait();
    settle_counts();
    $display("lowmany: low classes %p", is_low);

    // Change every class before each send and count the sends between two of a class
    for (c = 0; c < CLASSES; c++) since_sent[c] = 0;
    worst_low = 0;
    worst_other = 0;
    for (int i = 0; i < 44; i++) begin
      for (c = 0; c < CLASSES; c++) release_now(c, 1);
      run(LAT);
      send_count(c);
      for (int k = 0; k < CLASSES; k++) since_sent[k]++;
      if (is_low[c] && since_sent[c] > worst_low) worst_low = since_sent[c];
      if (!is_low[c] && since_sent[c] > worst_other) worst_other = since_sent[c];
      since_sent[c] = 0;
      for (int k = 0; k < CLASSES; k++) begin
        if (is_low[k] && since_sent[k] >= 6) fail($sformatf("low class %0d not sent for %0d counts", k, since_sent[k]));
        if (since_sent[k] >= 16) fail($sformatf("class %0d not sent for %0d counts", k, since_sent[k]));
      end
    end
    $display("MEASURED lowmany: longest wait %0d counts for a low class (limit 6), %0d for the others (limit 16)",
             worst_low, worst_other);
    if (worst_low == 0 || worst_other == 0) fail("some class was never sent");
    settle_counts();
    finish_traffic();
  endtask

  // A class that is the only one offered goes out at every hand-over, low or
  // not, and a class that a refresh round has sent is offered again when its
  // count changes within the same round
  task automatic test_lone();
    int c;
    int again;
    int lone[2] = '{2, 5};
    defaults();
    client_mode = 0;
    rx_gen_pct = 0;
    local_rel_auto = 0;
    cr_min_gap = -1;
    check_loop_b = 0;
    set_buffers(512, 512, 512, 512);
    set_buffer(2, 512, 100);
    bring_up();
    settle_counts();

    // Deliver one-unit frames to release one at a time
    for (int i = 0; i < 24; i++) begin
      rx_push(2, 64, 0);
      rx_push(5, 64, 0);
    end
    rx_wait();
    settle_counts();

    // Change one class alone, the low class 2 and then class 5
    foreach (lone[k]) begin
      for (int i = 0; i < 6; i++) begin
        release_now(lone[k], 1);
        run(LAT);
        send_count(c);
        if (c != lone[k]) fail($sformatf("class %0d sent while only class %0d changed", c, lone[k]));
      end
      $display("lone: class %0d sent at each of 6 hand-overs", lone[k]);
    end

    // Start a round and change the low class before every send
    refresh_request = 1;
    run(LAT);
    again = 0;
    for (int i = 0; i < CLASSES; i++) begin
      release_now(2, 1);
      run(LAT);
      send_count(c);
      if (c == 2) again++;
    end
    $display("MEASURED lone: class 2 sent %0d times in the first %0d counts of a refresh round (at least 3)", again,
             CLASSES);
    if (again < 3) fail($sformatf("class 2 sent %0d times in a round while its count kept changing", again));
    settle_counts();
    finish_traffic();
  endtask

  // Credit off: nothing gated, dropped or charged, counts still offered
  task automatic test_nocredit(int cycles);
    defaults();
    cfg_credit_en = 0;
    client_mode = 2;
    remote_msg_pct = 0;
    check_loop_a = 0;
    bring_up();
    run(cycles);
    finish_traffic();
    if (frames_dropped != 0) fail($sformatf("%0d frames dropped with credit off", frames_dropped));
  endtask

  // Let the partner keep everything for 6,000 cycles and check the peak it holds of
  // class c against the buffer. The partner still keeps everything afterwards.
  task automatic check_hold_peak(input int c, input string name);
    int units;
    int most = 0;
    remote_hold = 1;
    for (int i = 0; i < 6000; i++) begin
      step();
      units = diff16(remote_d[c], remote_rel[c]);
      if (units > most) most = units;
    end
    $display("MEASURED %s: the partner holds %0d units of class %0d at most, buffer %0d", name, most, c,
             tx_buf(c));
    if (most > tx_buf(c)) fail($sformatf("the partner holds %0d units of a %0d-unit buffer", most, tx_buf(c)));
  endtask

  // CREDIT_EN set on a running link after more than 2^15 units of one class
  // were exchanged: the gate must close at the partner's buffer
  task automatic test_creditset();
    int c;
    defaults();
    cfg_credit_en = 0;
    client_mode = 2;
    c = rand_range(0, CLASSES - 1);
    class_mask = 1 << c;
    len_mode = 1;
    llr_ready_pct = 100;
    tx_idle_pct = 0;
    tx_gap_pct = 0;
    remote_rel_max = 100;
    set_buffers(600, 600, 600, 600);
    bring_up();
    for (int i = 0; i < 200 && wrap_charged < 34000; i++) run(1000);
    $display("creditset: %0d units of class %0d exchanged with credit off", wrap_charged, c);
    if (wrap_charged < 34000) fail("fewer than 2^15 units exchanged");

    // Credit on, the partner keeps everything and the client obeys
    cfg_credit_en = 1;
    client_mode = 1;
    check_hold_peak(c, "creditset");
    if (class_open(c)) fail($sformatf("class %0d still open with %0d units held", c, model.held(c)));
    remote_hold = 0;
    finish_traffic();
  endtask

  // Write CBF_TX_BUF of one class as the register block passes it on
  task automatic write_tx_buf(int c, int units);
    // Change it away from the clock edge
    @(negedge clk);
    #0.1;
    if (units < tx_buf(c)) buf_lowered_at[c] = now;
    cfg_cbf_tx_buf[15*c+:15] = 15'(units);
    buf_pending_class = c;
    buf_pending_units = units;
    buf_pending_at = now + 2;
  endtask

  // Wait until the session drops and comes back
  task automatic restart_session();
    drop_request = 1;
    for (int i = 0; i < 5000 && a_up; i++) step();
    for (int i = 0; i < 20000 && !a_up; i++) step();
    if (!a_up) fail("the session did not come back");
  endtask

  // Wait until every taken frame has left cbf
  task automatic wait_out();
    for (int i = 0; i < 20000 && (tx_pending || tx_cur != null || directed_q.size() > 0 || expect_q.size() > 0
         || out_cur != null); i++)
      step();
    run(LAT);
  endtask

  // A beat with two starts of an open class, held on the bus while the session
  // restarts, is sent once its class opens again
  task automatic test_restart();
    int c;
    int drops0;
    int out0;
    defaults();
    client_mode = 3;
    client_late = 1;
    err_pct = 0;
    c = rand_range(0, CLASSES - 1);
    set_buffers(600, 600, 600, 600);
    bring_up();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 5000 && !tx_credit_ok[c]; i++) step();
      drops0 = dut_drops;
      out0 = frames_out;

      // Build the beat while the retry unit is not ready
      llr_ready_pct = 0;
      run(2);
      directed_q.push_back(new_frame(c, 40));
      directed_q.push_back(new_frame(c, 40));
      run(4);
      if (!tx_pending || directed_q.size() != 0) fail("testbench: the beat with two starts is not on the bus");

      restart_session();
      run(rand_range(0, 40));
      llr_ready_pct = 100;
      wait_out();
      $display("restart: round %0d, %0d of 2 held starts sent, %0d dropped", round, frames_out - out0,
               dut_drops - drops0);
      if (frames_out - out0 != 2 || dut_drops != drops0)
        fail($sformatf("%0d of the 2 held starts sent, %0d dropped", frames_out - out0, dut_drops - drops0));
    end
    finish_traffic();
    if (frames_dropped != 0) fail($sformatf("%0d frames dropped", frames_dropped));
  endtask

  // Cycle, counted from the register block's sample cycle or from the cycle
  // the last segment is taken, in which the flag and the balance of class c
  // first differ from their values in the cycle after. Values are read just
  // after each cycle is sampled.
  task automatic measure_change(int c, longint from, string what);
    logic flag0;
    logic [16:0] balance0;
    int flag_at;
    int gate_at;
    while (now < from + 1) #0.05;
    flag0 = tx_credit_ok[c];
    balance0 = dut.u_tx.held_q[c];
    flag_at = -1;
    gate_at = -1;
    for (int k = 2; k < 14; k++) begin
      while (now < from + k) #0.05;
      if (flag_at < 0 && tx_credit_ok[c] != flag0) flag_at = int'(now - from);
      if (gate_at < 0 && dut.u_tx.held_q[c] != balance0) gate_at = int'(now - from);
    end
    step();
    $display("MEASURED lowbuf: %s, tx_credit_ok changes in cycle +%0d, the gate in cycle +%0d", what, flag_at, gate_at);
    if (flag_at < 0 || gate_at < 0) fail($sformatf("%s: no change seen", what));
  endtask

  // CBF_TX_BUF of a class at full rate lowered and raised again at random
  // phases, with a client that obeys tx_credit_ok
  task automatic test_lowbuf();
    int c;
    int d;
    tx_frame f;
    defaults();
    client_mode = 3;
    err_pct = 0;
    llr_ready_pct = 100;
    tx_idle_pct = 0;
    tx_gap_pct = 0;
    check_loop_a = 0;
    c = rand_range(0, CLASSES - 1);
    d = (c + 1) % CLASSES;
    set_buffers(600, 600, 600, 600);
    bring_up();
    run(2000);

    // Delays on an idle class. A write in sample cycle s shows on the
    // configuration outputs in cycle s+1.
    write_tx_buf(d, 60);
    measure_change(d, now, "CBF_TX_BUF lowered in sample cycle s");
    write_tx_buf(d, 600);
    measure_change(d, now, "CBF_TX_BUF raised in sample cycle s");
    write_tx_buf(d, 107);
    run(20);
    f = new_frame(d, 600);
    directed_q.push_back(f);
    for (int i = 0; i < 200 && !f.ended; i++) step();
    measure_change(d, now, "refund of a frame whose last segment is taken in cycle t");
    wait_out();
    write_tx_buf(d, 600);
    run(20);

    // Full rate on class c with the buffer lowered and raised
    client_mode = 1;
    client_late = 1;
    class_mask = 1 << c;
    len_mode = 2;
    for (int k = 0; k < 30; k++) begin
      run(rand_range(150, 400));
      write_tx_buf(c, 80);
      run(rand_range(20, 200));
      write_tx_buf(c, 600);
    end
    $display("lowbuf: %0d frames of class %0d sent around 30 writes", class_frames[c], c);
    finish_traffic();
    if (frames_dropped != 0 || dut_drops != 0)
      fail($sformatf("%0d starts dropped, %0d drops counted", frames_dropped, dut_drops));
  endtask

  // A frame taken in the last cycle before a link drop waits for the retry
  // unit across the session restart and is discarded, and the class then
  // keeps within the partner's buffer
  task automatic test_dropbeat();
    int c;
    int started0;
    defaults();
    client_mode = 3;
    err_pct = 0;
    c = rand_range(0, CLASSES - 1);
    set_buffers(360, 360, 360, 360);
    bring_up();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 5000 && !tx_credit_ok[c]; i++) step();
      llr_ready_pct = 100;
      started0 = frames_started;
      directed_q.push_back(new_frame(c, MAX_BYTES));
      for (int i = 0; i < 100 && frames_started == started0; i++) step();

      // The retry unit stops at once and the link drops
      llr_ready_pct = 0;
      restart_session();
      run(rand_range(0, 40));
      llr_ready_pct = 100;
      wait_out();
      $display("dropbeat: round %0d, %0d frames discarded at session starts", round, frames_discarded);
    end
    if (frames_discarded != 6) fail($sformatf("%0d frames discarded, 6 expected", frames_discarded));

    // The partner keeps everything while the client sends maximum frames
    client_mode = 2;
    class_mask = 1 << c;
    len_mode = 1;
    check_hold_peak(c, "dropbeat");
    remote_hold = 0;
    finish_traffic();
  endtask

  // With retry off, a frame taken in the last cycle before a link drop waits
  // for the retry unit across the link's session start and must be sent whole,
  // because the MAC keeps every frame that the port took
  task automatic test_dropkeep();
    int c;
    int out0;
    defaults();
    cfg_retry_en = 0;
    client_mode = 3;
    err_pct = 0;
    // The partner counts the waiting frame in the new session, which has not
    // charged it, so the sender's balance is not checked here
    check_loop_a = 0;
    c = rand_range(0, CLASSES - 1);
    set_buffers(360, 360, 360, 360);
    bring_up();
    for (int round = 0; round < 6; round++) begin
      int started0;
      for (int i = 0; i < 5000 && !tx_credit_ok[c]; i++) step();
      llr_ready_pct = 100;
      started0 = frames_started;
      out0 = frames_out;
      directed_q.push_back(new_frame(c, MAX_BYTES));
      for (int i = 0; i < 100 && frames_started == started0; i++) step();

      // The retry unit stops at once and the link drops
      llr_ready_pct = 0;
      restart_session();
      run(rand_range(0, 40));
      llr_ready_pct = 100;
      wait_out();
      $display("dropkeep: round %0d, %0d of 1 frame sent, %0d discarded at session starts", round,
               frames_out - out0, frames_discarded);
      if (frames_out - out0 != 1) fail($sformatf("round %0d: %0d of 1 frame sent", round, frames_out - out0));
    end
    if (frames_discarded != 0) fail($sformatf("%0d frames discarded with retry off", frames_discarded));
    finish_traffic();
  endtask

  // Counts of one class in each direction pass 2^16
  task automatic test_wrap();
    int c;
    defaults();
    c = rand_range(0, CLASSES - 1);
    class_mask = 1 << c;
    rx_class_mask = 1 << ((c + 3) % CLASSES);
    len_mode = 1;
    rx_len_mode = 1;
    llr_ready_pct = 100;
    tx_idle_pct = 0;
    tx_gap_pct = 0;
    rx_idle_pct = 0;
    rx_gen_pct = 100;
    retry_pct = 2;
    remote_rel_max = 100;
    local_rel_max = 100;
    set_buffers(2000, 2000, 2000, 2000);
    bring_up();
    for (int i = 0; i < 400 && (wrap_charged < 70000 || wrap_rel < 70000); i++) run(1000);
    $display("wrap: %0d units charged, %0d released", wrap_charged, wrap_rel);
    if (wrap_charged < 70000 || wrap_rel < 70000) fail("counts did not pass 2^16");
    finish_traffic();
  endtask

  initial begin
    int cycles;
    model = new();
    for (int c = 0; c < CLASSES; c++) begin
      live_since[c] = -1;
      buf_lowered_at[c] = -1;
      for (int i = 0; i < LAT; i++) held_hist[c][i] = GATED;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "obey";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    // Cycle trace of one class for debugging
    if ($value$plusargs("trace=%d", trace_class)) void'($value$plusargs("from=%d", trace_from));
    void'($urandom(seed));
    $display("%s: seed %0d", test_name, seed);
    defaults();
    case (test_name)
      "obey": test_random(1, cycles, 0, 0);
      "obeylate": begin
        late_default = 1;
        test_random(1, cycles, 0, 0);
      end
      "droplate": begin
        late_default = 1;
        test_random(1, cycles, 4, 0);
      end
      "disobey": test_random(0, cycles, 0, 0);
      "drop": test_random(1, cycles, 4, 0);
      "reset": begin
        local_slow_class = rand_range(0, CLASSES - 1);
        local_slow_delay = 4000;
        test_random(0, cycles, 0, 4);
      end
      "charge": test_charge(0);
      "badcharge": test_charge(1);
      "gated": test_gated(cycles / 2);
      "lost": test_lost();
      "rxcount": test_rxcount();
      "nocredit": test_nocredit(cycles / 2);
      "wrap": test_wrap();
      "creditset": test_creditset();
      "restart": test_restart();
      "lowbuf": test_lowbuf();
      "dropbeat": test_dropbeat();
      "dropkeep": test_dropkeep();
      "turn": test_turn();
      "lowmany": test_lowmany();
      "lone": test_lone();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d frames started against a low gate with credit held were forwarded", test_name, low_gate_forwarded);
    $display("%s: %0d frames started, %0d forwarded, %0d dropped, %0d RX frames, %0d releases, %0d counts sent, %0d messages lost",
             test_name, frames_started, frames_forwarded, frames_dropped, rx_frames, releases,
             counts_sent, msgs_lost);
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $display("%0d passed, %0d failed", errors == 0, errors != 0);
    if (errors != 0) $fatal(1, "cbf test failed");
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 64'd20_000_000);
    $display("FAIL %s seed %0d watchdog", test_name, seed);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

endmodule
