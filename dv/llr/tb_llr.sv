// Retry unit testbench

`timescale 1ps / 1ps

module tb_llr;

  `include "bd_llr_model.svh"

  localparam int PERIOD = 2353;
  localparam int REDIRECT_LIMIT = 8;
  localparam int REPLAY_SHARE = 4;
  localparam int NACK_SHARE = 2;
  localparam int MSG_BUDGET = 8;
  localparam int DROP_SLACK = 3;

  bit clk = 0;
  logic rst_n = 0;
  always #(PERIOD / 2) clk = ~clk;

  // Flag the first cycle out of reset as the port's reset synchronizer does
  logic rst_seen;
  wire  rst_first = rst_n && !rst_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b0;
    else rst_seen <= 1'b1;
  end

  // Configuration
  logic          cfg_retry_en;
  logic [   7:0] cfg_llr_ack_frames;
  logic [  15:0] cfg_llr_ack_time;
  logic [  19:0] cfg_llr_replay_timeout;
  logic [  15:0] cfg_llr_nack_resend;
  logic [  15:0] cfg_llr_refresh;
  logic [  15:0] cfg_cbf_deadline;
  logic          link_up;
  logic          remote_fault;

  // Client TX bus into the unit
  logic          tx_valid;
  logic [1023:0] tx_data;
  logic [   7:0] tx_sop;
  logic [   7:0] tx_eop;
  logic [   7:0] tx_err;
  logic [  31:0] tx_empty;
  logic [  23:0] tx_class;
  logic [   7:0] tx_ts_req;
  logic [ 127:0] tx_ts_tag;
  wire           tx_ready;

  // Unit output to mtx
  wire           out_valid;
  wire  [1023:0] out_data;
  wire  [   7:0] out_sop;
  wire  [   7:0] out_eop;
  wire  [   7:0] out_err;
  wire  [  31:0] out_empty;
  wire  [  23:0] out_class;
  wire  [   7:0] out_ts_req;
  wire  [ 127:0] out_ts_tag;
  wire  [  95:0] out_seq;
  wire  [  15:0] out_replay;
  wire           out_abort;
  logic          mtx_ready;
  logic          mtx_empty = 1'b1;

  // mrx beats into the unit
  logic          in_valid;
  logic [1023:0] in_data;
  logic [   7:0] in_sop;
  logic [   7:0] in_eop;
  logic [  31:0] in_empty;
  logic [  23:0] in_class;
  logic [  23:0] in_status;
  logic [  95:0] in_seq;
  logic [  15:0] in_replay;
  logic [   1:0] in_ts_valid;
  logic [   5:0] in_ts_seg;
  logic [ 159:0] in_ts_time;

  // Frame starts that the MAC holds behind delineation
  logic [   6:0] in_held = '0;

  // Client RX bus
  wire           rx_valid;
  wire  [1023:0] rx_data;
  wire  [   7:0] rx_sop;
  wire  [   7:0] rx_eop;
  wire  [  31:0] rx_empty;
  wire  [  23:0] rx_class;
  wire  [  23:0] rx_status;
  wire  [   1:0] rx_ts_valid;
  wire  [   5:0] rx_ts_seg;
  wire  [ 159:0] rx_ts_time;
  wire  [   3:0] rx_ts_replay;

  // Messages
  logic [   3:0] msg_in_valid;
  logic [ 191:0] msg_in;
  logic          nack_in_valid;
  logic [  47:0] nack_in;
  logic          start_ack_in_valid;
  logic [  11:0] start_ack_in;
  wire  [  11:0] dut_ack;
  wire           dut_ack_valid;
  logic          uncorr;
  wire           msg_valid;
  wire  [  47:0] msg_data;
  wire           msg_urgent;
  wire           msg_nack;
  logic          pcs_ready;

  // The PCS takes no message while the link is down
  wire           pcs_take = pcs_ready && link_up && !remote_fault;

  // Credit unit side
  logic          cr_due;
  logic          cr_urgent;
  logic          cr_small;
  logic [   2:0] cr_class;
  logic [  15:0] cr_count;
  logic          cr_ahead;
  wire           cr_sent;
  wire  [   2:0] cr_sent_class;
  wire  [  15:0] cr_sent_count;
  wire           cr_sent_ahead;
  wire           refresh;
  logic          hold_init_ack;
  wire           session_up;
  wire           init_done;
  wire           rx_init;
  wire           rx_reset_mark;
  wire           link_drop;

  // Events
  wire           ev_nack_sent;
  wire           ev_nack_taken;
  wire           ev_replay;
  wire           ev_timeout;
  wire  [   3:0] ev_dup;
  wire           ev_future;
  wire           ev_init;
  wire  [   3:0] ev_link_drop;
  wire           alarm_timeout;

  bd_llr dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_first             (rst_first),
      .cfg_retry_en          (cfg_retry_en),
      .cfg_llr_ack_frames    (cfg_llr_ack_frames),
      .cfg_llr_ack_time      (cfg_llr_ack_time),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .cfg_llr_nack_resend   (cfg_llr_nack_resend),
      .cfg_llr_refresh       (cfg_llr_refresh),
      .link_up               (link_up),
      .bd_cdc_remote_fault   (remote_fault),
      .tx_valid              (tx_valid),
      .tx_ready              (tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (tx_valid),
      .bd_cbf_tx_data        (tx_data),
      .bd_cbf_tx_sop         (tx_sop),
      .bd_cbf_tx_eop         (tx_eop),
      .bd_cbf_tx_err         (tx_err),
      .bd_cbf_tx_empty       (tx_empty),
      .bd_cbf_tx_class       (tx_class),
      .bd_cbf_tx_ts_req      (tx_ts_req),
      .bd_cbf_tx_ts_tag      (tx_ts_tag),
      .bd_llr_tx_ready       (tx_ready),
      .bd_llr_tx_valid       (out_valid),
      .bd_llr_tx_data        (out_data),
      .bd_llr_tx_sop         (out_sop),
      .bd_llr_tx_eop         (out_eop),
      .bd_llr_tx_err         (out_err),
      .bd_llr_tx_empty       (out_empty),
      .bd_llr_tx_class       (out_class),
      .bd_llr_tx_ts_req      (out_ts_req),
      .bd_llr_tx_ts_tag      (out_ts_tag),
      .bd_llr_tx_link        (),
      .bd_llr_seq            (out_seq),
      .bd_llr_replay         (out_replay),
      .bd_llr_abort          (out_abort),
      .bd_llr_purge          (),
      .bd_mtx_tx_ready       (mtx_ready),
      .bd_mtx_tx_empty       (mtx_empty),
      .bd_mrx_rx_valid       (in_valid),
      .bd_mrx_rx_data        (in_data),
      .bd_mrx_rx_sop         (in_sop),
      .bd_mrx_rx_eop         (in_eop),
      .bd_mrx_rx_empty       (in_empty),
      .bd_mrx_rx_class       (in_class),
      .bd_mrx_rx_status      (in_status),
      .bd_mrx_rx_seq         (in_seq),
      .bd_mrx_rx_replay      (in_replay),
      .bd_mrx_ts_valid       (in_ts_valid),
      .bd_mrx_ts_seg         (in_ts_seg),
      .bd_mrx_ts_time        (in_ts_time),
      .rx_valid              (rx_valid),
      .rx_data               (rx_data),
      .rx_sop                (rx_sop),
      .rx_eop                (rx_eop),
      .rx_empty              (rx_empty),
      .rx_class              (rx_class),
      .rx_status             (rx_status),
      .rx_ts_valid           (rx_ts_valid),
      .rx_ts_seg             (rx_ts_seg),
      .rx_ts_time            (rx_ts_time),
      .rx_ts_replay          (rx_ts_replay),
      .bd_mrx_msg_valid      (msg_in_valid),
      .bd_mrx_msg            (msg_in),
      .bd_mrx_ack_valid      (start_ack_in_valid),
      .bd_mrx_ack            (start_ack_in),
      .bd_mrx_held_starts    (in_held),
      .bd_cdc_nack_valid     (nack_in_valid),
      .bd_cdc_nack_msg       (nack_in),
      .bd_cdc_uncorr         (uncorr),
      .bd_llr_msg_valid      (msg_valid),
      .bd_llr_msg_data       (msg_data),
      .bd_llr_msg_urgent     (msg_urgent),
      .bd_llr_msg_nack       (msg_nack),
      .bd_llr_ack            (dut_ack),
      .bd_llr_ack_valid      (dut_ack_valid),
      .bd_pcs_msg_ready      (pcs_take),
      .bd_cbf_cr_due         (cr_due),
      .bd_cbf_cr_urgent      (cr_urgent),
      .bd_cbf_cr_class       (cr_class),
      .bd_cbf_cr_count       (cr_count),
      .bd_cbf_cr_ahead       (cr_ahead),
      .bd_llr_cr_sent        (cr_sent),
      .bd_llr_cr_sent_class  (cr_sent_class),
      .bd_llr_cr_sent_count  (cr_sent_count),
      .bd_llr_cr_sent_ahead  (cr_sent_ahead),
      .bd_llr_refresh        (refresh),
      .bd_cbf_hold_init_ack  (hold_init_ack),
      .bd_llr_tx_session_up  (session_up),
      .bd_llr_tx_init_done   (init_done),
      .bd_llr_rx_init        (rx_init),
      .bd_llr_rx_reset_mark  (rx_reset_mark),
      .bd_llr_link_drop      (link_drop),
      .bd_llr_ev_nack_sent   (ev_nack_sent),
      .bd_llr_ev_nack_taken  (ev_nack_taken),
      .bd_llr_ev_replay      (ev_replay),
      .bd_llr_ev_timeout     (ev_timeout),
      .bd_llr_ev_dup         (ev_dup),
      .bd_llr_ev_future      (ev_future),
      .bd_llr_ev_init        (ev_init),
      .bd_llr_ev_link_drop   (ev_link_drop),
      .bd_llr_alarm_timeout  (alarm_timeout)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cyc = 0;
  int fail_prints = 0;
  string test_name = "basic";
  int watchdog = 200000;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (fail_prints < 40) begin
        fail_prints++;
        $display("FAIL cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // Test knobs, rates in permille unless named _pct
  int k_size_mode = 0;
  int k_rx_size_mode = 0;
  int k_client_pct = 97;
  int k_gap_pct = 8;
  int k_mtx_ready_pct = 90;
  int k_pcs_ready_pct = 60;
  int k_pcs_wait_urgent = 4;
  int k_pcs_wait = 40;
  int k_rx_pct = 92;
  int k_line_delay = 60;
  int k_early_delay = 20;
  int k_corr_delay = 50;
  int k_back_delay = 60;
  int k_line_poison = 0;
  int k_line_lost = 0;
  int k_ack_loss = 0;
  int k_nack_early_loss = 0;
  int k_nack_corr_loss = 0;
  int k_nack_dup = 0;
  int k_nack_stale = 0;
  int k_nack_damage = 0;
  bit k_nack_r6 = 0;
  bit k_nack_lose_all = 0;
  int k_rx_poison = 0;
  int k_rx_fcs = 0;
  int k_rx_length = 0;
  int k_rx_lost = 0;
  int k_rx_abort = 0;
  int k_rx_err = 30;
  int k_rx_pulse = 0;
  int k_back_loss = 0;
  int k_pr_ack_frames = 4;
  int k_pr_ack_time = 64;
  int k_pr_resend = 1500;
  bit k_pr_ack_hold = 0;
  int k_ps_window = 2047;
  int k_ps_timeout = 6000;
  int k_ps_init_period = 700;
  int k_hold_cycles = 20;
  bit k_idle_beats = 0;
  bit k_fragment = 0;
  int k_inject_seq = -1;
  // START placed in the MAC ahead of the partner's next INIT
  int k_lag_seq = -1;
  int k_first_seq = -1;
  bit k_back_ack_hold = 0;
  // Share of the partner's ACKs that ride in START words (per mille), START ACKs outside the
  // sender's window injected in a cycle (per mille), and the check of A against the model
  int k_start_ack = 0;
  int k_start_junk = 0;
  bit k_check_acked = 0;

  // Frame content, a function of frame and segment
  function automatic logic [31:0] mix32(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB352D;
    x = x ^ (x >> 15);
    x = x * 32'h846CA68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [127:0] seg_data(int id, int seg);
    logic [127:0] v;
    for (int j = 0; j < 4; j++) v[32*j+:32] = mix32((32'(id) * 32'h9E3779B1) ^ 32'(seg * 4 + j));
    return v;
  endfunction

  function automatic bit seg_match(logic [127:0] a, logic [127:0] b, int n);
    for (int k = 0; k < n; k++) if (a[8*k+:8] !== b[8*k+:8]) return 0;
    return 1;
  endfunction

  function automatic int nsegs(int len);
    return (len + 15) / 16;
  endfunction

  function automatic bit chance(int permille);
    return permille > 0 && $urandom_range(0, 999) < permille;
  endfunction

  function automatic int pick_len(int mode);
    int r;
    case (mode)
      1: return $urandom_range(1, 48);
      2: return 9212;
      3: return $urandom_range(1, 16);
      default: begin
        r = $urandom_range(0, 99);
        if (r < 70) return $urandom_range(1, 200);
        if (r < 92) return $urandom_range(201, 2000);
        return $urandom_range(2001, 9212);
      end
    endcase
  endfunction

  typedef struct {
    int len;
    int cls;
    bit err;
    bit ts;
    int tag;
  } frame_t;
  frame_t frames[int];

  // Next input values, applied at the falling edge
  logic          nx_tx_valid;
  logic [1023:0] nx_tx_data;
  logic [   7:0] nx_tx_sop;
  logic [   7:0] nx_tx_eop;
  logic [   7:0] nx_tx_err;
  logic [  31:0] nx_tx_empty;
  logic [  23:0] nx_tx_class;
  logic [   7:0] nx_tx_ts_req;
  logic [ 127:0] nx_tx_ts_tag;
  int            nx_meta_id      [8];
  int            cur_meta_id     [8];
  logic          nx_in_valid;
  logic [1023:0] nx_in_data;
  logic [   7:0] nx_in_sop;
  logic [   7:0] nx_in_eop;
  logic [  31:0] nx_in_empty;
  logic [  23:0] nx_in_class;
  logic [  23:0] nx_in_status;
  logic [  95:0] nx_in_seq;
  logic [  15:0] nx_in_replay;
  logic [   1:0] nx_in_ts_valid;
  logic [   5:0] nx_in_ts_seg;
  logic [ 159:0] nx_in_ts_time;
  logic [   6:0] nx_in_held = '0;
  logic [   3:0] nx_msg_in_valid;
  logic [ 191:0] nx_msg_in;
  logic          nx_nack_in_valid;
  logic [  47:0] nx_nack_in;
  logic          nx_start_ack_in_valid;
  logic [  11:0] nx_start_ack_in;
  logic          nx_uncorr;
  logic          nx_mtx_ready;
  logic          nx_pcs_ready;
  logic          nx_cr_due;
  logic          nx_cr_urgent;
  logic          nx_cr_small;
  logic [   2:0] nx_cr_class;
  logic [  15:0] nx_cr_count;
  logic          nx_cr_ahead;

  // Link and reset state seen by the models
  bit in_reset = 0;
  bit started = 0;
  int reset_end = -1000;
  bit link_ok = 0;
  int n_drops_model = 0;
  int link_down_at = -1000;

  // ---------------------------------------------------------------- TX side

  // Client driver
  int cl_next_id = 1;
  int cl_cur = 0;
  int cl_seg = 0;
  int cl_queued = 0;
  bit cl_traffic = 0;
  int cl_force_len = 0;
  int cl_force_ts = -1;

  function automatic int new_client_frame();
    frame_t f;
    int id = cl_next_id++;
    f.len = cl_force_len > 0 ? cl_force_len : pick_len(k_size_mode);
    f.cls = $urandom_range(0, 7);
    f.err = chance(15);
    f.ts = cl_force_ts >= 0 ? cl_force_ts[0] : chance(300);
    f.tag = $urandom_range(0, 65535);
    frames[id] = f;
    return id;
  endfunction

  // Build the next client beat; it is held until taken, so the driver state moves now
  function automatic void cl_build();
    int s = 0;
    int sops = 0;
    int eops = 0;
    int n;
    nx_tx_data = '0;
    nx_tx_sop = '0;
    nx_tx_eop = '0;
    nx_tx_err = '0;
    nx_tx_empty = '0;
    nx_tx_class = '0;
    nx_tx_ts_req = '0;
    nx_tx_ts_tag = '0;
    for (int i = 0; i < 8; i++) nx_meta_id[i] = 0;
    while (s < 8) begin
      if (cl_cur != 0) begin
        n = nsegs(frames[cl_cur].len);
        nx_tx_data[128*s+:128] = seg_data(cl_cur, cl_seg);
        nx_meta_id[s] = cl_cur;
        if (cl_seg == n - 1) begin
          nx_tx_eop[s] = 1;
          nx_tx_err[s] = frames[cl_cur].err;
          nx_tx_empty[4*s+:4] = 4'(16 * n - frames[cl_cur].len);
          eops++;
          cl_cur = 0;
        end else cl_seg++;
        s++;
      end else begin
        if (!cl_traffic || sops == 2 || eops == 2) break;
        if (chance(k_gap_pct * 10)) begin
          s++;
          continue;
        end
        if (cl_queued == 0) cl_queued = new_client_frame();
        nx_tx_sop[s] = 1;
        nx_tx_class[3*s+:3] = 3'(frames[cl_queued].cls);
        nx_tx_ts_req[s] = frames[cl_queued].ts;
        nx_tx_ts_tag[16*s+:16] = 16'(frames[cl_queued].tag);
        sops++;
        cl_cur = cl_queued;
        cl_seg = 0;
        cl_queued = 0;
      end
    end
  endfunction

  // Sender model and output checker
  lm_sender txm = new;
  int tx_sess = 0;
  bit txs_up = 0;
  int txs_down_at = -1000;
  int txs_up_at = -1000;
  int dut_init_epoch = -1;
  int init_epoch_prev = -1;
  int epochs_unsent = 0;
  int sess_ids[$];
  int sess_of[int];
  int abs_of[int];
  int base_seg[int];
  int txcount[int];
  int buf_beats[$];
  int in_pos = 0;
  bit out_open = 0;
  int out_abs = -1;
  int out_seg = 0;
  int exp_next = 0;
  bit out_replaying = 0;

  typedef struct {
    int target;
    bit mandatory;
    int age;
    int limit;
    int born;
    int stalls;
  } redirect_t;
  redirect_t redir[$];
  bit abort_seen = 0;
  int to_timer = 0;
  int replay_lat_max = -1;
  int replay_lat_clean_max = -1;
  int n_redirects = 0;
  int cov[string];
  int n_nack_acted = 0;

  // START ACKs, and the ACK that the unit's own START words would carry
  int n_start_junk = 0;
  int n_start_acks_taken = 0;
  int n_acked_checked = 0;
  int n_acked_mismatch = 0;
  int acked_hist[4] = '{0, 0, 0, 0};
  int retry_off_run = 0;
  int rx_down_run = 0;
  int n_valid_checked = 0;
  int n_valid_cycles = 0;
  int n_valid_off_bad = 0;
  int n_valid_down_bad = 0;
  int n_stale_valid = 0;
  int stale_e = -1;
  int stale_from = -1;
  int stale_until = -1;
  int n_stale_windows = 0;
  int take_cycles[$];
  int n_timeouts_model = 0;
  int n_tx_taken = 0;
  int n_tx_starts = 0;
  int n_tx_replayed = 0;
  int n_aborts = 0;
  int n_window_max = 0;
  int n_buf_max = 0;
  int stuck = 0;
  int mtx_ready_run = 0;
  bit out_hold_prev = 0;
  logic [1351:0] out_prev;
  bit abort_prev = 0;
  int sess_mismatch = 0;
  int n_init_done = 0;
  int n_sessions_model = 0;

  function automatic void tx_new_session();
    tx_sess++;
    n_sessions_model++;
    txs_up = 1;
    txs_up_at = cyc;
    txm.init();
    sess_ids.delete();
    txcount.delete();
    buf_beats.delete();
    base_seg.delete();
    redir.delete();
    in_pos = 0;
    out_open = 0;
    out_abs = -1;
    exp_next = 0;
    abort_seen = 0;
    to_timer = 0;
    init_epoch_prev = dut_init_epoch;
  endfunction

  function automatic void tx_drop();
    txs_up = 0;
    txs_down_at = cyc;
    redir.delete();
    out_abs = -1;
    abort_seen = 0;
  endfunction

  function automatic int out_pos();
    if (out_open && out_abs >= 0 && base_seg.exists(out_abs)) return base_seg[out_abs] + out_seg;
    if (exp_next < sess_ids.size()) return base_seg[exp_next];
    return in_pos;
  endfunction

  // A client beat was taken
  function automatic void cl_accept();
    int touched = -1;
    int id;
    n_tx_taken++;
    // With retry off only the frame in progress may finish while the link is down
    if (!cfg_retry_en && tx_sop != 0 && !link_ok && cyc - link_down_at > DROP_SLACK && (cur_meta_id[0] == 0 || tx_sop[0]))
      check(0, "client frame started while the link is down with retry off");
    for (int s = 0; s < 8; s++) begin
      id = cur_meta_id[s];
      if (id == 0) continue;
      if (tx_sop[s]) begin
        if (!cfg_retry_en || txs_up) begin
          abs_of[id] = sess_ids.size();
          sess_of[id] = tx_sess;
          base_seg[sess_ids.size()] = in_pos;
          sess_ids.push_back(id);
          txm.next_new = sess_ids.size();
          if (cfg_retry_en) begin
            if (sess_ids.size() - txm.acked > n_window_max) n_window_max = sess_ids.size() - txm.acked;
            check(sess_ids.size() - txm.acked <= LM_WINDOW, $sformatf(
                  "window exceeded: %0d frames outstanding", sess_ids.size() - txm.acked));
          end
        end else begin
          sess_of[id] = -1;
          check(cyc - txs_down_at <= DROP_SLACK, "client frame taken while the sender has no session");
        end
      end
      if (sess_of.exists(id) && sess_of[id] == tx_sess && (txs_up || !cfg_retry_en)) begin
        if (abs_of[id] > touched) touched = abs_of[id];
        in_pos++;
      end
    end
    if (touched >= 0 && cfg_retry_en) begin
      buf_beats.push_back(touched);
      while (buf_beats.size() > 0 && buf_beats[0] < txm.acked) void'(buf_beats.pop_front());
      if (buf_beats.size() > n_buf_max) n_buf_max = buf_beats.size();
      check(buf_beats.size() <= LM_BUF_BEATS, $sformatf(
            "replay buffer over-full: %0d unacknowledged beats", buf_beats.size()));
    end
  endfunction

  // Line events for the partner receiver
  typedef struct {
    int at;
    int seq;
    int abs;
    int kind;
    int fault;
  } line_t;
  line_t line_q[$];
  int lose_plan[$];
  int poison_plan[$];

  function automatic void line_event(int abs, int kind);
    line_t l;
    int tx_number = txcount.exists(abs) ? txcount[abs] - 1 : 0;
    int key = abs * 16 + tx_number;
    l.at = cyc + k_line_delay;
    l.seq = abs & LM_SEQ_MASK;
    l.abs = abs;
    l.kind = kind;
    l.fault = 0;
    if (chance(k_line_poison)) l.fault = 1;
    if (chance(k_line_lost)) l.fault = 2;
    foreach (poison_plan[i]) if (poison_plan[i] == key) l.fault = 1;
    foreach (lose_plan[i]) if (lose_plan[i] == key) l.fault = 2;
    if (cfg_retry_en) line_q.push_back(l);
  endfunction

  function automatic void redirect_add(int target, bit mandatory, int limit);
    redirect_t r;
    r.target = target;
    r.mandatory = mandatory;
    r.age = 0;
    r.limit = limit;
    r.born = cyc;
    r.stalls = 0;
    redir.push_back(r);
    if (trace_msgs) $display("trace cycle %0d: replay from seq %0d due (mandatory %0d)", cyc, target & LM_SEQ_MASK, mandatory);
  endfunction

  // Match a START against the expected continuation, a replay target or a skip over acknowledged frames
  function automatic void tx_start(int s);
    int seq = out_seq[12*s+:12];
    int rc = out_replay[2*s+:2];
    int found = -1;
    int d;
    int id;
    int lat;
    n_tx_starts++;
    if (trace_msgs) $display("trace cycle %0d: START seq %0d replay %0d, expected %0d, %0d redirects, A %0d N %0d", cyc, seq, rc,
                             exp_next & LM_SEQ_MASK, redir.size(), txm.acked & LM_SEQ_MASK, sess_ids.size() & LM_SEQ_MASK);
    if (!cfg_retry_en) found = exp_next;
    else begin
      if (!txs_up) begin
        check(cyc - txs_down_at <= DROP_SLACK, $sformatf("START seq %0d sent with no session", seq));
        out_open = 1;
        out_abs = -1;
        return;
      end
      // A replay START follows its NACK or timeout by at least two cycles
      for (int i = redir.size() - 1; i >= 0; i--) begin
        if ((redir[i].target & LM_SEQ_MASK) == seq && cyc - redir[i].born >= 2) begin
          found = redir[i].target;
          lat = cyc - redir[i].born;
          if (lat > replay_lat_max) replay_lat_max = lat;
          if (redir[i].stalls == 0 && redir[i].mandatory && lat > replay_lat_clean_max)
            replay_lat_clean_max = lat;
          n_redirects++;
          for (int k = 0; k <= i; k++) void'(redir.pop_front());
          break;
        end
      end
      if (found < 0 && !abort_seen) begin
        d = lm_diff(seq, exp_next);
        if (d == 0) found = exp_next;
        else if (d < LM_HALF && exp_next + d <= txm.acked) found = exp_next + d;
      end
      if (found < 0) begin
        check(0, $sformatf("START seq %0d replay %0d, expected seq %0d%s", seq, rc, exp_next & LM_SEQ_MASK,
                           abort_seen ? " or a replay target after ABORT" : ""));
        for (int a = sess_ids.size() - 1; a >= 0 && a > sess_ids.size() - 4000; a--)
          if ((a & LM_SEQ_MASK) == seq) begin
            found = a;
            break;
          end
      end
    end
    abort_seen = 0;
    if (found < 0 || found >= sess_ids.size()) begin
      check(found < 0, $sformatf("START seq %0d of a frame the client never sent", seq));
      out_open = 1;
      out_abs = -1;
      return;
    end
    id = sess_ids[found];
    if (!txcount.exists(found)) txcount[found] = 0;
    if (cfg_retry_en)
      check(rc == (txcount[found] & 3), $sformatf(
            "seq %0d sent with replay count %0d, expected %0d", seq, rc, txcount[found] & 3));
    else check(rc == 0, "replay count not zero with retry off");
    out_replaying = txcount[found] > 0;
    if (txcount[found] == 2) cov["frame_sent_three_times"]++;
    if (found > 0 && (found & LM_SEQ_MASK) == 0 && txcount[found] == 0) cov["tx_sequence_wrap"]++;
    if (txcount[found] > 0) n_tx_replayed++;
    txcount[found]++;
    check(out_class[3*s+:3] == 3'(frames[id].cls), "class of a frame to mtx");
    check(out_ts_req[s] == frames[id].ts, $sformatf("time stamp request of seq %0d", seq));
    if (frames[id].ts) check(out_ts_tag[16*s+:16] == 16'(frames[id].tag), "time stamp tag");
    out_open = 1;
    out_abs = found;
    out_seg = 0;
    exp_next = found + 1;
  endfunction

  function automatic void tx_segment(int s);
    int id;
    int n;
    int bytes;
    if (out_abs >= 0) begin
      id = sess_ids[out_abs];
      n = nsegs(frames[id].len);
      if (out_seg >= n) check(0, $sformatf("frame seq %0d longer than sent", out_abs & LM_SEQ_MASK));
      else begin
        bytes = (out_seg == n - 1) ? frames[id].len - 16 * (n - 1) : 16;
        check(seg_match(out_data[128*s+:128], seg_data(id, out_seg), bytes), $sformatf(
              "data of seq %0d segment %0d", out_abs & LM_SEQ_MASK, out_seg));
      end
      if (out_eop[s]) begin
        check(out_seg == n - 1, $sformatf("seq %0d ends at segment %0d of %0d", out_abs & LM_SEQ_MASK,
                                          out_seg, n));
        check(out_err[s] == frames[id].err, "error mark of a frame to mtx");
        check(out_empty[4*s+:4] == 4'(16 * n - frames[id].len), "empty count of a frame to mtx");
        line_event(out_abs, frames[id].err ? 1 : 0);
      end
    end
    if (out_eop[s]) out_open = 0;
    out_seg++;
  endfunction

  function automatic void tx_out_cycle();
    logic [1351:0] now;
    now = {out_data, out_sop, out_eop, out_err, out_empty, out_class, out_ts_req, out_ts_tag, out_seq, out_replay};
    // The beat waiting for mtx may be dropped when a replay starts
    if (out_hold_prev && !abort_prev && !out_abort && !in_reset && !(redir.size() > 0 && cyc - redir[$].born <= 3))
      check(out_valid && now == out_prev, $sformatf(
            "beat to mtx changed while it waited for ready (valid %0d, sop %02h to %02h, eop %02h to %02h, data %0s)",
            out_valid, out_prev[327:320], out_sop, out_prev[319:312], out_eop,
            now[1351:328] == out_prev[1351:328] ? "same" : "changed"));
    out_hold_prev = out_valid && !mtx_ready;
    out_prev = now;
    abort_prev = out_abort;
    mtx_ready_run = mtx_ready ? mtx_ready_run + 1 : 0;

    if (trace_msgs && out_abort) $display("trace cycle %0d: ABORT, open %0d", cyc, out_open);
    if (out_abort) begin
      n_aborts++;
      check(cfg_retry_en, "ABORT with retry off");
      check(redir.size() > 0 || !txs_up || cyc - txs_down_at <= DROP_SLACK, "ABORT without a NACK or timeout");
      if (out_open && out_abs >= 0) line_event(out_abs, 2);
      if (out_open) cov["abort_with_frame_open"]++;
      out_open = 0;
      abort_seen = 1;
    end

    if (out_valid && mtx_ready && $countones(out_eop) == 2) cov["tx_two_ends_in_beat"]++;
    if (out_valid && mtx_ready) begin
      for (int s = 0; s < 8; s++) begin
        if (out_sop[s]) begin
          check(!out_open, "START to mtx inside an open frame");
          tx_start(s);
        end
        if (out_open) tx_segment(s);
        else check(!out_eop[s], "end to mtx without a start");
      end
    end

    // Replay deadline counts cycles in which the output could move
    if (redir.size() > 0) begin
      for (int i = 0; i < redir.size(); i++) begin
        if (out_valid && !mtx_ready) redir[i].stalls++;
        else redir[i].age++;
      end
      if (redir[$].mandatory && redir[$].age > redir[$].limit) begin
        check(0, $sformatf("no replay from seq %0d within %0d cycles", redir[$].target & LM_SEQ_MASK,
                           redir[$].limit));
        redir.delete();
      end
    end
  endfunction

  // Replay timeout of the model
  function automatic void tx_timeout_cycle();
    int limit = int'(cfg_llr_replay_timeout);
    if (!cfg_retry_en || !txs_up || limit < 16) return;
    if (sess_ids.size() > txm.acked) to_timer++;
    if (to_timer == limit - 3) begin
      redirect_add(txm.acked, 1, REDIRECT_LIMIT + 16);
      n_timeouts_model++;
      to_timer = -3;
    end
  endfunction

  function automatic void tx_ack_in(logic [47:0] m);
    int old = txm.acked;
    int limit = int'(cfg_llr_replay_timeout);
    if (txm.take_ack(int'(m[15:4])) < 0) return;
    // An ACK near the timeout makes that replay optional
    foreach (redir[i]) if (redir[i].age <= 8) redir[i].mandatory = 0;
    if (to_timer >= limit - 12 || to_timer < 0) redirect_add(old, 0, 0);
    to_timer = 0;
    while (buf_beats.size() > 0 && buf_beats[0] < txm.acked) void'(buf_beats.pop_front());
  endfunction

  function automatic void tx_nack_in(logic [47:0] m, bit early);
    int t = txm.take_nack(int'(m[15:4]), int'(m[23:16]), early);
    if (t == LM_NACK_NOTHING) cov["nack_taken_nothing_to_replay"]++;
    else if (t < 0) cov["nack_copy_ignored"]++;
    else if (early) cov["nack_acted_early_path"]++;
    else cov["nack_acted_corrected_path"]++;
    if (t >= 0 && (redir.size() > 0 || out_replaying)) cov["nack_during_replay"]++;
    if (trace_msgs) $display("trace cycle %0d: NACK in seq %0d event %0d, A %0d N %0d, last %0d, acted %0d", cyc, m[15:4],
                             m[23:16], txm.acked & LM_SEQ_MASK, sess_ids.size() & LM_SEQ_MASK, txm.last_event, t >= 0);
    if (t < 0) return;
    n_nack_acted++;
    take_cycles.push_back(cyc);
    if (take_cycles.size() > 4) void'(take_cycles.pop_front());
    redirect_add(t, 1, REDIRECT_LIMIT);
  endfunction

  // Message inputs as the unit sees them this cycle; NACKs are checked against A before the ACKs
  function automatic void tx_msgs_in();
    logic [47:0] m;
    if (!cfg_retry_en) return;
    for (int i = 0; i < 4; i++) begin
      m = msg_in[48*i+:48];
      if (msg_in_valid[i] && m[3:0] == 4'(LM_KIND_INIT_ACK) && !txs_up && link_ok &&
          int'(m[11:4]) == dut_init_epoch)
        tx_new_session();
    end
    if (!txs_up || cyc == txs_up_at) return;

    // Gather the NACKs of the cycle, early copy first, and take only the newest that passes
    begin
      bit have_ack = 0;
      logic [47:0] nacks[$];
      bit nack_early[$];
      int pick;
      if (nack_in_valid && nack_in[3:0] == 4'(LM_KIND_NACK)) begin
        nacks.push_back(nack_in);
        nack_early.push_back(1);
      end
      for (int i = 0; i < 4; i++) begin
        m = msg_in[48*i+:48];
        if (msg_in_valid[i] && m[3:0] == 4'(LM_KIND_ACK)) have_ack = 1;
        if (msg_in_valid[i] && m[3:0] == 4'(LM_KIND_NACK)) begin
          nacks.push_back(m);
          nack_early.push_back(0);
        end
      end
      if (have_ack && nacks.size() > 0) cov["ack_and_nack_same_cycle"]++;
      pick = txm.pick_nack(nacks, nack_early);
      foreach (nacks[i]) begin
        if (nacks[i] != nacks[0]) cov["two_nacks_same_cycle"]++;
        if (i == pick) tx_nack_in(nacks[i], nack_early[i]);
        else if (trace_msgs) $display("trace cycle %0d: NACK in seq %0d event %0d not the newest that passes", cyc,
                                      nacks[i][15:4], nacks[i][23:16]);
      end
    end
    for (int i = 0; i < 4; i++) begin
      m = msg_in[48*i+:48];
      if (msg_in_valid[i] && m[3:0] == 4'(LM_KIND_ACK)) tx_ack_in(m);
    end
    if (start_ack_in_valid) begin
      int acked_before = txm.acked;
      tx_ack_in(lm_ack(int'(start_ack_in), 0, 0));
      if (txm.acked != acked_before) n_start_acks_taken++;
    end
  endfunction

  // tx_ready must return once the window and buffer have room and no replay runs
  function automatic void tx_progress_cycle();
    bit room;
    if (!cfg_retry_en || !txs_up || in_reset) begin
      stuck = 0;
      return;
    end
    room = (sess_ids.size() - txm.acked <= LM_WINDOW - 3) && (buf_beats.size() <= LM_BUF_BEATS - 2);
    if (tx_valid && !tx_ready && link_ok && redir.size() == 0 && !out_replaying && room && mtx_ready_run >= 4 &&
        in_pos - out_pos() <= 24 && cyc - txs_up_at > 8)
      stuck++;
    else stuck = 0;
    if (stuck == 9)
      check(0, $sformatf("tx_ready low with room in the window (%0d frames) and buffer (%0d beats) and no replay running",
                         sess_ids.size() - txm.acked, buf_beats.size()));
  endfunction

  // Partner receiver of the unit's frames
  lm_receiver prx = new;
  int pr_epoch = -1;
  int pr_abs = 0;
  int pr_since_ack = 0;
  int pr_ack_timer = 0;
  int pr_last_ack = 0;
  int pr_resend_timer = 0;
  int n_nacks_lost = 0;
  logic [47:0] pr_last_nack;
  bit pr_have_nack = 0;
  int pr_delivered = 0;
  int pr_nacks = 0;

  typedef struct {
    int at;
    logic [47:0] msg;
    bit early;
  } chan_t;
  chan_t to_unit[$];

  function automatic void unit_push(logic [47:0] m, int delay, bit early);
    chan_t c;
    c.at = cyc + delay;
    c.msg = m;
    c.early = early;
    to_unit.push_back(c);
  endfunction

  // START words of the partner's frames, one ACK a cycle at most
  typedef struct {
    int at;
    logic [11:0] value;
  } start_ack_t;
  start_ack_t to_start[$];

  function automatic void start_push(int value);
    start_ack_t a;
    a.at = cyc + k_corr_delay;
    a.value = 12'(value);
    to_start.push_back(a);
  endfunction

  function automatic void pr_send_ack();
    if (k_pr_ack_hold) return;
    if (!chance(k_ack_loss)) begin
      if (chance(k_start_ack)) start_push(prx.expected);
      else unit_push(lm_ack(prx.expected, 0, 0), k_corr_delay, 0);
    end
    pr_last_ack = prx.expected;
    pr_since_ack = 0;
    pr_ack_timer = 0;
  endfunction

  function automatic void pr_send_nack();
    logic [47:0] m;
    logic [47:0] bad;
    int n = prx.next_event();
    prx.outstanding = 1;
    pr_resend_timer = 0;
    pr_nacks++;
    m = lm_nack(prx.expected, n);
    if (k_nack_lose_all) begin
      n_nacks_lost++;
    end else if (k_nack_r6) begin
      for (int i = 0; i < 32; i++) unit_push(m, k_corr_delay + i / 4, 0);
      unit_push(m, k_early_delay + 8, 1);
    end else begin
      if (!chance(k_nack_early_loss)) begin
        if (chance(k_nack_damage)) begin
          bad = lm_nack($urandom_range(0, 4095), $urandom_range(0, 255));
          unit_push(bad, k_early_delay, 1);
        end else unit_push(m, k_early_delay, 1);
      end
      if (!chance(k_nack_corr_loss)) unit_push(m, k_corr_delay, 0);
      if (chance(k_nack_dup)) unit_push(m, k_early_delay + $urandom_range(1, 6), 1);
      if (chance(k_nack_dup)) unit_push(m, k_corr_delay + $urandom_range(1, 6), 0);
      if (pr_have_nack && chance(k_nack_stale)) unit_push(pr_last_nack, k_corr_delay + $urandom_range(5, 40), 1);
    end
    pr_last_nack = m;
    pr_have_nack = 1;
  endfunction

  function automatic void pr_frame(line_t l);
    int kind;
    int status;
    bit nack_due;
    bit ack_due;
    bit advanced;
    if (l.fault != 0) pr_send_nack();
    if (l.fault == 2) return;
    kind = prx.start(l.seq, nack_due, ack_due);
    if (kind == 0) begin
      status = l.fault == 1 ? LM_ST_POISON : l.kind == 0 ? LM_ST_OK : l.kind == 1 ? LM_ST_ERROR : LM_ST_RETRY;
      void'(prx.finish(status, nack_due, advanced));
      if (advanced) begin
        check(l.abs == pr_abs, $sformatf("partner accepted frame %0d where frame %0d was next", l.abs, pr_abs));
        pr_abs++;
        pr_delivered++;
        pr_since_ack++;
        if (pr_since_ack >= k_pr_ack_frames) pr_send_ack();
      end
    end
    if (nack_due) pr_send_nack();
    if (ack_due) pr_send_ack();
  endfunction

  function automatic void pr_init(int epoch);
    if (epoch != pr_epoch) begin
      prx.init();
      pr_epoch = epoch;
      pr_abs = 0;
      pr_since_ack = 0;
      pr_ack_timer = 0;
      pr_last_ack = 0;
      pr_have_nack = 0;
      line_q.delete();
    end
    if (!chance(k_ack_loss)) unit_push(lm_init(LM_KIND_INIT_ACK, epoch), k_corr_delay, 0);
  endfunction

  function automatic void pr_cycle();
    while (line_q.size() > 0 && line_q[0].at <= cyc) pr_frame(line_q.pop_front());
    if (pr_epoch < 0) return;
    if (prx.expected != pr_last_ack) pr_ack_timer++;
    if (pr_ack_timer >= k_pr_ack_time) pr_send_ack();
    if (prx.outstanding) begin
      pr_resend_timer++;
      if (pr_resend_timer >= k_pr_resend) pr_send_nack();
    end
  endfunction

  // A START that was on the line ahead of an INIT but is still in the MAC when the INIT reaches the
  // unit. The MAC reports it as held from the INIT's cycle until it reaches the bus three cycles on.
  int lag_init_cyc = -1;
  bit lag_deferred = 0;
  int lag_epoch = 0;
  int lag_apply_cyc = -1;

  function automatic void lag_cycle();
    nx_in_held = '0;
    if (lag_init_cyc < 0 || in_reset) return;
    if (cyc + 1 <= lag_init_cyc + 2) nx_in_held = 7'd1;
    if (cyc + 1 == lag_init_cyc + 3) begin
      nx_in_valid = 1;
      nx_in_data = '0;
      nx_in_data[127:0] = {4{$urandom}};
      nx_in_sop = 8'h01;
      nx_in_eop = 8'h01;
      nx_in_empty = '0;
      nx_in_class = '0;
      nx_in_status = '0;
      nx_in_seq = '0;
      nx_in_seq[11:0] = 12'(k_lag_seq);
      nx_in_replay = '0;
      nx_in_ts_valid = '0;
      k_lag_seq = -1;
      lag_init_cyc = -1;
    end
  endfunction

  // Deliver due messages to the unit, at most one early NACK and four corrected words a cycle
  function automatic void unit_deliver();
    int used = 0;
    bit early_used = 0;
    chan_t keep[$];
    nx_msg_in_valid = '0;
    nx_msg_in = '0;
    nx_nack_in_valid = 0;
    nx_nack_in = '0;
    foreach (to_unit[i]) begin
      chan_t c = to_unit[i];
      bit ok = c.at <= cyc + 1 && !in_reset;
      if (ok && c.early && early_used) ok = 0;
      if (ok && !c.early && used == 4) ok = 0;
      if (!ok) begin
        keep.push_back(c);
        continue;
      end
      if (c.early) begin
        nx_nack_in_valid = 1;
        nx_nack_in = c.msg;
        early_used = 1;
      end else begin
        nx_msg_in_valid[used] = 1;
        nx_msg_in[48*used+:48] = c.msg;
        used++;
        if (k_lag_seq >= 0 && lag_init_cyc < 0 && c.msg[3:0] == 4'(LM_KIND_INIT)) lag_init_cyc = cyc + 1;
      end
    end
    to_unit = keep;

    // A START ACK that is due, or else now and then one outside the window: beyond N by more
    // than the frames that can start before it is taken, or behind A
    nx_start_ack_in_valid = 0;
    nx_start_ack_in = '0;
    if (to_start.size() > 0 && to_start[0].at <= cyc + 1 && !in_reset) begin
      nx_start_ack_in_valid = 1;
      nx_start_ack_in = to_start.pop_front().value;
    end else if (chance(k_start_junk) && txs_up && !in_reset) begin
      nx_start_ack_in_valid = 1;
      if ($urandom_range(0, 1)) nx_start_ack_in = 12'(sess_ids.size() + $urandom_range(64, 1984));
      else nx_start_ack_in = 12'(txm.acked - $urandom_range(1, 1500));
      n_start_junk++;
    end
  endfunction

  // ---------------------------------------------------------------- Messages from the unit

  localparam int OB_ACK = 1;
  localparam int OB_NACK = 2;
  localparam int OB_INIT_ACK = 4;
  localparam int OB_CR = 5;

  typedef struct {
    int kind;
    int need;
    int age;
    int limit;
    int born;
    bit mandatory;
    bit uncorr;
    string why;
  } oblig_t;
  oblig_t obl[$];
  int last_ack_sent = 0;
  int last_n = 0;
  int ack_timer = 0;
  int resend_timer = 0;
  int refresh_gap = 0;
  int refresh_left = 0;
  int refresh_wait = -1;
  int refresh_first = 0;
  int n_refresh_rounds = 0;
  int offer_start = 0;
  bit offering = 0;
  int nack_lat_max = -1;
  int nack_permits = 0;
  int n_event_skips = 0;
  bit trace_msgs = 0;
  int nack_lat_pending = -1;
  int n_msg_kind[8];
  int n_cr_expected = 0;
  int n_cr_seen = 0;
  int init_wait = 0;
  int init_since = 0;
  bit cr_urgent_prev = 0;

  // The unit offers from a register, so its offer carries the candidate of the cycle before, and it
  // offers nothing in the cycle after a take and, after a count, in the cycle of the sent report
  logic [2:0] cr_class_prev = 0;
  logic [15:0] cr_count_prev = 0;
  bit cr_ahead_prev = 0;
  int offer_quiet = 0;
  bit sent_pending = 0;
  logic [2:0] sent_class_exp;
  logic [15:0] sent_count_exp;
  bit sent_ahead_exp;
  int n_rx_init_expected = 0;
  int n_rx_init_seen = 0;
  int n_link_drop_seen = 0;
  int n_ev[8];
  int n_ev_link_drop = 0;
  int n_full_nacks = 0;
  int n_alarm = 0;

  typedef struct {
    int at;
    logic [47:0] msg;
  } back_t;
  back_t back_q[$];

  // ---------------------------------------------------------------- RX side

  // Partner sender, producing mrx beats
  lm_sender pst = new;
  bit ps_up = 0;
  bit ps_enable = 1;
  bit ps_traffic = 0;
  int ps_epoch = 1;
  int ps_init_timer = 100000;
  int ps_ids[$];
  int ps_rc[int];
  int ps_p = 0;
  int ps_cur = -1;
  int ps_seg = 0;
  int ps_fault = 0;
  bit ps_abort = 0;
  int ps_abort_status = LM_ST_RETRY;
  int ps_cut = -1;
  int ps_timer = 0;
  int ps_next_id = 1000000;
  int ps_force_len = 0;
  int ps_force_ts = -1;
  int ps_fault_plan[$];
  int ps_fault_kind[$];
  int ps_starts = 0;
  int ps_timeouts = 0;
  int ps_redirects = 0;

  function automatic int new_partner_frame();
    frame_t f;
    int id = ps_next_id++;
    f.len = ps_force_len > 0 ? ps_force_len : pick_len(k_rx_size_mode) + 4;
    if (f.len < 64) f.len = 64;
    if (f.len > 9216) f.len = 9216;
    f.cls = $urandom_range(0, 7);
    f.err = chance(k_rx_err);
    f.ts = ps_force_ts >= 0 ? ps_force_ts[0] : chance(500);
    f.tag = 0;
    frames[id] = f;
    return id;
  endfunction

  function automatic void ps_redirect(int target);
    ps_redirects++;
    ps_p = target;
    if (ps_cur >= 0) begin
      ps_abort = 1;
      ps_abort_status = LM_ST_RETRY;
    end
  endfunction

  function automatic void ps_build();
    int s = 0;
    int sops = 0;
    int eops = 0;
    int nts = 0;
    int n;
    int id;
    int abs;
    int key;
    bit any = 0;
    nx_in_valid = 0;
    nx_in_data = '0;
    nx_in_sop = '0;
    nx_in_eop = '0;
    nx_in_empty = '0;
    nx_in_class = '0;
    nx_in_status = '0;
    nx_in_seq = '0;
    nx_in_replay = '0;
    nx_in_ts_valid = '0;
    nx_in_ts_seg = '0;
    nx_in_ts_time = '0;
    nx_uncorr = ps_up && chance(k_rx_pulse);
    if (in_reset) return;

    // One START at a chosen sequence number, outside the partner's own stream
    if (k_inject_seq >= 0 && ps_cur < 0 && !ps_abort) begin
      nx_in_valid = 1;
      nx_in_sop[0] = 1;
      nx_in_eop[0] = 1;
      nx_in_seq[11:0] = 12'(k_inject_seq);
      nx_in_data[127:0] = {4{$urandom}};
      k_inject_seq = -1;
      return;
    end
    if (!ps_abort && !chance(k_rx_pct * 10)) return;

    // End a frame cut by a replay or a link drop
    if (ps_abort && ps_cur >= 0) begin
      id = ps_ids[ps_cur];
      nx_in_data[127:0] = seg_data(id, ps_seg);
      nx_in_eop[0] = 1;
      nx_in_status[2:0] = 3'(ps_abort_status);
      if (ps_abort_status != LM_ST_RETRY) ps_cut = ps_cur;
      ps_cur = -1;
      s = 1;
      eops = 1;
      any = 1;
    end
    ps_abort = 0;

    while (s < 8) begin
      if (ps_cur >= 0) begin
        id = ps_ids[ps_cur];
        n = nsegs(frames[id].len);
        nx_in_data[128*s+:128] = seg_data(id, ps_seg);
        any = 1;
        if (ps_seg == n - 1) begin
          nx_in_eop[s] = 1;
          nx_in_empty[4*s+:4] = 4'(16 * n - frames[id].len);
          case (ps_fault)
            1: nx_in_status[3*s+:3] = 3'(LM_ST_POISON);
            2: nx_in_status[3*s+:3] = 3'(LM_ST_FCS);
            3: nx_in_status[3*s+:3] = 3'(LM_ST_LENGTH);
            5: nx_in_status[3*s+:3] = 3'(LM_ST_RETRY);
            default: nx_in_status[3*s+:3] = frames[id].err ? 3'(LM_ST_ERROR) : 3'(LM_ST_OK);
          endcase
          eops++;
          ps_cur = -1;
        end else ps_seg++;
        s++;
      end else begin
        if (!ps_up || sops == 2 || eops == 2) break;
        if (chance(k_gap_pct * 10)) begin
          s++;
          continue;
        end
        if (ps_p >= ps_ids.size()) begin
          if (!ps_traffic || ps_ids.size() - pst.acked >= k_ps_window) break;
          ps_ids.push_back(new_partner_frame());
          pst.next_new = ps_ids.size();
        end
        abs = ps_p++;
        id = ps_ids[abs];
        if (!ps_rc.exists(abs)) ps_rc[abs] = 0;
        key = abs * 16 + ps_rc[abs];
        ps_rc[abs]++;
        ps_starts++;
        ps_fault = 0;
        if (chance(k_rx_poison)) ps_fault = 1;
        else if (chance(k_rx_fcs)) ps_fault = 2;
        else if (chance(k_rx_length)) ps_fault = 3;
        else if (chance(k_rx_lost)) ps_fault = 4;
        else if (chance(k_rx_abort)) ps_fault = 5;
        foreach (ps_fault_plan[i]) if (ps_fault_plan[i] == key) ps_fault = ps_fault_kind[i];
        // A lost START takes the whole frame with it
        if (ps_fault == 4) begin
          nx_uncorr = 1;
          continue;
        end
        // The uncorrectable pulse arrives ahead of the poisoned data
        if (ps_fault == 1) nx_uncorr = 1;
        nx_in_sop[s] = 1;
        nx_in_seq[12*s+:12] = 12'(abs);
        nx_in_replay[2*s+:2] = 2'(ps_rc[abs] - 1);
        nx_in_class[3*s+:3] = 3'(frames[id].cls);
        if (frames[id].ts && nts < 2) begin
          nx_in_ts_valid[nts] = 1;
          nx_in_ts_seg[3*nts+:3] = 3'(s);
          nx_in_ts_time[80*nts+:80] = {$urandom, $urandom, 16'($urandom)};
          nts++;
        end
        sops++;
        ps_cur = abs;
        ps_seg = 0;
      end
    end
    nx_in_valid = any || chance(20);
  endfunction

  // Messages from the unit reach the partner sender
  function automatic void ps_msg(logic [47:0] m);
    int t;
    if (m[3:0] == 4'(LM_KIND_INIT_ACK)) begin
      if (!ps_up && int'(m[11:4]) == (ps_epoch & 8'hFF)) begin
        ps_up = 1;
        pst.init();
        ps_ids.delete();
        ps_rc.delete();
        ps_p = 0;
        ps_cur = -1;
        ps_timer = 0;
        ps_cut = -1;
        crx_next = 0;
      end
      return;
    end
    if (!ps_up) return;
    if (m[3:0] == 4'(LM_KIND_ACK)) begin
      if (k_back_ack_hold) return;
      if (pst.take_ack(int'(m[15:4])) >= 0) ps_timer = 0;
    end
    if (m[3:0] == 4'(LM_KIND_NACK)) begin
      t = pst.take_nack(int'(m[15:4]), int'(m[23:16]), 0);
      if (t >= 0) ps_redirect(t);
    end
  endfunction

  function automatic void ps_cycle();
    if (ps_up && ps_ids.size() > pst.acked) begin
      ps_timer++;
      if (ps_timer >= k_ps_timeout) begin
        ps_timeouts++;
        ps_redirect(pst.acked);
        ps_timer = 0;
      end
    end
    if (!ps_up && ps_enable && link_ok && !in_reset) begin
      ps_init_timer++;
      if (ps_init_timer >= k_ps_init_period) begin
        unit_push(lm_init(LM_KIND_INIT, ps_epoch & 8'hFF), k_corr_delay, 0);
        ps_init_timer = 0;
      end
    end
  endfunction

  // The partner sender's session ends; a frame in progress ends with the given status
  function automatic void ps_drop(int status);
    if (ps_cur >= 0) begin
      ps_abort = 1;
      ps_abort_status = status;
    end
    ps_up = 0;
    ps_epoch = (ps_epoch + 1) & 8'hFF;
    ps_init_timer = k_ps_init_period - 20;
  endfunction

  // Receiver model: expected client beat one cycle after each mrx beat
  lm_receiver rm = new;
  int rm_epoch = -1;
  bit rm_up = 0;
  bit rm_open = 0;
  bit rm_deliver = 0;
  bit rm_cut = 0;
  bit rm_drop_next = 0;
  bit rm_link_down = 1;
  bit crx_cut = 0;
  bit crx_started_down = 0;
  int n_cut_ended = 0;
  int crx_start_cyc = -1000;
  typedef struct {
    logic [7:0] sop;
    logic [7:0] eop;
    logic [7:0] segs;
    logic [1023:0] data;
    logic [31:0] empty;
    logic [23:0] cls;
    logic [23:0] status;
    int nts;
    int ts_seg[2];
    logic [79:0] ts_time[2];
    int ts_rc[2];
    bit link_down;
  } rxexp_t;
  rxexp_t rx_exp;
  bit mark_wanted = 0;
  int futures_before = 0;
  int dups_before = 0;
  int n_future_cycles = 0;
  int events_cycle = -1;
  int events_futures = 0;
  int events_dups = 0;
  int n_marks = 0;
  int e_hist_cyc[$];
  int e_hist_val[$];
  int n_rx_beats_checked = 0;

  // Client end-to-end view
  int crx_next = 0;
  bit crx_open = 0;
  int crx_abs = 0;
  int crx_seg = 0;
  int n_rx_ok = 0;
  int n_rx_starts = 0;
  int n_rx_error = 0;
  int n_rx_retry = 0;
  int n_off_abort = 0;
  int n_off_retry = 0;
  int n_rx_ts = 0;
  int n_rx_ts_replayed = 0;

  function automatic void e_changed();
    e_hist_cyc.push_back(cyc);
    e_hist_val.push_back(rm.expected);
    if (e_hist_cyc.size() > 4096) begin
      void'(e_hist_cyc.pop_front());
      void'(e_hist_val.pop_front());
    end
  endfunction

  // Was v the expected number at some cycle from since on
  function automatic bit e_recent(int v, int since);
    if (v == rm.expected) return 1;
    for (int i = e_hist_cyc.size() - 1; i >= 0; i--) begin
      if (e_hist_val[i] == v) return 1;
      if (e_hist_cyc[i] < since) return 0;
    end
    return 0;
  endfunction

  function automatic void rm_drop_apply();
    if (!rm_drop_next) return;
    if (rm_open && rm_deliver) rm_cut = 1;
    rm_up = 0;
    rm_epoch = -1;
    rm_drop_next = 0;
  endfunction

  function automatic rxexp_t rx_predict();
    rxexp_t e;
    int seq;
    int kind;
    int st;
    bit nack_due;
    bit ack_due;
    bit advanced;
    e.sop = '0;
    e.eop = '0;
    e.segs = '0;
    e.data = '0;
    e.empty = '0;
    e.cls = '0;
    e.status = '0;
    e.nts = 0;
    e.link_down = rm_link_down;
    if (in_reset || !in_valid) begin
      rm_drop_apply();
      rm_link_down = !link_ok;
      return e;
    end
    futures_before = rm.futures;
    dups_before = rm.dups;
    for (int s = 0; s < 8; s++) begin
      if (in_sop[s]) begin
        seq = int'(in_seq[12*s+:12]);
        kind = 0;
        if (cfg_retry_en && !rm_up) kind = 3;
        else if (cfg_retry_en) begin
          kind = rm.start(seq, nack_due, ack_due);
          // A link fall in this cycle takes the message with it, so it is only allowed
          if (nack_due) oblig_add(OB_NACK, 0, MSG_BUDGET, !rm_drop_next, "future");
          if (ack_due) oblig_add(OB_ACK, rm.expected, MSG_BUDGET, !rm_drop_next, "duplicate");
          if (kind == 2 && lm_diff(seq, rm.expected) == LM_HALF) cov["rx_duplicate_at_2048"]++;
          if (kind == 1 && lm_diff(seq, rm.expected) == LM_WINDOW) cov["rx_future_at_2047"]++;
        end
        rm_open = 1;
        rm_deliver = (kind == 0);

        // A start seen after the link fell ends with error status, whatever its own end
        rm_cut = rm_link_down;
        if (rm_deliver) begin
          e.sop[s] = 1;
          e.cls[3*s+:3] = in_class[3*s+:3];
          for (int i = 0; i < 2; i++)
            if (in_ts_valid[i] && int'(in_ts_seg[3*i+:3]) == s) begin
              e.ts_seg[e.nts] = s;
              e.ts_time[e.nts] = in_ts_time[80*i+:80];
              e.ts_rc[e.nts] = int'(in_replay[2*s+:2]);
              e.nts++;
            end
        end
      end
      if (rm_open) begin
        if (rm_deliver) begin
          e.segs[s] = 1;
          e.data[128*s+:128] = in_data[128*s+:128];
        end
        if (in_eop[s]) begin
          if (rm_deliver) begin
            e.eop[s] = 1;
            e.empty[4*s+:4] = in_empty[4*s+:4];
            st = int'(in_status[3*s+:3]);
            if (rm_cut) st = LM_ST_ERROR;
            else if (cfg_retry_en) begin
              st = rm.finish(st, nack_due, advanced);
              if (advanced) begin
                e_changed();
                oblig_nack_optional();
              end
              if (nack_due) oblig_add(OB_NACK, 0, MSG_BUDGET, !rm_drop_next, "corrupted end");
              else if (uncorr && st == LM_ST_RETRY && int'(in_status[3*s+:3]) != LM_ST_RETRY) nack_permits++;
            end else if (st == LM_ST_RETRY) begin
              // Retry off: a frame ended by ABORT is delivered as an error
              st = LM_ST_ERROR;
              n_off_abort++;
            end
            e.status[3*s+:3] = 3'(st);
            if (cfg_retry_en) cov[$sformatf("rx_line_status_%0d", in_status[3*s+:3])]++;
          end
          rm_open = 0;
          rm_deliver = 0;
          rm_cut = 0;
        end
      end
    end
    if (rm.futures != futures_before) n_future_cycles++;
    events_cycle = cyc;
    events_futures = int'(rm.futures != futures_before);
    events_dups = rm.dups - dups_before;
    rm_drop_apply();
    rm_link_down = !link_ok;
    if ($countones(e.eop) == 2) cov["rx_two_ends_delivered"]++;
    if (in_ts_valid == 2'b11 && e.nts == 1) cov["rx_stamp_moved_to_position_0"]++;
    if (in_sop != 0 && e.sop == 0 && cfg_retry_en && rm_up) cov["rx_beat_all_starts_dropped"]++;
    if (lag_deferred && cyc >= lag_apply_cyc) begin
      lag_deferred = 0;
      if (rm_epoch != lag_epoch && link_ok) rm_take_init(lag_epoch);
    end
    return e;
  endfunction

  function automatic void rx_compare();
    rxexp_t e = rx_exp;
    logic [7:0] act_sop = rx_valid ? rx_sop : 8'h00;
    logic [7:0] act_eop = rx_valid ? rx_eop : 8'h00;
    int nbytes;
    bit found;
    if (in_reset) begin
      check(!rx_valid && rx_ts_valid == 0, "RX client beat during reset");
      return;
    end
    if (rx_reset_mark) begin
      check(mark_wanted, "second reset end mark");
      check(rx_valid && rx_sop == 0 && rx_eop == 8'h01 && rx_status[2:0] == 3'(LM_ST_ERROR),
            "reset end mark is not an end with error status on segment 0");
      check(e.segs == 0, "reset end mark collides with frame data");
      mark_wanted = 0;
      n_marks++;
      crx_open = 0;
      return;
    end
    if (mark_wanted && rx_valid) check(0, "RX client beat before the reset end mark");
    if (mark_wanted && cyc == reset_end + 3) check(0, "no end mark in the first cycles after reset");
    n_rx_beats_checked++;
    check(act_sop == e.sop && act_eop == e.eop, $sformatf(
          "client RX marks sop %02h eop %02h, expected sop %02h eop %02h", act_sop, act_eop, e.sop, e.eop));
    if (e.segs != 0) check(rx_valid, "client RX beat missing");
    for (int s = 0; s < 8; s++) begin
      if (!e.segs[s]) begin
        if (rx_valid) check(rx_data[128*s+:128] == '0, $sformatf("client RX segment %0d without frame data is not zero", s));
        continue;
      end
      nbytes = e.eop[s] ? 16 - int'(e.empty[4*s+:4]) : 16;
      check(seg_match(rx_data[128*s+:128], e.data[128*s+:128], nbytes), $sformatf("client RX data segment %0d", s));
      if (e.sop[s]) check(rx_class[3*s+:3] == e.cls[3*s+:3], "client RX class");
      if (e.eop[s]) begin
        check(rx_empty[4*s+:4] == e.empty[4*s+:4], "client RX empty count");
        check(rx_status[3*s+:3] == e.status[3*s+:3], $sformatf(
              "client RX status %0d, expected %0d", rx_status[3*s+:3], e.status[3*s+:3]));
      end
    end

    // Stamps as a set, each pointing at a delivered start
    for (int i = 0; i < 2; i++) begin
      if (!(rx_valid && rx_ts_valid[i])) continue;
      found = 0;
      for (int j = 0; j < e.nts; j++)
        if (e.ts_seg[j] == int'(rx_ts_seg[3*i+:3]) && e.ts_time[j] == rx_ts_time[80*i+:80] &&
            e.ts_rc[j] == int'(rx_ts_replay[2*i+:2]))
          found = 1;
      check(found, $sformatf("RX stamp %0d on segment %0d not expected", i, rx_ts_seg[3*i+:3]));
    end
    for (int j = 0; j < e.nts; j++) begin
      found = 0;
      for (int i = 0; i < 2; i++)
        if (rx_valid && rx_ts_valid[i] && e.ts_seg[j] == int'(rx_ts_seg[3*i+:3])) found = 1;
      check(found, $sformatf("RX stamp for segment %0d missing", e.ts_seg[j]));
      n_rx_ts++;
      if (e.ts_rc[j] != 0) n_rx_ts_replayed++;
    end

    if (rx_valid) client_rx();
  endfunction

  // End to end: the client sees every partner frame once and in order
  function automatic void client_rx();
    int id;
    int n;
    int st;
    int nbytes;
    for (int s = 0; s < 8; s++) begin
      if (rx_sop[s]) begin
        check(!crx_open, "client RX start inside an open frame");
        crx_open = 1;
        crx_started_down = rx_exp.link_down;
        crx_cut = crx_started_down;
        crx_start_cyc = cyc;
        crx_abs = crx_next;
        crx_seg = 0;
      end
      if (!crx_open) continue;
      if (!cfg_retry_en || crx_abs >= ps_ids.size()) begin
        if (rx_eop[s]) begin
          if (!cfg_retry_en && int'(rx_status[3*s+:3]) == LM_ST_RETRY) n_off_retry++;
          // With retry off a frame open well before the link fell still ends with error status
          if (!cfg_retry_en && crx_cut && cyc - link_down_at > 4) begin
            check(int'(rx_status[3*s+:3]) == LM_ST_ERROR, $sformatf(
                  "client RX frame open at the link drop of cycle %0d ended with status %0d", link_down_at,
                  rx_status[3*s+:3]));
            if (!crx_started_down) n_cut_ended++;
          end
          crx_open = 0;
          crx_cut  = 0;
        end
        continue;
      end
      id = ps_ids[crx_abs];
      n = nsegs(frames[id].len);
      nbytes = rx_eop[s] ? 16 - int'(rx_empty[4*s+:4]) : 16;
      if (crx_seg < n)
        check(seg_match(rx_data[128*s+:128], seg_data(id, crx_seg), nbytes), $sformatf(
              "client RX frame %0d segment %0d is not the next partner frame", crx_abs, crx_seg));
      else check(0, "client RX frame longer than sent");
      if (rx_eop[s]) begin
        st = int'(rx_status[3*s+:3]);
        if (st == LM_ST_RETRY && rx_ts_valid != 0) cov["retry_with_stamp"]++;
        if (st == LM_ST_RETRY) n_rx_retry++;
        else if ((crx_abs == ps_cut || crx_cut) && st == LM_ST_ERROR) begin
          crx_next++;
          n_rx_error++;
        end else begin
          check(crx_seg == n - 1, $sformatf("client RX frame %0d delivered with %0d of %0d segments", crx_abs,
                                            crx_seg + 1, n));
          check(st == (frames[id].err ? LM_ST_ERROR : LM_ST_OK), $sformatf(
                "client RX frame %0d status %0d", crx_abs, st));
          if (st == LM_ST_ERROR) n_rx_error++;
          else n_rx_ok++;
          crx_next++;
        end
        crx_open = 0;
        crx_cut = 0;
      end
      crx_seg++;
    end
  endfunction

  function automatic void oblig_add(int kind, int need, int limit, bit mandatory, string why = "");
    oblig_t o;
    o.why = why;
    if (trace_msgs) $display("trace cycle %0d: %s due (%s), E %0d outstanding %0d", cyc, kind_name(kind), why, rm.expected,
                             rm.outstanding);
    o.kind = kind;
    o.need = need;
    o.age = 0;
    o.limit = limit;
    o.born = cyc;
    o.mandatory = mandatory;
    o.uncorr = 0;
    obl.push_back(o);
  endfunction

  function automatic bit oblig_has_before(int kind, int t);
    foreach (obl[i]) if (obl[i].kind == kind && obl[i].born < t) return 1;
    return 0;
  endfunction

  function automatic bit oblig_has(int kind);
    foreach (obl[i]) if (obl[i].kind == kind) return 1;
    return 0;
  endfunction

  // E advanced, so a NACK for a corrupted end that has not left yet is no longer required
  function automatic void oblig_nack_optional();
    foreach (obl[i]) if (obl[i].kind == OB_NACK && !obl[i].uncorr) obl[i].mandatory = 0;
  endfunction

  function automatic void oblig_drop(int kind);
    oblig_t keep[$];
    foreach (obl[i]) if (obl[i].kind != kind) keep.push_back(obl[i]);
    obl = keep;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      OB_ACK: return "ACK";
      OB_NACK: return "NACK";
      OB_INIT_ACK: return "INIT_ACK";
      OB_CR: return "credit ACK_CREDIT";
      default: return "message";
    endcase
  endfunction

  function automatic void back_push(logic [47:0] m, int loss);
    back_t b;
    if (chance(loss)) return;
    b.at = cyc + k_back_delay;
    b.msg = m;
    back_q.push_back(b);
  endfunction

  // Start a receive session with a new epoch
  function automatic void rm_take_init(int epoch);
    bit rx_was_up = rm_up;
    stale_e = rm.expected;
    rm.init();
    rm_epoch = epoch;
    rm_up = 1;
    rm_open = 0;
    rm_deliver = 0;
    last_n = 0;
    last_ack_sent = 0;
    ack_timer = 0;
    resend_timer = 0;
    refresh_gap = 0;
    e_changed();
    oblig_drop(OB_NACK);
    oblig_drop(OB_ACK);
    n_rx_init_expected++;
    // A new epoch is a link drop only while both directions are up
    if (txs_up && rx_was_up) begin
      tx_drop();
      n_drops_model++;
      to_unit.delete();
      line_q.delete();
      pr_epoch = -1;
    end
  endfunction

  // Receiver-side events of this cycle that make messages due
  function automatic void rx_msgs_in();
    logic [47:0] m;
    int epoch;
    if (!cfg_retry_en || in_reset) return;
    for (int i = 0; i < 4; i++) begin
      m = msg_in[48*i+:48];
      if (!(msg_in_valid[i] && m[3:0] == 4'(LM_KIND_INIT))) continue;
      epoch = int'(m[11:4]);
      if (epoch == rm_epoch) cov["init_same_epoch"]++;
      // The receiver takes the INIT after every START that was on the line ahead of it
      if (epoch != rm_epoch && !lag_deferred) begin
        if (cyc == lag_init_cyc) begin
          lag_deferred = 1;
          lag_epoch = epoch;
          lag_apply_cyc = lag_init_cyc + 3;
        end else rm_take_init(epoch);
      end
      if (!oblig_has(OB_INIT_ACK)) oblig_add(OB_INIT_ACK, epoch, MSG_BUDGET, 1, "INIT");
    end
    if (uncorr && rm_up) begin
      oblig_add(OB_NACK, 0, MSG_BUDGET, 1, "uncorrectable");
      obl[$].uncorr = 1;
      rm.outstanding = 1;
      if (nack_lat_pending < 0) nack_lat_pending = cyc;
    end
  endfunction

  function automatic void msg_take(logic [47:0] m);
    int kind = int'(m[3:0]);
    int v;
    int n;
    oblig_t keep[$];
    if (kind < 8) n_msg_kind[kind]++;
    case (kind)
      LM_KIND_ACK: begin
        v = int'(m[15:4]);
        if (msg_urgent) cov["ack_credit_urgent"]++;
        if (v < last_ack_sent && v < 100 && last_ack_sent > 3900) cov["ack_across_wrap"]++;
        check(e_recent(v, offer_start - 4), $sformatf("ACK %0d is not a recent expected number (E %0d)", v,
                                                     rm.expected));
        check(int'(m[18:16]) == int'(cr_class_prev) && int'(m[34:19]) == int'(cr_count_prev),
              "credit half of ACK_CREDIT is not the credit unit's candidate");

        n_cr_expected++;
        last_ack_sent = v;
        ack_timer = 0;
        refresh_gap = 0;
        foreach (obl[i])
          if (!(obl[i].kind == OB_CR || (obl[i].kind == OB_ACK && lm_diff(v, obl[i].need) < LM_HALF)))
            keep.push_back(obl[i]);
        obl = keep;
        back_push(m, k_ack_loss);
      end
      LM_KIND_NACK: begin
        v = int'(m[15:4]);
        n = int'(m[23:16]);
        check(msg_nack, "NACK offered without the NACK flag");
        check(n != last_n, $sformatf("loss-event number %0d repeated", n));
        if (n != ((last_n + 1) & 8'hFF)) n_event_skips++;
        check(e_recent(v, offer_start - 4), $sformatf("NACK for %0d, expected number is %0d", v, rm.expected));
        if (!oblig_has_before(OB_NACK, cyc) && !(rm.outstanding && resend_timer >= int'(cfg_llr_nack_resend) - 8)) begin
          check(nack_permits > 0, "NACK without a loss event");
          if (nack_permits > 0) nack_permits--;
        end
        last_n = n;
        // Events close to the offer may or may not be covered by this NACK
        foreach (obl[i]) begin
          if (obl[i].kind != OB_NACK) keep.push_back(obl[i]);
          else if (obl[i].born >= offer_start - 2) nack_permits++;
        end
        obl = keep;
        resend_timer = 0;
        rm.outstanding = 1;
        nack_lat_pending = -1;
        back_push(m, k_back_loss);
      end
      LM_KIND_INIT: begin
        v = int'(m[11:4]);
        check(!txs_up, "INIT while the session is up");
        if (v != dut_init_epoch && init_epoch_prev >= 0)
          check(((v - init_epoch_prev - 1) & 8'hFF) <= epochs_unsent, $sformatf(
                "INIT epoch %0d after session epoch %0d", v, init_epoch_prev));
        epochs_unsent = 0;
        if (v == dut_init_epoch)
          check(init_since >= int'(cfg_llr_nack_resend) - 16, $sformatf(
                "INIT sent again after %0d cycles", init_since));
        dut_init_epoch = v;
        init_wait = 0;
        init_since = 0;
        back_push(m, k_ack_loss);
      end
      LM_KIND_INIT_ACK: begin
        v = int'(m[11:4]);
        check(v == rm_epoch, $sformatf("INIT_ACK %0d, last INIT was %0d", v, rm_epoch));
        check(!hold_init_ack, "INIT_ACK while the credit unit holds it");
        oblig_drop(OB_INIT_ACK);
        back_push(m, k_back_loss);
      end
      default: check(0, $sformatf("message of unknown kind %0d", kind));
    endcase
  endfunction

  // Refresh rounds. A round of eight ACK_CREDITs starts every LLR_REFRESH + 1 cycles, whatever else
  // the unit sends, and the unit offers a message in every cycle of it. A start restarts a round that
  // has not finished. The first round of a session is only bounded, because the model sees the
  // session start a cycle or two apart from the unit.
  function automatic void refresh_cycle(bit credit_taken);
    if (!rm_up) begin
      refresh_left = 0;
      refresh_wait = -1;
      refresh_first = 0;
      return;
    end
    if (refresh) begin
      if (refresh_wait >= 0)
        check(refresh_wait == int'(cfg_llr_refresh) + 1,
              $sformatf("refresh round started %0d cycles after the last one (LLR_REFRESH %0d)", refresh_wait,
                        cfg_llr_refresh));
      if (refresh_left > 0) cov["refresh_round_restarted"]++;
      if (cr_due) cov["refresh_round_with_count_due"]++;
      if (refresh_gap < int'(cfg_llr_refresh)) cov["refresh_round_on_busy_link"]++;
      refresh_left = 8;
      refresh_wait = 1;
      n_refresh_rounds++;
      return;
    end
    if (refresh_left > 0) begin
      if (offer_quiet == 0)
        check(msg_valid, $sformatf("no message offered with %0d refresh messages left", refresh_left));
      if (credit_taken) refresh_left--;
    end
    if (refresh_wait >= 0) begin
      refresh_wait++;
      if (refresh_wait == int'(cfg_llr_refresh) + 3)
        check(0, $sformatf("no refresh round %0d cycles after the last one started", refresh_wait));
    end else begin
      refresh_first++;
      if (refresh_first == int'(cfg_llr_refresh) + 16)
        check(0, $sformatf("no refresh round %0d cycles after the session started", refresh_first));
    end
  endfunction

  // A NACK is a resend when the resend timer ran out and no other loss event waits for a NACK
  function automatic bit nack_resend_only();
    bit resend = rm.outstanding && resend_timer >= int'(cfg_llr_nack_resend) - 8;
    foreach (obl[i]) begin
      if (obl[i].kind != OB_NACK) continue;
      if (obl[i].why == "resend") resend = 1;
      else if (cyc - obl[i].born > 2) return 0;
    end
    return resend;
  endfunction

  function automatic void msg_cycle();
    logic [47:0] m = msg_data;
    bit stall = msg_valid && !pcs_take;
    bit take = msg_valid && pcs_take;

    // Every ACK_CREDIT taken is reported to the credit unit a cycle later, in either mode
    if (take && !in_reset && m[3:0] == 4'(LM_KIND_ACK)) begin
      sent_pending = 1;
      sent_class_exp = m[18:16];
      sent_count_exp = m[34:19];
      sent_ahead_exp = cr_ahead_prev;
    end
    if (in_reset) begin
      check(!msg_valid, "message offered during reset");
      offering = 0;
      return;
    end
    if (!cfg_retry_en) begin
      if (take) check(m[3:0] != 4'(LM_KIND_NACK), "NACK with retry off");
      return;
    end
    if (msg_valid && !offering) begin
      offering = 1;
      offer_start = cyc;
    end
    if (msg_valid) begin
      check(msg_nack == (m[3:0] == 4'(LM_KIND_NACK)), "NACK flag does not match the message kind");
      // Only a resent NACK may come without the urgent flag, and the PCS then waits for the slot debt
      if (m[3:0] == 4'(LM_KIND_NACK) && !msg_urgent) begin
        check(nack_resend_only(), "NACK without a slot request that is not a resend");
        if (take) cov["nack_resend_no_slot"]++;
      end else if (m[3:0] != 4'(LM_KIND_ACK)) begin
        check(msg_urgent, $sformatf("message of kind %0d does not ask for a slot", m[3:0]));
      end
      if (m[3:0] == 4'(LM_KIND_ACK) && cr_urgent_prev)
        check(msg_urgent, "ACK_CREDIT with an urgent credit count not marked urgent");
      if (m[3:0] == 4'(LM_KIND_ACK) && msg_urgent)
        check(cr_urgent_prev, "ACK_CREDIT asked for a slot without an urgent credit count");
      if (m[3:0] == 4'(LM_KIND_ACK) && cr_small && cr_due && cyc - cr_due_since > int'(cfg_cbf_deadline))
        cov["late_count_small_buffer"]++;
      if (m[3:0] == 4'(LM_KIND_NACK) && nack_lat_pending >= 0 && int'(m[23:16]) != last_n) begin
        if (cyc - nack_lat_pending > nack_lat_max) nack_lat_max = cyc - nack_lat_pending;
        nack_lat_pending = -1;
      end
    end
    cr_urgent_prev = cr_urgent;
    if (take && trace_msgs) $display("trace cycle %0d: message kind %0d fields %h urgent %0d", cyc, m[3:0], m[47:4], msg_urgent);
    if (take) begin
      msg_take(m);
      offering = 0;
    end
    refresh_cycle(take && m[3:0] == 4'(LM_KIND_ACK));

    // Due messages must leave; stalls, other messages and the quiet cycles after a take do not count
    if (!stall && !take && offer_quiet == 0) begin
      for (int i = 0; i < obl.size(); i++) begin
        if (obl[i].kind == OB_INIT_ACK && hold_init_ack) continue;
        obl[i].age++;
      end
    end
    for (int i = 0; i < obl.size(); i++) begin
      if (obl[i].mandatory && obl[i].age > obl[i].limit) begin
        check(0, $sformatf("%s due since cycle %0d (%s, E %0d, last ACK %0d) not sent", kind_name(obl[i].kind),
                           obl[i].born, obl[i].why, rm.expected, last_ack_sent));
        obl[i].mandatory = 0;
      end
    end

    // Coalescing and resend timers of the model
    if (rm_up) begin
      if (lm_diff(rm.expected, last_ack_sent) >= (cfg_llr_ack_frames == 0 ? 1 : int'(cfg_llr_ack_frames)) &&
          !oblig_has(OB_ACK))
        oblig_add(OB_ACK, (rm.expected - 1) & LM_SEQ_MASK, MSG_BUDGET, 1, "frames");
      if (rm.expected != last_ack_sent && !oblig_has(OB_ACK)) begin
        ack_timer++;
        if (ack_timer >= int'(cfg_llr_ack_time)) oblig_add(OB_ACK, last_ack_sent, MSG_BUDGET + 4, 1, "timer");
      end
      if (rm.outstanding && !oblig_has(OB_NACK)) begin
        resend_timer++;
        if (resend_timer == int'(cfg_llr_nack_resend)) oblig_add(OB_NACK, 0, MSG_BUDGET + 4, 1, "resend");
      end
      if (!stall) refresh_gap++;
      if (link_ok && refresh_gap == int'(cfg_llr_refresh) + 16)
        check(0, $sformatf("no ACK_CREDIT refresh for %0d cycles", refresh_gap));
    end

    // INIT while the sender waits for INIT_ACK
    init_since++;
    if (!txs_up && link_ok && cyc - reset_end > 2) begin
      init_wait++;
      if (init_wait == int'(cfg_llr_nack_resend) + 24) check(0, "INIT not sent while the sender has no session");
    end else init_wait = 0;
  endfunction

  // Candidate and take of this cycle, for the offer of the next
  function automatic void offer_track();
    cr_class_prev = cr_class;
    cr_count_prev = cr_count;
    cr_ahead_prev = cr_ahead;
    if (offer_quiet > 0) offer_quiet--;
    if ((msg_valid && pcs_take) || refresh) offer_quiet = 2;
    if (in_reset) sent_pending = 0;
  endfunction

  // Credit unit: candidate moves on after each sent count
  int cr_due_since = 0;
  function automatic void cbf_cycle();
    nx_cr_class = cr_class;
    nx_cr_count = cr_count;
    nx_cr_due = cr_due;
    nx_cr_urgent = cr_urgent;
    nx_cr_small = cr_small;
    if (cr_sent) n_cr_seen++;
    if (cr_sent) begin
      check(sent_pending && cr_sent_class == sent_class_exp && cr_sent_count == sent_count_exp &&
            cr_sent_ahead == sent_ahead_exp, $sformatf(
            "sent report class %0d count %04h turn %0d does not match the ACK_CREDIT taken", cr_sent_class,
            cr_sent_count, cr_sent_ahead));
      sent_pending = 0;
    end
    nx_cr_ahead = $urandom_range(0, 1);
    if (!in_reset && cfg_retry_en)
      check(n_cr_expected - n_cr_seen <= 1 && n_cr_expected - n_cr_seen >= 0, $sformatf(
            "credit sent pulses %0d for %0d ACK_CREDIT messages", n_cr_seen, n_cr_expected));
    if (cr_sent) begin
      nx_cr_class = cr_class + 1;
      nx_cr_count = 16'($urandom);
      nx_cr_due = 0;
      nx_cr_urgent = 0;
    end else if (!cr_due && !sent_pending && rm_up && chance(2)) begin
      // One count in five comes from a class whose buffer is under the low mark,
      // which the credit unit never makes urgent
      nx_cr_due = 1;
      nx_cr_small = chance(200);
      cr_due_since = cyc;
      oblig_add(OB_CR, 0, MSG_BUDGET, 1, "credit due");
    end else if (cr_due && !cr_small && cyc - cr_due_since >= int'(cfg_cbf_deadline)) nx_cr_urgent = 1;
    if (in_reset) begin
      nx_cr_due = 0;
      nx_cr_urgent = 0;
    end
  endfunction

  // pcs takes messages at random, and urgent ones within a few cycles
  int pcs_wait = 0;
  function automatic void pcs_cycle();
    pcs_wait = msg_valid && !pcs_take ? pcs_wait + 1 : 0;
    nx_pcs_ready = $urandom_range(0, 99) < k_pcs_ready_pct;
    if ((msg_valid && (msg_urgent || msg_nack) && pcs_wait >= k_pcs_wait_urgent) || pcs_wait >= k_pcs_wait)
      nx_pcs_ready = 1;
  endfunction

  // Messages from the unit reach the partners
  function automatic void back_cycle();
    while (back_q.size() > 0 && back_q[0].at <= cyc) begin
      back_t b = back_q.pop_front();
      if (b.msg[3:0] == 4'(LM_KIND_INIT)) pr_init(int'(b.msg[11:4]));
      else ps_msg(b.msg);
    end
  endfunction

  // ---------------------------------------------------------------- Cycle loop

  bit first_after_reset = 0;
  bit link_ok_prev = 0;
  logic nx_hold;
  int hold_until = 0;
  int ready_low_run = 0;
  int ready_low_max = 0;

  // Every fall of the link is a drop. A drop while the sender waits for INIT_ACK can end an epoch whose
  // INIT the PCS never took.
  function automatic void model_drop(int status);
    n_drops_model++;
    if (txs_up) tx_drop();
    else begin
      txs_down_at = cyc;
      epochs_unsent++;
    end
    pr_epoch = -1;
    line_q.delete();
    to_unit.delete();
    back_q.delete();
    // With retry off the partner's words already on their way still arrive, so its frame goes on
    if (ps_up && cfg_retry_en) ps_drop(status);
    // The receiver sees the drop from the next cycle on
    rm_drop_next = 1;
    if (crx_open) crx_cut = 1;
    oblig_drop(OB_ACK);
    oblig_drop(OB_NACK);
    oblig_drop(OB_CR);
    oblig_drop(OB_INIT_ACK);
    nack_lat_pending = -1;
  endfunction

  function automatic void model_reset();
    tx_drop();

    // The unit registers a NACK before it takes it, so a core reset within a cycle of a NACK the
    // model took stops the unit from taking it
    foreach (take_cycles[i]) if (cyc - take_cycles[i] <= 1) n_nack_acted--;
    take_cycles.delete();

    // The unit registers its duplicate and future events a cycle after the beat, so a core reset
    // in the cycle of a beat clears them before they are seen
    if (events_cycle == cyc) begin
      n_future_cycles -= events_futures;
      rm.dups -= events_dups;
    end
    events_cycle = -1;
    out_open = 0;
    dut_init_epoch = -1;
    init_epoch_prev = -1;
    pr_epoch = -1;
    line_q.delete();
    to_unit.delete();
    back_q.delete();
    ps_cur = -1;
    ps_abort = 0;
    ps_up = 0;
    ps_epoch = (ps_epoch + 1) & 8'hFF;
    ps_init_timer = 0;
    rm.init();
    rm_epoch = -1;
    rm_up = 0;
    rm_open = 0;
    rm_deliver = 0;
    obl.delete();
    last_n = 0;
    last_ack_sent = 0;
    crx_open = 0;
    mark_wanted = 1;
    out_hold_prev = 0;
    n_cr_expected = 0;
    n_cr_seen = 0;
    nack_lat_pending = -1;
    offering = 0;
    stuck = 0;
    // The partner's INIT meets the first cycle after reset
    unit_push(lm_init(LM_KIND_INIT, ps_epoch), 0, 0);
  endfunction

  // START on segment 0 at a chosen number
  function automatic void first_start_beat();
    nx_in_valid = 1;
    nx_in_data = '0;
    nx_in_data[127:0] = {4{$urandom}};
    nx_in_sop = 8'h01;
    nx_in_eop = 8'h01;
    nx_in_empty = '0;
    nx_in_status = '0;
    nx_in_seq = '0;
    nx_in_seq[11:0] = 12'(k_first_seq);
    nx_in_ts_valid = '0;
  endfunction

  // Fragment of a frame that was in flight across the reset
  function automatic void fragment_beat();
    nx_in_valid = 1;
    nx_in_data = {32{$urandom}};
    nx_in_sop = '0;
    nx_in_eop = 8'h04;
    nx_in_status = '0;
  endfunction

  // MAC beat pipeline: a beat or an ABORT taken from the unit stays in the MAC for k_mac_depth cycles,
  // and no INIT may reach the PCS before it has left
  int k_mac_depth = 12;
  int mac_busy_until = 0;
  int n_init_mac_busy = 0;
  int n_init_after_beats = 0;

  always @(posedge clk) begin
    if (in_reset) mac_busy_until = 0;
    else if ((out_valid && mtx_ready) || out_abort) mac_busy_until = cyc + k_mac_depth;
    if (msg_valid && pcs_take && msg_data[3:0] == 4'(LM_KIND_INIT)) begin
      if (cyc < mac_busy_until) n_init_mac_busy++;
      if (cyc < mac_busy_until + 20) n_init_after_beats++;
    end
  end

  always @(negedge clk) mtx_empty <= cyc >= mac_busy_until;

  always @(posedge clk) begin
    cyc++;
    // Nothing is known before the first reset
    if (!started) nx_hold = hold_init_ack;
    else cycle_step();
  end

  // The unit's E for its START words: valid only with retry on and the receive session up, and
  // never the E of the session before from the cycle after the unit reports the new session. With the check on, the
  // sender's A must be one the model held in the last few cycles.
  function automatic void ack_out_cycle();
    retry_off_run = cfg_retry_en ? 0 : retry_off_run + 1;
    rx_down_run = (cfg_retry_en && !rm_up) ? rx_down_run + 1 : 0;
    n_valid_checked++;
    if (dut_ack_valid) n_valid_cycles++;
    if (retry_off_run >= 3 && dut_ack_valid) n_valid_off_bad++;
    if (rx_down_run >= DROP_SLACK + 4 && dut_ack_valid) n_valid_down_bad++;
    if (cyc >= stale_from && cyc <= stale_until && stale_e >= 64 && dut_ack_valid && dut_ack == 12'(stale_e))
      n_stale_valid++;
    if (rx_init && cfg_retry_en) begin
      if (stale_e >= 64) n_stale_windows++;
      stale_from  = cyc + 1;
      stale_until = cyc + 30;
    end
    for (int i = 3; i > 0; i--) acked_hist[i] = acked_hist[i-1];
    acked_hist[0] = txm.acked & LM_SEQ_MASK;
    if (k_check_acked && cfg_retry_en && txs_up && cyc - txs_up_at > 4) begin
      bit found = 0;
      foreach (acked_hist[i]) if (int'(dut.u_tx.seq_acked) == acked_hist[i]) found = 1;
      n_acked_checked++;
      if (!found) begin
        n_acked_mismatch++;
        if (n_acked_mismatch <= 3)
          $display("cycle %0d: sender A %0d, model A %0d", cyc, dut.u_tx.seq_acked, acked_hist[0]);
      end
    end
  endfunction

  task automatic cycle_step();
    bit now_ok;
    now_ok = link_up && !remote_fault;
    if (!now_ok && link_ok_prev) link_down_at = cyc;
    if (!now_ok && link_ok_prev && !in_reset) model_drop(LM_ST_ERROR);
    link_ok = now_ok;
    link_ok_prev = now_ok;

    if (in_reset) begin
      check(!tx_ready && !out_valid && !out_abort, "TX side active during reset");
    end else begin
      tx_msgs_in();
      rx_msgs_in();
      ack_out_cycle();
    end
    tx_out_cycle();
    if (tx_valid && tx_ready && !in_reset) cl_accept();
    tx_timeout_cycle();
    tx_progress_cycle();
    rx_compare();
    rx_exp = rx_predict();
    msg_cycle();
    offer_track();

    // Session state against the model
    if (cfg_retry_en && !in_reset) begin
      if (session_up != txs_up) sess_mismatch++;
      else sess_mismatch = 0;
      if (sess_mismatch == DROP_SLACK + 2)
        check(0, $sformatf("session_up is %0d where the model has %0d", session_up, txs_up));
    end
    if (!cfg_retry_en && !in_reset) begin
      if (session_up != link_ok) sess_mismatch++;
      else sess_mismatch = 0;
      if (sess_mismatch == DROP_SLACK + 2) check(0, "session_up does not follow the link with retry off");
    end
    if (!in_reset) begin
      if (init_done) n_init_done++;
      if (rx_init) n_rx_init_seen++;
      if (link_drop) n_link_drop_seen++;
      n_ev[0] += int'(ev_nack_sent);
      n_ev[1] += int'(ev_nack_taken);
      if (ev_nack_taken && buf_beats.size() >= LM_BUF_BEATS - 1) n_full_nacks++;
      if (trace_msgs && ev_nack_taken) $display("trace cycle %0d: unit took a NACK, %0d so far", cyc, n_ev[1]);
      n_ev[2] += int'(ev_replay);
      n_ev[3] += int'(ev_timeout);
      n_ev[4] += int'(ev_dup);
      n_ev[5] += int'(ev_future);
      n_ev[6] += int'(ev_init);
      n_ev_link_drop += int'(ev_link_drop);
      if (rx_valid) n_rx_starts += $countones(rx_sop);
      n_alarm += int'(alarm_timeout);
    end

    // tx_ready with retry off and in the idle-beat case
    ready_low_run = (tx_valid && !tx_ready && !in_reset && link_ok) ? ready_low_run + 1 : 0;
    if (ready_low_run > ready_low_max && (cyc - reset_end > 4)) ready_low_max = ready_low_run;
    if (!cfg_retry_en && ready_low_run == 12 && mtx_ready_run >= 8)
      check(0, "tx_ready low for 12 cycles with retry off and mtx ready");

    pr_cycle();
    back_cycle();
    ps_cycle();

    // Next client beat
    if (!tx_valid || tx_ready || (!in_reset && !tx_valid)) begin
      if ((cl_traffic || cl_cur != 0 || k_idle_beats) && $urandom_range(0, 99) < k_client_pct) begin
        cl_build();
        nx_tx_valid = 1;
      end else nx_tx_valid = 0;
    end
    nx_mtx_ready = $urandom_range(0, 99) < k_mtx_ready_pct;
    ps_build();
    if (first_after_reset && k_fragment) fragment_beat();
    if (first_after_reset && k_first_seq >= 0) first_start_beat();
    unit_deliver();
    lag_cycle();
    cbf_cycle();
    pcs_cycle();
    nx_hold = hold_init_ack;
    if (!in_reset && cyc >= hold_until) nx_hold = 0;

    if (cyc % 10000 == 0)
      $display("progress cycle %0d: TX %0d frames taken, %0d starts, %0d replayed, %0d aborts; RX %0d ok, %0d error, %0d retry; NACKs out %0d, acted %0d; checks %0d passed, %0d failed",
               cyc, cl_next_id - 1, n_tx_starts, n_tx_replayed, n_aborts, n_rx_ok, n_rx_error, n_rx_retry,
               n_msg_kind[LM_KIND_NACK], n_nack_acted, passed, failed);
    if (cyc >= watchdog) begin
      $display("FAIL llr %s: watchdog at cycle %0d", test_name, cyc);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
  endtask

  always @(negedge clk) begin
    tx_valid <= nx_tx_valid;
    tx_data <= nx_tx_data;
    tx_sop <= nx_tx_sop;
    tx_eop <= nx_tx_eop;
    tx_err <= nx_tx_err;
    tx_empty <= nx_tx_empty;
    tx_class <= nx_tx_class;
    tx_ts_req <= nx_tx_ts_req;
    tx_ts_tag <= nx_tx_ts_tag;
    cur_meta_id <= nx_meta_id;
    mtx_ready <= nx_mtx_ready;
    in_valid <= nx_in_valid;
    in_data <= nx_in_data;
    in_sop <= nx_in_sop;
    in_eop <= nx_in_eop;
    in_empty <= nx_in_empty;
    in_class <= nx_in_class;
    in_status <= nx_in_status;
    in_seq <= nx_in_seq;
    in_replay <= nx_in_replay;
    in_ts_valid <= nx_in_ts_valid;
    in_ts_seg <= nx_in_ts_seg;
    in_ts_time <= nx_in_ts_time;
    in_held <= nx_in_held;
    msg_in_valid <= nx_msg_in_valid;
    msg_in <= nx_msg_in;
    nack_in_valid <= nx_nack_in_valid;
    nack_in <= nx_nack_in;
    start_ack_in_valid <= nx_start_ack_in_valid;
    start_ack_in <= nx_start_ack_in;
    uncorr <= nx_uncorr;
    pcs_ready <= nx_pcs_ready;
    cr_due <= nx_cr_due;
    cr_urgent <= nx_cr_urgent;
    cr_small <= nx_cr_small;
    cr_class <= nx_cr_class;
    cr_count <= nx_cr_count;
    cr_ahead <= nx_cr_ahead;
    hold_init_ack <= nx_hold;
  end

  // ---------------------------------------------------------------- Test steps

  // Core reset, asserted and released a quarter cycle after an edge
  task automatic core_reset(int cycles);
    @(posedge clk);
    #(PERIOD / 4);
    rst_n = 0;
    in_reset = 1;
    started = 1;
    model_reset();
    hold_until = 1 << 30;
    nx_hold = 1;
    hold_init_ack = 1;
    repeat (cycles - 1) @(posedge clk);
    #(PERIOD / 4);
    first_after_reset = 1;
    @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1;
    in_reset = 0;
    first_after_reset = 0;
    reset_end = cyc;
    hold_until = cyc + k_hold_cycles;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_up(int limit);
    int t0 = cyc;
    while (!((txs_up || !cfg_retry_en) && ps_up) && cyc - t0 < limit) @(posedge clk);
    check((txs_up || !cfg_retry_en) && ps_up, "sessions did not come up");
    $display("progress cycle %0d: sessions up", cyc);
  endtask

  task automatic bring_up();
    link_up = 1;
    remote_fault = 0;
    core_reset(6);
    if (!cfg_retry_en) ps_up = 1;
    wait_up(4000);
  endtask

  task automatic traffic(int cycles);
    cl_traffic = 1;
    ps_traffic = 1;
    wait_cycles(cycles);
  endtask

  task automatic faults_off();
    k_line_poison = 0;
    k_line_lost = 0;
    k_ack_loss = 0;
    k_nack_early_loss = 0;
    k_nack_corr_loss = 0;
    k_nack_damage = 0;
    k_rx_poison = 0;
    k_rx_fcs = 0;
    k_rx_length = 0;
    k_rx_lost = 0;
    k_rx_pulse = 0;
    k_back_loss = 0;
    k_pr_ack_hold = 0;
    k_back_ack_hold = 0;
  endtask

  // Stop traffic and wait until every frame both ways is delivered and acknowledged
  task automatic drain(int limit);
    int t0 = cyc;
    bit done = 0;
    cl_traffic = 0;
    ps_traffic = 0;
    faults_off();
    $display("progress cycle %0d: draining", cyc);
    while (!done && cyc - t0 < limit) begin
      @(posedge clk);
      done = cl_cur == 0 && !tx_valid && ps_cur < 0 && crx_next == ps_ids.size() && pst.acked == ps_ids.size();
      if (cfg_retry_en) done = done && txm.acked == sess_ids.size() && pr_abs == sess_ids.size() && !out_open;
      else done = done && exp_next == sess_ids.size() && !out_open;
    end
    check(cl_cur == 0 && !tx_valid, "client TX did not finish");
    if (cfg_retry_en) begin
      check(pr_abs == sess_ids.size(), $sformatf("partner received %0d of %0d frames", pr_abs, sess_ids.size()));
      check(txm.acked == sess_ids.size(), $sformatf("%0d of %0d frames acknowledged", txm.acked,
                                                     sess_ids.size()));
      check(pst.acked == ps_ids.size(), $sformatf("unit acknowledged %0d of %0d partner frames", pst.acked,
                                                  ps_ids.size()));
    end else check(exp_next == sess_ids.size(), $sformatf("%0d of %0d frames sent", exp_next, sess_ids.size()));
    check(crx_next == ps_ids.size() || !cfg_retry_en, $sformatf("client received %0d of %0d partner frames",
                                                              crx_next, ps_ids.size()));
    $display("progress cycle %0d: drained after %0d cycles", cyc, cyc - t0);
  endtask

  // Directed NACK from the partner receiver, on both paths
  task automatic partner_nack(int seq);
    logic [47:0] m;
    int n = prx.next_event();
    m = lm_nack(seq, n);
    unit_push(m, 2, 1);
    unit_push(m, k_corr_delay, 0);
    pr_last_nack = m;
    pr_have_nack = 1;
  endtask

  `include "tb_llr_tests.svh"

  function automatic string cycles_or_none(int n);
    return n < 0 ? "no sample" : $sformatf("%0d cycles", n);
  endfunction

  // Event counts against the model
  function automatic void final_checks();
    check(n_valid_off_bad == 0, $sformatf("ACK valid for START words in %0d cycles with retry off", n_valid_off_bad));
    check(n_valid_down_bad == 0, $sformatf("ACK valid for START words in %0d cycles without a receive session",
                                           n_valid_down_bad));
    check(n_stale_valid == 0, $sformatf("ACK valid with the E of the session before in %0d cycles", n_stale_valid));
    $display("progress: %s ACK for START words valid in %0d of %0d cycles, %0d new sessions after an E of 64 or more; %0d START ACKs moved A, %0d outside the window sent",
             test_name, n_valid_cycles, n_valid_checked, n_stale_windows, n_start_acks_taken, n_start_junk);
    if (k_check_acked)
      check(n_acked_mismatch == 0, $sformatf("sender A off the model in %0d of %0d cycles", n_acked_mismatch,
                                             n_acked_checked));
    if (!cfg_retry_en) return;
    $display("progress: %s %0d INITs handed over within 20 cycles of the MAC emptying", test_name, n_init_after_beats);
    check(n_init_mac_busy == 0, $sformatf("%0d INITs handed to the PCS while the MAC held beats of the session before",
                                          n_init_mac_busy));
    check(n_ev[0] == n_msg_kind[LM_KIND_NACK], $sformatf("NACK sent events %0d, NACKs taken by pcs %0d", n_ev[0],
                                                         n_msg_kind[LM_KIND_NACK]));
    check(n_ev[1] == n_nack_acted, $sformatf("NACK taken events %0d, model %0d", n_ev[1], n_nack_acted));
    check(n_ev[4] == rm.dups, $sformatf("duplicate events %0d, model %0d", n_ev[4], rm.dups));
    check(n_ev[5] == n_future_cycles, $sformatf("future events %0d, model %0d", n_ev[5], n_future_cycles));
    check(n_ev[2] == n_ev[1] + n_ev[3], $sformatf("replay events %0d for %0d NACKs taken and %0d timeouts", n_ev[2],
                                                  n_ev[1], n_ev[3]));
    check(n_ev[6] == n_msg_kind[LM_KIND_INIT], $sformatf("INIT events %0d, INITs taken by pcs %0d", n_ev[6],
                                                         n_msg_kind[LM_KIND_INIT]));
    check(n_ev[3] == n_alarm, $sformatf("timeout events %0d, timeout alarms %0d", n_ev[3], n_alarm));
    check(n_init_done == n_sessions_model, $sformatf("init done pulses %0d, sessions %0d", n_init_done,
                                                     n_sessions_model));
    check(n_rx_init_seen == n_rx_init_expected, $sformatf("RX init pulses %0d, new epochs %0d", n_rx_init_seen,
                                                          n_rx_init_expected));
    check(n_link_drop_seen == n_drops_model, $sformatf("link drop pulses %0d, model %0d", n_link_drop_seen,
                                                       n_drops_model));
    check(!mark_wanted, "no reset end mark after the last reset");
    check(n_marks > 0, "no reset end mark");
  endfunction

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    trace_msgs = $test$plusargs("trace");
    test_name = name;
    cfg_retry_en = 1;
    cfg_llr_ack_frames = 16;
    cfg_llr_ack_time = 128;
    cfg_llr_replay_timeout = 3000;
    cfg_llr_nack_resend = 800;
    cfg_llr_refresh = 512;
    cfg_cbf_deadline = 64;
    link_up = 0;
    remote_fault = 0;
    nx_tx_valid = 0;
    nx_in_valid = 0;
    nx_msg_in_valid = 0;
    nx_nack_in_valid = 0;
    nx_start_ack_in_valid = 0;
    nx_start_ack_in = 0;
    nx_uncorr = 0;
    nx_mtx_ready = 1;
    nx_pcs_ready = 1;
    nx_cr_due = 0;
    nx_cr_urgent = 0;
    nx_cr_small = 0;
    nx_cr_class = 0;
    nx_cr_count = 0;
    nx_hold = 0;
    for (int i = 0; i < 8; i++) nx_meta_id[i] = 0;
    $display("progress: test %s", test_name);
    run_test(test_name);
    final_checks();
    $display("MEASURED llr %s: replay start after NACK or timeout at the unit input, worst %s, worst without back-pressure %s (plan share %0d cycles)",
             test_name, cycles_or_none(replay_lat_max), cycles_or_none(replay_lat_clean_max), REPLAY_SHARE);
    $display("MEASURED llr %s: NACK offered after an uncorrectable pulse, worst %s (plan share %0d cycles)", test_name,
             cycles_or_none(nack_lat_max), NACK_SHARE);
    $display("progress: %s window peak %0d frames, buffer peak %0d beats, %0d replays, %0d timeouts, %0d duplicates, %0d futures, %0d RX beats compared",
             test_name, n_window_max, n_buf_max, n_redirects, n_timeouts_model, rm.dups, rm.futures,
             n_rx_beats_checked);
    $display("progress: %s partner received %0d frames and sent %0d NACKs; partner sender made %0d starts and %0d replays; %0d RX stamps; %0d loss-event numbers skipped",
             test_name, pr_delivered, pr_nacks, ps_starts, ps_redirects, n_rx_ts, n_event_skips);
    $display("progress: %s %0d refresh rounds", test_name, n_refresh_rounds);
    begin
      string line = "";
      if (n_window_max >= LM_WINDOW - 2) cov["window_full"]++;
      if (n_buf_max >= LM_BUF_BEATS - 1) cov["buffer_full"]++;
      cov["rx_init_new_epoch"] += n_rx_init_expected;
      cov["link_drop"] += n_drops_model;
      cov["reset_end_mark"] += n_marks;
      cov["timeout_replay"] += n_timeouts_model;
      foreach (cov[k]) line = {line, $sformatf(" %s=%0d", k, cov[k])};
      $display("cover llr %s:%s", test_name, line);
    end
    $display("checks: %0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS llr %s", test_name);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL llr %s", test_name);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
  end
endmodule
