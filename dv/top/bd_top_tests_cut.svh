// Frames across a link fault

  localparam int CUT_ROUNDS = 6;
  localparam int HELD_FAULTS = 16;

  // The specification gives no cycle in which the MAC sees a change of the link state, so a frame that starts
  // within this many cycles after a change can be sent or dropped, and so can the status of a frame received then
  localparam int CUT_MARGIN = 8;

  // Counts of the model's cut watch
  localparam int CUT_CLIENTS = 0;
  localparam int CUT_WHOLE_ONCE = 1;
  localparam int CUT_WHOLE_REPEAT = 2;
  localparam int CUT_MISSING = 3;
  localparam int CUT_MISSING_CUT = 4;
  localparam int CUT_MISSING_DOWN = 5;
  localparam int CUT_MISSING_EARLY = 6;
  localparam int CUT_SENT_WHILE_DOWN = 7;
  localparam int CUT_OUT_DATA = 8;
  localparam int CUT_OUT_TERM = 9;
  localparam int CUT_OUT_ERROR = 10;
  localparam int CUT_OUT_ABORT = 11;
  localparam int CUT_CONT_FAULT = 12;
  localparam int CUT_CONT_IDLE = 13;
  localparam int CUT_BY_FAULT = 14;
  localparam int CUT_BY_IDLE = 15;
  localparam int CUT_BY_START = 16;
  localparam int CUT_UNKNOWN = 17;
  localparam int CUT_WHOLE_FRAMES = 18;
  localparam int CUT_WHOLE_UNKNOWN = 19;
  localparam int CUT_ACK_STARTS = 20;
  localparam int CUT_ACK_BAD = 21;
  localparam int CUT_WINDOWS_SEEN = 22;
  localparam int CUT_RX_OK = 23;
  localparam int CUT_RX_REPEAT = 24;
  localparam int CUT_RX_BAD_WHOLE = 25;
  localparam int CUT_RX_UNKNOWN_OK = 26;
  localparam int CUT_RX_MISSING = 27;
  localparam int CUT_IDLE_IN_FRAME = 28;
  localparam int CUT_RX_CUT_OK = 29;
  localparam int CUT_SENT_AFTER_CUT = 30;
  localparam int CUT_OPEN_FAULT = 31;
  localparam int CUT_OPEN_IDLE = 32;

  import "DPI-C" function void bd_model_cut_watch(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_cut_ack_watch(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_cut_link(
    input int dir,
    input longint now,
    input int down
  );
  import "DPI-C" function void bd_model_cut_remote(
    input int dir,
    input longint now,
    input int on,
    input int margin
  );
  import "DPI-C" function void bd_model_cut_rx_seg(
    input int dir,
    input int sop,
    input int eop,
    input int status,
    input int nbytes,
    input bit [127:0] data,
    input longint now,
    input int margin
  );
  import "DPI-C" function void bd_model_spoil_lane(
    input int dir,
    input int period,
    input int lane
  );
  import "DPI-C" function void bd_model_cut_finish(
    input int dir,
    input int margin,
    input int account
  );
  import "DPI-C" function longint bd_model_cut_stat(
    input int dir,
    input int which
  );

  bit cut_watching = 0;
  bit cut_rx_watching = 0;
  bit cut_rx_open = 0;

  // Give the model the link state of both ports, as the register block sees it
  always @(posedge clk_a)
    if (cut_watching) begin
      bd_model_cut_link(0, now_fs(), int'(u_port_a.bd_cdc_local_fault === 1'b1 ||
                                         u_port_a.bd_cdc_remote_fault === 1'b1));
      bd_model_cut_remote(0, now_fs(), int'(u_port_a.bd_cdc_remote_fault === 1'b1), CUT_MARGIN);
    end

  always @(posedge clk_b)
    if (cut_watching) begin
      bd_model_cut_link(1, now_fs(), int'(u_port_b.bd_cdc_local_fault === 1'b1 ||
                                         u_port_b.bd_cdc_remote_fault === 1'b1));
      bd_model_cut_remote(1, now_fs(), int'(u_port_b.bd_cdc_remote_fault === 1'b1), CUT_MARGIN);
    end

  // Pass the frames that B's client receives to the watch of A's line
  always @(posedge clk_b) begin
    if (!b_core_n) cut_rx_open = 0;
    else if (cut_rx_watching && b_if.rx_valid)
      for (int s = 0; s < 8; s++) begin
        int n;
        if (b_if.rx_sop[s]) cut_rx_open = 1;
        if (!cut_rx_open) continue;
        n = b_if.rx_eop[s] ? 16 - int'(b_if.rx_empty[4*s+:4]) : 16;
        bd_model_cut_rx_seg(0, int'(b_if.rx_sop[s]), int'(b_if.rx_eop[s]), int'(b_if.rx_status[3*s+:3]), n,
                            b_if.rx_data[128*s+:128], now_fs(), CUT_MARGIN);
        if (b_if.rx_eop[s]) cut_rx_open = 0;
      end
  end

  // Queue frames of random length and class
  function automatic void cut_frames(input bd_top_driver driver, input int count, input int shortest,
                                     input int longest);
    for (int i = 0; i < count; i++)
      driver.add(random_frame($urandom_range(longest, shortest), $urandom_range(7), 0));
  endfunction

  // Start the watch of one or both lines and note the TX drop counts
  task automatic cut_start(input bit both, output longint drops[2]);
    bd_model_cut_watch(0, 1);
    if (both) bd_model_cut_watch(1, 1);
    cut_watching = 1;
    stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, drops[0]);
    stat_read(regs_b, 0, STAT_DROP_LINK_DOWN, drops[1]);
  endtask

  // Bring the link up with retry off at N = 16 and the given lock-bad count
  task automatic cut_bring_up(input int lock_bad, output bit up);
    int took;
    reset_all();
    regs_a.lane_cfg(4, 2, lock_bad);
    regs_b.lane_cfg(4, 2, lock_bad);
    wait_link(20000, up, took);
    check(up, "link up on both ports");
    if (up) cycles_a(int'(16 * 5.44) + 100);
  endtask

  // B spoils the lane number of one lane's markers until that lane of A has lost lock, then sends good markers
  // until the link is back
  task automatic cut_relock_round(input int round, input bit retry, output bit up);
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    int took;
    int lane = $urandom_range(7);
    int period_cycles = int'(16 * 5.44);
    longint start;
    bit lost = 0;
    cycles_a($urandom_range(4 * period_cycles, period_cycles));
    garble(0, 1);
    garble(1, 1);
    start = cycle;
    $display("[%0d] round %0d: B spoils the marker lane number of lane %0d, A's client has handed over %0d frames",
             cycle, round, lane, driver_a.frames_sent);
    bd_model_spoil_lane(1, 16, lane);
    while (!lost && cycle - start < 20 * period_cycles) begin
      cycles_a(10);
      regs_a.lane_status(lock, align, skew_err, skew, prbs_lock);
      lost = !lock[lane];
    end
    bd_model_spoil_lane(1, 0, -1);
    $display("[%0d] round %0d: A's lanes locked %02h after %0d cycles of spoiled markers", cycle, round, lock,
             cycle - start);
    check(lost, $sformatf("round %0d: lane %0d of A lost lock", round, lane));
    wait_link(20000, up, took);
    check(up, $sformatf("round %0d: link back up", round));
    if (!up) return;
    if (retry) begin
      wait_session(5000, up);
      if (!up) return;
    end
    cycles_a(period_cycles + 400);
    garble(0, 0);
    garble(1, 0);
  endtask

  // Judge one line against the client frames of its port. With account set, every client frame must be whole on
  // the line exactly once, or cut on the line, or have started while the link was down, and TX DROP_LINK_DOWN must
  // count exactly the last two. With none_dropped set, no frame may be dropped at the MAC input, so every frame that
  // is not whole on the line must have been cut there.
  task automatic cut_judge(input int dir, input longint drop0, input bit account, input bit none_dropped,
                           input bit whole_rx);
    string port = dir == 0 ? "A" : "B";
    bd_top_regs regs = dir == 0 ? regs_a : regs_b;
    longint drop1;
    longint drops;
    longint outside;
    bd_model_cut_finish(dir, CUT_MARGIN, int'(account));
    stat_read(regs, 0, STAT_DROP_LINK_DOWN, drop1);
    drops = drop1 - drop0;
    outside = bd_model_cut_stat(dir, CUT_OUT_DATA) + bd_model_cut_stat(dir, CUT_OUT_TERM) +
        bd_model_cut_stat(dir, CUT_OUT_ERROR) + bd_model_cut_stat(dir, CUT_OUT_ABORT);
    $display("[%0d] %s line: %0d link falls, %0d whole frames, frames ended by the ERROR word of a cut by FAULT %0d, by IDLE %0d, cut by START %0d; %0d filler IDLE runs inside a frame",
             cycle, port, bd_model_cut_stat(dir, CUT_WINDOWS_SEEN), bd_model_cut_stat(dir, CUT_WHOLE_FRAMES),
             bd_model_cut_stat(dir, CUT_BY_FAULT), bd_model_cut_stat(dir, CUT_BY_IDLE),
             bd_model_cut_stat(dir, CUT_BY_START), bd_model_cut_stat(dir, CUT_IDLE_IN_FRAME));
    $display("[%0d] %s line: frames left open by a cut, at FAULT words %0d, at the START after remote fault IDLE words %0d",
             cycle, port, bd_model_cut_stat(dir, CUT_OPEN_FAULT), bd_model_cut_stat(dir, CUT_OPEN_IDLE));
    $display("[%0d] %s line: words outside a frame: %0d data, %0d TERM, %0d ERROR, %0d ABORT; frames continued after FAULT words %0d, after remote fault IDLE words %0d",
             cycle, port, bd_model_cut_stat(dir, CUT_OUT_DATA), bd_model_cut_stat(dir, CUT_OUT_TERM),
             bd_model_cut_stat(dir, CUT_OUT_ERROR), bd_model_cut_stat(dir, CUT_OUT_ABORT),
             bd_model_cut_stat(dir, CUT_CONT_FAULT), bd_model_cut_stat(dir, CUT_CONT_IDLE));
    check(bd_model_cut_stat(dir, CUT_WINDOWS_SEEN) > 0, $sformatf("%s's link went down", port));
    check(outside == 0, $sformatf("%s line: no data, TERM, ERROR or ABORT word outside a frame (%0d)", port, outside));
    check(bd_model_cut_stat(dir, CUT_OPEN_FAULT) == 0 && bd_model_cut_stat(dir, CUT_OPEN_IDLE) == 0,
          $sformatf("%s line: every frame cut by FAULT or IDLE words ends with an ERROR word in the first beat of the cut (%0d open at FAULT words, %0d open at the next START)",
                    port, bd_model_cut_stat(dir, CUT_OPEN_FAULT), bd_model_cut_stat(dir, CUT_OPEN_IDLE)));
    check(bd_model_cut_stat(dir, CUT_CONT_FAULT) == 0 && bd_model_cut_stat(dir, CUT_CONT_IDLE) == 0,
          $sformatf("%s line: no frame continued after the FAULT or IDLE words that cut it (%0d after FAULT, %0d after IDLE)",
                    port, bd_model_cut_stat(dir, CUT_CONT_FAULT), bd_model_cut_stat(dir, CUT_CONT_IDLE)));
    check(bd_model_cut_stat(dir, CUT_UNKNOWN) == 0 && bd_model_cut_stat(dir, CUT_WHOLE_UNKNOWN) == 0,
          $sformatf("%s line: every frame on the line belongs to a client frame (%0d cut, %0d whole do not)", port,
                    bd_model_cut_stat(dir, CUT_UNKNOWN), bd_model_cut_stat(dir, CUT_WHOLE_UNKNOWN)));
    if (account) begin
      $display("[%0d] %s: client handed over %0d frames, %0d whole on the line once, %0d more than once, %0d missing (%0d cut on the line, %0d started while the link was down, %0d taken before the link fell), %0d sent though they started while the link was down, %0d sent whole after a cut; TX DROP_LINK_DOWN up by %0d",
               cycle, port, bd_model_cut_stat(dir, CUT_CLIENTS), bd_model_cut_stat(dir, CUT_WHOLE_ONCE),
               bd_model_cut_stat(dir, CUT_WHOLE_REPEAT), bd_model_cut_stat(dir, CUT_MISSING),
               bd_model_cut_stat(dir, CUT_MISSING_CUT), bd_model_cut_stat(dir, CUT_MISSING_DOWN),
               bd_model_cut_stat(dir, CUT_MISSING_EARLY), bd_model_cut_stat(dir, CUT_SENT_WHILE_DOWN),
               bd_model_cut_stat(dir, CUT_SENT_AFTER_CUT), drops);
      check(bd_model_cut_stat(dir, CUT_WHOLE_REPEAT) == 0,
            $sformatf("%s: no client frame whole on the line more than once (%0d were)", port,
                      bd_model_cut_stat(dir, CUT_WHOLE_REPEAT)));
      check(bd_model_cut_stat(dir, CUT_SENT_AFTER_CUT) == 0,
            $sformatf("%s: no frame cut on the line is sent again (%0d were)", port,
                      bd_model_cut_stat(dir, CUT_SENT_AFTER_CUT)));
      check(bd_model_cut_stat(dir, CUT_MISSING_EARLY) == 0,
            $sformatf("%s: every frame taken before the link fell and not cut on the line is sent whole (%0d missing)",
                      port, bd_model_cut_stat(dir, CUT_MISSING_EARLY)));
      check(bd_model_cut_stat(dir, CUT_SENT_WHILE_DOWN) == 0,
            $sformatf("%s: every frame that started while the link was down is dropped (%0d were sent)", port,
                      bd_model_cut_stat(dir, CUT_SENT_WHILE_DOWN)));
      check(drops == bd_model_cut_stat(dir, CUT_MISSING_CUT) + bd_model_cut_stat(dir, CUT_MISSING_DOWN),
            $sformatf("%s TX DROP_LINK_DOWN %0d equals the frames cut on the line and those that started while the link was down (%0d)",
                      port, drops, bd_model_cut_stat(dir, CUT_MISSING_CUT) + bd_model_cut_stat(dir, CUT_MISSING_DOWN)));
      check(bd_model_cut_stat(dir, CUT_CLIENTS) == bd_model_cut_stat(dir, CUT_WHOLE_ONCE) + drops,
            $sformatf("%s: every client frame whole on the line once or counted (%0d handed over, %0d whole, %0d counted)",
                      port, bd_model_cut_stat(dir, CUT_CLIENTS), bd_model_cut_stat(dir, CUT_WHOLE_ONCE), drops));
    end
    if (none_dropped) begin
      check(bd_model_cut_stat(dir, CUT_MISSING) == bd_model_cut_stat(dir, CUT_MISSING_CUT),
            $sformatf("%s: every frame taken with tx_ready high and no frame open reaches the line, whole or cut there (%0d dropped at the MAC input)",
                      port, bd_model_cut_stat(dir, CUT_MISSING) - bd_model_cut_stat(dir, CUT_MISSING_CUT)));
      check(drops == bd_model_cut_stat(dir, CUT_MISSING_CUT),
            $sformatf("%s TX DROP_LINK_DOWN counts only the frames cut on the line (%0d counted, %0d cut)", port, drops,
                      bd_model_cut_stat(dir, CUT_MISSING_CUT)));
    end
    if (whole_rx) begin
      $display("[%0d] %s to its partner: %0d whole frames delivered OK, %0d with status 5 as the link fell, %0d not delivered, %0d with a bad status, %0d more than once, %0d OK frames never whole on the line",
               cycle, port, bd_model_cut_stat(dir, CUT_RX_OK), bd_model_cut_stat(dir, CUT_RX_CUT_OK),
               bd_model_cut_stat(dir, CUT_RX_MISSING),
               bd_model_cut_stat(dir, CUT_RX_BAD_WHOLE), bd_model_cut_stat(dir, CUT_RX_REPEAT),
               bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK));
      check(bd_model_cut_stat(dir, CUT_RX_MISSING) == 0 && bd_model_cut_stat(dir, CUT_RX_BAD_WHOLE) == 0 &&
                bd_model_cut_stat(dir, CUT_RX_REPEAT) == 0 && bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK) == 0,
            $sformatf("%s to its partner: every whole frame delivered exact once, OK unless open as the link fell", port));
    end
  endtask

  // Retry off: A loses lock to B's spoiled markers on one lane and relocks, several times, while both clients send
  // frames of 60 to 2,060 bytes back to back. A sends FAULT words and B, which receives remote fault, IDLE words.
  task automatic test_cut_relock();
    bit up;
    longint drops[2];
    cut_bring_up(2, up);
    if (!up) return;
    cut_start(1, drops);
    cut_rx_watching = 1;
    cut_frames(driver_a, 400, 60, 2060);
    cut_frames(driver_b, 400, 60, 2060);
    cycles_a(300);
    for (int round = 1; round <= CUT_ROUNDS; round++) begin
      if (driver_a.pending() < 200) cut_frames(driver_a, 200, 60, 2060);
      if (driver_b.pending() < 200) cut_frames(driver_b, 200, 60, 2060);
      cut_relock_round(round, 0, up);
      if (!up) return;
    end
    run_traffic(100000);
    cut_judge(0, drops[0], 1, 0, 1);
    cut_judge(1, drops[1], 1, 0, 0);
    finish_both(1, 1);
  endtask

  // Retry on: the frame that the fault cuts and the ABORT that ends it must not stand outside a frame ahead of the
  // new INIT
  task automatic test_cut_relock_retry();
    bit up;
    int buffers[8];
    longint drops[2];
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 4, buffers, up);
    if (!up) return;
    regs_a.lane_cfg(4, 2, 1);
    regs_b.lane_cfg(4, 2, 1);
    cut_start(1, drops);
    cut_frames(driver_a, 400, 60, 2060);
    cut_frames(driver_b, 400, 60, 2060);
    cycles_a(300);
    for (int round = 1; round <= CUT_ROUNDS; round++) begin
      if (driver_a.pending() < 200) cut_frames(driver_a, 200, 60, 2060);
      if (driver_b.pending() < 200) cut_frames(driver_b, 200, 60, 2060);
      cut_relock_round(round, 1, up);
      if (!up) return;
    end
    run_traffic(100000);
    settle(3 * RETRY_TIMEOUT);
    cut_judge(0, drops[0], 0, 0, 0);
    cut_judge(1, drops[1], 0, 0, 0);
    finish_retry(1, 1, 0);
  endtask

  // Retry on until A's first loss of lock, where both ports clear CTRL.RETRY_EN once both see the link down. From
  // then on every START word must carry no ACK, and the frames of the retry session must not leave in part.
  task automatic test_cut_relock_retry_off();
    bit [7:0] lock, prbs_lock;
    bit align, skew_err;
    int skew;
    int took;
    bit up;
    bit lost = 0;
    bit b_down = 0;
    bit local_fault, deg_alarm, cdc_err;
    int buffers[8];
    longint drops[2];
    longint start;
    int lane = $urandom_range(7);
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 4, buffers, up);
    if (!up) return;
    regs_a.lane_cfg(4, 2, 2);
    regs_b.lane_cfg(4, 2, 2);
    cut_start(1, drops);
    cut_frames(driver_a, 400, 60, 2060);
    cut_frames(driver_b, 400, 60, 2060);
    cycles_a(600);

    // Spoil one lane until A loses it, then switch retry off at both ports while the link is down
    garble(0, 1);
    garble(1, 1);
    start = cycle;
    bd_model_spoil_lane(1, 16, lane);
    while (!lost && cycle - start < 20 * int'(16 * 5.44)) begin
      cycles_a(10);
      regs_a.lane_status(lock, align, skew_err, skew, prbs_lock);
      lost = !lock[lane];
    end
    check(lost, $sformatf("lane %0d of A lost lock", lane));
    for (int i = 0; i < 100 && !b_down; i++) begin
      cycles_a(5);
      regs_b.link_status(local_fault, b_down, deg_alarm, cdc_err);
    end
    check(b_down, "B receives remote fault");
    regs_a.ctrl_bit(BD_CTRL_RETRY_EN_LSB, 0);
    regs_b.ctrl_bit(BD_CTRL_RETRY_EN_LSB, 0);
    bd_model_retry(0, 0);
    bd_model_retry(1, 0);
    bd_model_cut_ack_watch(0, 1);
    bd_model_cut_ack_watch(1, 1);
    $display("[%0d] CTRL.RETRY_EN cleared at both ports while the link is down", cycle);
    bd_model_spoil_lane(1, 0, -1);
    wait_link(20000, up, took);
    check(up, "link back up with retry off");
    if (!up) return;
    cycles_a(int'(16 * 5.44) + 400);
    garble(0, 0);
    garble(1, 0);

    // Go on with retry off through more losses of lock
    for (int round = 2; round <= CUT_ROUNDS / 2; round++) begin
      if (driver_a.pending() < 200) cut_frames(driver_a, 200, 60, 2060);
      if (driver_b.pending() < 200) cut_frames(driver_b, 200, 60, 2060);
      cut_relock_round(round, 0, up);
      if (!up) return;
    end
    run_traffic(100000);
    cut_judge(0, drops[0], 0, 0, 0);
    cut_judge(1, drops[1], 0, 0, 0);
    for (int dir = 0; dir < 2; dir++) begin
      string port = dir == 0 ? "A" : "B";
      $display("[%0d] %s line after the switch: %0d START words, %0d with an ACK", cycle, port,
               bd_model_cut_stat(dir, CUT_ACK_STARTS), bd_model_cut_stat(dir, CUT_ACK_BAD));
      check(bd_model_cut_stat(dir, CUT_ACK_STARTS) > 0, $sformatf("%s sent frames after the link returned", port));
      check(bd_model_cut_stat(dir, CUT_ACK_BAD) == 0,
            $sformatf("%s line: every START after the link returned with retry off has ACK valid and ACK zero (%0d do not)",
                      port, bd_model_cut_stat(dir, CUT_ACK_BAD)));
    end
  endtask

  // Retry off: B's receive domain is reset 16 times at random phases, so that A receives remote fault while its
  // client sends frames of 60 bytes back to back. Each client beat holds two whole frames, so tx_ready is high only
  // while no frame is open, and no frame taken may be dropped at the MAC input. A frame of 60 bytes can still span
  // two line beats, so the IDLE words can cut it on the line. B locks on one good marker, so that its remote fault
  // lasts about 60 to 120 cycles.
  task automatic test_held_remote();
    bit up;
    int took;
    longint drops[2];
    start_short(up);
    if (!up) return;
    regs_b.lane_cfg(2, 1);
    cut_start(0, drops);
    cut_frames(driver_a, 3000, 60, 60);
    cycles_a(300);
    for (int f = 0; f < HELD_FAULTS; f++) begin
      int length = 0;
      bit seen = 0;
      if (driver_a.pending() < 1500) cut_frames(driver_a, 1500, 60, 60);
      cycles_a($urandom_range(300, 20));

      // Reset B's receive domain, so that B sends remote fault until its lanes are aligned again
      garble(0, 1);
      garble(1, 1);
      #(period_a / 4.0);
      b_rx_n = 1'b0;
      cycles_a($urandom_range(20, 2));
      @(posedge clk_b);
      #(period_a / 4.0);
      b_rx_n = 1'b1;

      // Time the remote fault at A
      for (int i = 0; i < 3000 && !(seen && u_port_a.bd_cdc_remote_fault !== 1'b1); i++) begin
        @(posedge clk_a);
        if (u_port_a.bd_cdc_remote_fault === 1'b1) begin
          seen = 1;
          length++;
        end
      end
      check(seen, $sformatf("fault %0d: A receives remote fault", f));
      $display("[%0d] fault %0d: A received remote fault for %0d cycles, its client has handed over %0d frames", cycle,
               f, length, driver_a.frames_sent);
      wait_link(30000, up, took);
      check(up, $sformatf("fault %0d: link back up", f));
      if (!up) return;
      cycles_a(200);
      garble(0, 0);
      garble(1, 0);
    end
    run_traffic(200000);
    cut_judge(0, drops[0], 1, 1, 0);
    finish_both(1, 0);
  endtask

  // Link-fault tests by name; returns 0 for a name it does not know
  function automatic bit cut_test_known(input string name);
    case (name)
      "cut_relock", "cut_relock_retry", "cut_relock_retry_off", "held_remote": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_cut_test(input string name);
    case (name)
      "cut_relock": test_cut_relock();
      "cut_relock_retry": test_cut_relock_retry();
      "cut_relock_retry_off": test_cut_relock_retry_off();
      "held_remote": test_held_remote();
      default: check(0, {"known test name ", name});
    endcase
  endtask
