// Link drops of both lines in traffic

  localparam int DROP_ROUNDS = 12;
  localparam int SWITCH_ROUNDS = 3;
  localparam int DROP_RESTORE = 200;
  localparam int DROP_FAULT_LIMIT = 5000;
  localparam int DROP_HANG_LIMIT = 12000;
  localparam int SWITCH_OFF_CYCLES = 4000;
  localparam int SWITCH_DRAIN = 800;

  // Parts of the session bound, in cycles: the slot notice of a forced message, the TX and RX latency limits, the
  // remote fault hold after the partner's last FAULT word, one frame of 2,083 line bytes that the receive path can
  // hold ahead of the INIT, and one codeword for the model to see a word on the lanes
  localparam int SLOT_NOTICE = 12;
  localparam int TX_LATENCY_LIMIT = 24;
  localparam int RX_LATENCY_LIMIT = 56;
  localparam int REMOTE_HOLD = 8;
  localparam int LONGEST_FRAME_CYCLES = 18;
  localparam int CODEWORD_CYCLES = 6;

  // Counts of the model's link watch
  localparam int LINK_OPEN_AT_START = 0;
  localparam int LINK_OPEN_AT_INIT = 1;
  localparam int LINK_OPEN_AT_FINISH = 2;
  localparam int LINK_INITS = 3;
  localparam int LINK_INIT_ACKED = 4;
  localparam int LINK_MODE_STARTS = 5;
  localparam int LINK_MODE_ACK_BAD = 6;
  localparam int LINK_MODE_ABORTS = 7;
  localparam int LINK_MODE_PARTS = 8;
  localparam int LINK_MODE_CUT = 9;
  localparam int LINK_MODE_WHOLE = 10;
  localparam int LINK_MODE_RX_OK = 11;
  localparam int LINK_MODE_RX_MISSING = 12;
  localparam int LINK_MODE_RX_BAD = 13;
  localparam int LINK_MODE_RX_REPEAT = 14;

  import "DPI-C" function void bd_model_line_cut(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_link_watch(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_link_mode(
    input int dir,
    input int on,
    input longint mark
  );
  import "DPI-C" function void bd_model_link_rx_seg(
    input int dir,
    input int sop,
    input int eop,
    input int status,
    input int nbytes,
    input bit [127:0] data,
    input longint now
  );
  import "DPI-C" function void bd_model_link_finish(input int dir);
  import "DPI-C" function longint bd_model_link_stat(
    input int dir,
    input int which
  );

  // Client RX watch of both ports: frames open as the port's link falls, and RETRY ends while retry is off
  bit drop_watching = 0;
  bit drop_retry_en[2] = '{1, 1};
  bit drop_was_down[2] = '{0, 0};
  bit drop_rx_open[2] = '{0, 0};
  bit drop_open_at_fall[2] = '{0, 0};
  bit drop_a_rx_open = 0;
  bit drop_b_rx_open = 0;
  longint drop_port_cycle[2] = '{0, 0};
  longint drop_fall_cycle[2] = '{0, 0};
  int drop_fall_frames[2] = '{0, 0};
  int drop_fall_judged[2] = '{0, 0};
  int drop_fall_bad[2] = '{0, 0};
  int drop_retry_while_off[2] = '{0, 0};
  int drop_status[2][8];

  function automatic void drop_rx_step(input int port, input bit down, input bit valid, input logic [7:0] sop,
                                       input logic [7:0] eop, input logic [23:0] status);
    string name = port == 0 ? "A" : "B";
    drop_port_cycle[port]++;

    // Mark the frame open as the link falls
    if (down && !drop_was_down[port]) begin
      drop_fall_cycle[port] = drop_port_cycle[port];
      if (drop_rx_open[port]) drop_open_at_fall[port] = 1;
    end
    drop_was_down[port] = down;
    if (!valid) return;
    for (int s = 0; s < 8; s++) begin
      int code;
      if (sop[s]) begin
        drop_rx_open[port] = 1;
        drop_open_at_fall[port] = 0;
      end
      if (!eop[s] || !drop_rx_open[port]) continue;
      code = int'(status[3*s+:3]);
      drop_status[port][code]++;
      if (code == int'(BD_ST_RETRY) && !drop_retry_en[port]) begin
        drop_retry_while_off[port]++;
        $display("[%0d] %s delivers a frame with RETRY status while its CTRL.RETRY_EN is clear", cycle, name);
      end

      // Judge the end of a frame open at the fall unless it ends within the margin of the change
      if (drop_open_at_fall[port]) begin
        drop_fall_frames[port]++;
        if (drop_port_cycle[port] - drop_fall_cycle[port] > CUT_MARGIN) begin
          drop_fall_judged[port]++;
          if (code != int'(BD_ST_ERROR)) begin
            drop_fall_bad[port]++;
            $display("[%0d] %s: frame open as its link fell ends %0d cycles later with status %0d", cycle, name,
                     drop_port_cycle[port] - drop_fall_cycle[port], code);
          end
        end
      end
      drop_rx_open[port] = 0;
      drop_open_at_fall[port] = 0;
    end
  endfunction

  always @(posedge clk_a)
    if (drop_watching)
      drop_rx_step(0, u_port_a.bd_cdc_local_fault === 1'b1 || u_port_a.bd_cdc_remote_fault === 1'b1,
                   a_if.rx_valid, a_if.rx_sop, a_if.rx_eop, a_if.rx_status);

  always @(posedge clk_b)
    if (drop_watching)
      drop_rx_step(1, u_port_b.bd_cdc_local_fault === 1'b1 || u_port_b.bd_cdc_remote_fault === 1'b1,
                   b_if.rx_valid, b_if.rx_sop, b_if.rx_eop, b_if.rx_status);

  // Pass the frames that each client receives to the watches of its partner's line. These tests reset no core after
  // the watches start.
  always @(posedge clk_a)
    if (drop_watching && a_if.rx_valid)
      for (int s = 0; s < 8; s++) begin
        int n;
        if (a_if.rx_sop[s]) drop_a_rx_open = 1;
        if (!drop_a_rx_open) continue;
        n = a_if.rx_eop[s] ? 16 - int'(a_if.rx_empty[4*s+:4]) : 16;
        bd_model_cut_rx_seg(1, int'(a_if.rx_sop[s]), int'(a_if.rx_eop[s]), int'(a_if.rx_status[3*s+:3]), n,
                            a_if.rx_data[128*s+:128], now_fs(), CUT_MARGIN);
        bd_model_link_rx_seg(1, int'(a_if.rx_sop[s]), int'(a_if.rx_eop[s]), int'(a_if.rx_status[3*s+:3]), n,
                             a_if.rx_data[128*s+:128], now_fs());
        if (a_if.rx_eop[s]) drop_a_rx_open = 0;
      end

  always @(posedge clk_b)
    if (drop_watching && b_if.rx_valid)
      for (int s = 0; s < 8; s++) begin
        int n;
        if (b_if.rx_sop[s]) drop_b_rx_open = 1;
        if (!drop_b_rx_open) continue;
        n = b_if.rx_eop[s] ? 16 - int'(b_if.rx_empty[4*s+:4]) : 16;
        bd_model_link_rx_seg(0, int'(b_if.rx_sop[s]), int'(b_if.rx_eop[s]), int'(b_if.rx_status[3*s+:3]), n,
                             b_if.rx_data[128*s+:128], now_fs());
        if (b_if.rx_eop[s]) drop_b_rx_open = 0;
      end

  // Start the line watches of both ports and the client RX watches
  task automatic drop_start(output longint drops[2]);
    cut_start(1, drops);
    bd_model_link_watch(0, 1);
    bd_model_link_watch(1, 1);
    cut_rx_watching = 1;
    drop_watching = 1;
    foreach (drop_status[p, c]) drop_status[p][c] = 0;
  endtask

  function automatic bit port_down(input int port);
    if (port == 0) return u_port_a.bd_cdc_local_fault === 1'b1 || u_port_a.bd_cdc_remote_fault === 1'b1;
    return u_port_b.bd_cdc_local_fault === 1'b1 || u_port_b.bd_cdc_remote_fault === 1'b1;
  endfunction

  // Cut both lines until both ports show local fault
  task automatic drop_cut(input string what, output bit fell);
    longint start = cycle;
    garble(0, 1);
    garble(1, 1);
    bd_model_line_cut(0, 1);
    bd_model_line_cut(1, 1);
    u_chan_ab.cut = 1;
    u_chan_ba.cut = 1;
    fell = 0;
    while (!fell && cycle - start < DROP_FAULT_LIMIT) begin
      cycles_a(1);
      fell = u_port_a.bd_cdc_local_fault === 1'b1 && u_port_b.bd_cdc_local_fault === 1'b1;
    end
    $display("[%0d] %s: both lines cut, local fault at both ports after %0d cycles", cycle, what, cycle - start);
    check(fell, $sformatf("%s: both ports show local fault with both lines cut", what));
  endtask

  // Restore both lines and wait until neither port is down
  task automatic drop_restore(input string what, output bit up, output longint up_cycle);
    longint start = cycle;
    u_chan_ab.cut = 0;
    u_chan_ba.cut = 0;
    bd_model_line_cut(0, 0);
    bd_model_line_cut(1, 0);
    up = 0;
    while (!up && cycle - start < link_limit(4)) begin
      cycles_a(1);
      up = !port_down(0) && !port_down(1);
    end
    up_cycle = cycle;
    $display("[%0d] %s: lines restored, link %s at both ports after %0d cycles", cycle, what, up ? "up" : "DOWN",
             cycle - start);
    check(up, $sformatf("%s: link back up at both ports", what));
  endtask

  // Wait for the INIT_ACK of each sender's newest INIT, and judge the time from the link's return against the
  // bound: the next INIT copy leaves within LLR_NACK.RESEND, and then the INIT and the INIT_ACK each take the slot
  // notice and the TX path, the line and the receive path
  task automatic drop_sessions(input string what, input longint up_cycle, input longint inits0[2],
                               input longint acked0[2], output bit up);
    longint took[2] = '{-1, -1};
    int bound[2];
    for (int dir = 0; dir < 2; dir++)
      bound[dir] = RETRY_RESEND + 2 * (SLOT_NOTICE + TX_LATENCY_LIMIT) + RX_LATENCY_LIMIT + REMOTE_HOLD +
          LONGEST_FRAME_CYCLES + CODEWORD_CYCLES + (dir == 0 ? u_chan_ab.delay : u_chan_ba.delay) + 1;
    while ((took[0] < 0 || took[1] < 0) && cycle - up_cycle < DROP_HANG_LIMIT) begin
      cycles_a(1);
      for (int dir = 0; dir < 2; dir++)
        if (took[dir] < 0 && bd_model_link_stat(dir, LINK_INIT_ACKED) > acked0[dir]) took[dir] = cycle - up_cycle;
    end
    up = took[0] >= 0 && took[1] >= 0;
    for (int dir = 0; dir < 2; dir++) begin
      string sender = dir == 0 ? "A" : "B";
      string receiver = dir == 0 ? "B" : "A";
      longint inits = bd_model_link_stat(dir, LINK_INITS) - inits0[dir];
      if (took[dir] >= 0)
        $display("[%0d] %s: %s's session back %0d cycles after the link returned, %0d INITs sent since the lines returned",
                 cycle, what, sender, took[dir], inits);
      else
        $display("[%0d] %s: %s sent %0d INITs and %s no INIT_ACK in the %0d cycles since the link returned", cycle,
                 what, sender, inits, receiver, cycle - up_cycle);
      check(took[dir] >= 0 && took[dir] <= bound[dir],
            $sformatf("%s: %s's INIT answered by INIT_ACK within %0d cycles of the link's return (%0d)", what, sender,
                      bound[dir], took[dir]));
    end
  endtask

  // Both clients hand over and receive frames again
  task automatic drop_traffic(input string what);
    longint sent[2] = '{driver_a.frames_sent, driver_b.frames_sent};
    longint received[2] = '{monitor_a.frames, monitor_b.frames};
    longint start = cycle;
    int ready[2] = '{0, 0};
    bit moved = 0;
    while (!moved && cycle - start < 5000) begin
      cycles_a(1);
      ready[0] += int'(a_if.tx_ready);
      ready[1] += int'(b_if.tx_ready);
      moved = driver_a.frames_sent - sent[0] >= 10 && driver_b.frames_sent - sent[1] >= 10 &&
          monitor_a.frames - received[0] >= 10 && monitor_b.frames - received[1] >= 10;
    end
    $display("[%0d] %s: in %0d cycles A handed over %0d frames and received %0d, B handed over %0d and received %0d; tx_ready high in %0d and %0d cycles, %0d and %0d frames queued",
             cycle, what, cycle - start, driver_a.frames_sent - sent[0], monitor_a.frames - received[0],
             driver_b.frames_sent - sent[1], monitor_b.frames - received[1], ready[0], ready[1], driver_a.pending(),
             driver_b.pending());
    check(moved, $sformatf("%s: tx_ready back and frames flowing both ways", what));
  endtask

  // Keep both clients busy for a round
  task automatic drop_top_up(input int shortest, input int longest);
    if (driver_a.pending() < 1000) cut_frames(driver_a, 1000, shortest, longest);
    if (driver_b.pending() < 1000) cut_frames(driver_b, 1000, shortest, longest);
  endtask

  // Every START on a line ends with TERM, ERROR, ABORT or FAULT words before the next START or INIT
  task automatic drop_judge_line(input int dir);
    string port = dir == 0 ? "A" : "B";
    longint outside;
    bd_model_cut_finish(dir, CUT_MARGIN, 0);
    bd_model_link_finish(dir);
    outside = bd_model_cut_stat(dir, CUT_OUT_DATA) + bd_model_cut_stat(dir, CUT_OUT_TERM) +
        bd_model_cut_stat(dir, CUT_OUT_ERROR) + bd_model_cut_stat(dir, CUT_OUT_ABORT);
    $display("[%0d] %s line: %0d link falls, %0d whole frames; frames without an end before the next START %0d, before an INIT %0d, at the end of the run %0d",
             cycle, port, bd_model_cut_stat(dir, CUT_WINDOWS_SEEN), bd_model_cut_stat(dir, CUT_WHOLE_FRAMES),
             bd_model_link_stat(dir, LINK_OPEN_AT_START), bd_model_link_stat(dir, LINK_OPEN_AT_INIT),
             bd_model_link_stat(dir, LINK_OPEN_AT_FINISH));
    check(bd_model_cut_stat(dir, CUT_WINDOWS_SEEN) > 0, $sformatf("%s's link went down", port));
    check(bd_model_link_stat(dir, LINK_OPEN_AT_START) == 0 && bd_model_link_stat(dir, LINK_OPEN_AT_INIT) == 0 &&
              bd_model_link_stat(dir, LINK_OPEN_AT_FINISH) == 0,
          $sformatf("%s line: every START ended by TERM, ERROR, ABORT or FAULT words before the next START or INIT (%0d before a START, %0d before an INIT, %0d never)",
                    port, bd_model_link_stat(dir, LINK_OPEN_AT_START), bd_model_link_stat(dir, LINK_OPEN_AT_INIT),
                    bd_model_link_stat(dir, LINK_OPEN_AT_FINISH)));
    check(outside == 0, $sformatf("%s line: no data, TERM, ERROR or ABORT word outside a frame (%0d)", port, outside));
    check(bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK) == 0,
          $sformatf("%s to its partner: no frame delivered OK that was never whole on the line (%0d)", port,
                    bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK)));
  endtask

  // Frames open on a client RX bus as its port's link fell end with status 5
  task automatic drop_judge_rx();
    for (int port = 0; port < 2; port++) begin
      string name = port == 0 ? "A" : "B";
      $display("[%0d] %s client RX: statuses OK %0d, FCS %0d, length %0d, poisoned %0d, RETRY %0d, error %0d; %0d frames open as the link fell, %0d judged",
               cycle, name, drop_status[port][0], drop_status[port][1], drop_status[port][2], drop_status[port][3],
               drop_status[port][4], drop_status[port][5], drop_fall_frames[port], drop_fall_judged[port]);
      check(drop_fall_bad[port] == 0,
            $sformatf("%s: every frame open on the client RX bus as the link fell ends with status 5 (%0d do not)", name,
                      drop_fall_bad[port]));
      check(drop_retry_while_off[port] == 0,
            $sformatf("%s: no RETRY status while CTRL.RETRY_EN is clear (%0d)", name, drop_retry_while_off[port]));
    end
  endtask

  // One cut of both lines in traffic with retry on. Returns with up clear when a session did not come back.
  task automatic drop_round(input int round, input int round_seed, output bit up);
    bit fell;
    longint up_cycle;
    longint inits0[2];
    longint acked0[2];
    string what = $sformatf("round %0d (seed %0d)", round, round_seed);
    int delay_ab = $urandom_range(90);
    int delay_ba = $urandom_range(90);
    cycles_a($urandom_range(3000, 200));
    $display("[%0d] %s: A's client has handed over %0d frames, B's %0d", cycle, what, driver_a.frames_sent,
             driver_b.frames_sent);
    drop_cut(what, fell);

    // Give the lines new lengths while they carry nothing, so that the two ports realign at other phases
    u_chan_ab.set_delay(delay_ab);
    u_chan_ba.set_delay(delay_ba);
    $display("[%0d] %s: line delay %0d cycles A to B, %0d B to A", cycle, what, delay_ab, delay_ba);
    cycles_a(DROP_RESTORE);
    for (int dir = 0; dir < 2; dir++) begin
      inits0[dir] = bd_model_link_stat(dir, LINK_INITS);
      acked0[dir] = bd_model_link_stat(dir, LINK_INIT_ACKED);
    end
    drop_restore(what, up, up_cycle);
    if (!up) return;
    drop_sessions(what, up_cycle, inits0, acked0, up);
    if (!up) return;
    drop_traffic(what);
    cycles_a(int'(16 * 5.44) + 400);
    garble(0, 0);
    garble(1, 0);
  endtask

  // Retry on, credits off, N = 16, frames of 60 to 2,059 bytes back to back both ways. Both lines are cut until both
  // ports show local fault and restored 200 cycles later, at a new cut point and seed in every round.
  task automatic test_drop_both_retry();
    bit up;
    int buffers[8];
    int hung = 0;
    longint drops[2];
    watchdog_limit = 600000;
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 4, buffers, up);
    if (!up) return;
    drop_start(drops);
    cut_frames(driver_a, 400, 60, 2059);
    cut_frames(driver_b, 400, 60, 2059);
    cycles_a(300);
    for (int round = 1; round <= DROP_ROUNDS; round++) begin
      int round_seed = 100 * seed + round;
      void'($urandom(round_seed));
      drop_top_up(60, 2059);
      drop_round(round, round_seed, up);
      if (!up) hung++;
    end
    $display("[%0d] %0d of %0d rounds left a session down", cycle, hung, DROP_ROUNDS);
    check(hung == 0, $sformatf("the sessions came back after every drop (%0d of %0d rounds did not)", hung,
                               DROP_ROUNDS));

    // Let both clients finish, then judge the lines and the delivery
    run_traffic(30000);
    settle(3 * RETRY_TIMEOUT);
    drop_judge_line(0);
    drop_judge_line(1);
    drop_judge_rx();
    finish_retry(1, 1, 0);
    for (int dir = 0; dir < 2; dir++) begin
      string name = dir == 0 ? "A to B" : "B to A";
      $display("[%0d] %s: %0d client frames discarded at the drops, %0d not delivered at the end", cycle, name,
               bd_model_stat(dir, STAT_SKIPPED_AT_DROP), bd_model_stat(dir, STAT_CLIENT_MISSING));
      check(bd_model_stat(dir, STAT_CLIENT_MISSING) == 0,
            $sformatf("%s: every client frame after the last drop delivered (%0d missing)", name,
                      bd_model_stat(dir, STAT_CLIENT_MISSING)));
    end
  endtask

  // Switch CTRL.RETRY_EN at both ports while both lines are cut, and tell the model and the watches
  task automatic switch_retry(input bit on);
    if (on) begin
      drop_retry_en[0] = 1;
      drop_retry_en[1] = 1;
    end
    fork
      regs_a.ctrl_bit(BD_CTRL_RETRY_EN_LSB, on);
      regs_b.ctrl_bit(BD_CTRL_RETRY_EN_LSB, on);
    join
    bd_model_retry(0, int'(on));
    bd_model_retry(1, int'(on));
    if (!on) begin
      drop_retry_en[0] = 0;
      drop_retry_en[1] = 0;
    end
    $display("[%0d] CTRL.RETRY_EN %s at both ports while the link is down", cycle, on ? "set" : "cleared");
  endtask

  // One round of retry switched off in a drop with traffic both ways, then back on in a drop on a quiet line
  task automatic switch_round(input int round, input int round_seed, output bit up);
    bit fell;
    longint up_cycle;
    longint fell_cycle;
    longint inits0[2];
    longint acked0[2];
    longint sent[2];
    string what = $sformatf("round %0d (seed %0d)", round, round_seed);

    // Cut both lines in traffic and clear CTRL.RETRY_EN while they are cut
    cycles_a($urandom_range(3000, 200));
    $display("[%0d] %s: A's client has handed over %0d frames, B's %0d", cycle, what, driver_a.frames_sent,
             driver_b.frames_sent);
    drop_cut(what, fell);
    fell_cycle = cycle;
    switch_retry(0);
    bd_model_link_mode(0, 1, now_fs());
    bd_model_link_mode(1, 1, now_fs());
    if (cycle - fell_cycle < DROP_RESTORE) cycles_a(int'(DROP_RESTORE - (cycle - fell_cycle)));
    drop_restore(what, up, up_cycle);
    if (!up) return;

    // Run with retry off
    sent[0] = driver_a.frames_sent;
    sent[1] = driver_b.frames_sent;
    cycles_a(int'(16 * 5.44) + 400);
    garble(0, 0);
    garble(1, 0);
    cycles_a(SWITCH_OFF_CYCLES);
    $display("[%0d] %s: with retry off A's client handed over %0d frames and B's %0d", cycle, what,
             driver_a.frames_sent - sent[0], driver_b.frames_sent - sent[1]);
    check(driver_a.frames_sent > sent[0] && driver_b.frames_sent > sent[1],
          $sformatf("%s: frames flow both ways with retry off", what));
    bd_model_link_mode(0, 0, now_fs());
    bd_model_link_mode(1, 0, now_fs());

    // Stop both clients, let the lines drain, and set CTRL.RETRY_EN again in a drop on a quiet line
    driver_a.idle_percent = 100;
    driver_b.idle_percent = 100;
    cycles_a(SWITCH_DRAIN);
    drop_cut({what, ", quiet"}, fell);
    switch_retry(1);
    cycles_a(DROP_RESTORE);
    for (int dir = 0; dir < 2; dir++) begin
      inits0[dir] = bd_model_link_stat(dir, LINK_INITS);
      acked0[dir] = bd_model_link_stat(dir, LINK_INIT_ACKED);
    end
    drop_restore({what, ", quiet"}, up, up_cycle);
    if (!up) return;
    drop_sessions({what, ", quiet"}, up_cycle, inits0, acked0, up);
    if (!up) return;
    driver_a.idle_percent = 0;
    driver_b.idle_percent = 0;
    drop_traffic({what, ", retry on again"});
    cycles_a(int'(16 * 5.44) + 400);
    garble(0, 0);
    garble(1, 0);
  endtask

  // Retry on, frames of 60 to 1,560 bytes both ways. Both lines are cut until both ports show local fault, and
  // CTRL.RETRY_EN is cleared at both ports before the lines return. Each round then sets it again across a drop on a
  // quiet line, so that the next round starts from retry on.
  task automatic test_retry_off_down();
    bit up;
    int buffers[8];
    longint drops[2];
    watchdog_limit = 600000;
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 4, buffers, up);
    if (!up) return;
    drop_start(drops);
    cut_frames(driver_a, 400, 60, 1560);
    cut_frames(driver_b, 400, 60, 1560);
    cycles_a(300);
    for (int round = 1; round <= SWITCH_ROUNDS; round++) begin
      int round_seed = 100 * seed + round;
      void'($urandom(round_seed));
      drop_top_up(60, 1560);
      switch_round(round, round_seed, up);
      if (!up) break;
    end
    check(up, "every round ran to its end");
    run_traffic(30000);

    // Judge both lines after every return with retry off, and the delivery of their frames
    for (int dir = 0; dir < 2; dir++) begin
      string port = dir == 0 ? "A" : "B";
      string partner = dir == 0 ? "B" : "A";
      bd_model_cut_finish(dir, CUT_MARGIN, 0);
      bd_model_link_finish(dir);
      $display("[%0d] %s line with retry off: %0d START words, %0d with an ACK, %0d ABORT words, %0d parts of frames taken before the switch, %0d other frames not whole, %0d whole",
               cycle, port, bd_model_link_stat(dir, LINK_MODE_STARTS), bd_model_link_stat(dir, LINK_MODE_ACK_BAD),
               bd_model_link_stat(dir, LINK_MODE_ABORTS), bd_model_link_stat(dir, LINK_MODE_PARTS),
               bd_model_link_stat(dir, LINK_MODE_CUT), bd_model_link_stat(dir, LINK_MODE_WHOLE));
      $display("[%0d] %s's whole frames with retry off at %s's client: %0d delivered OK, %0d never, %0d more than once, %0d with a bad status",
               cycle, port, partner, bd_model_link_stat(dir, LINK_MODE_RX_OK),
               bd_model_link_stat(dir, LINK_MODE_RX_MISSING), bd_model_link_stat(dir, LINK_MODE_RX_REPEAT),
               bd_model_link_stat(dir, LINK_MODE_RX_BAD));
      check(bd_model_link_stat(dir, LINK_MODE_STARTS) > 0, $sformatf("%s sent frames after the link returned", port));
      check(bd_model_link_stat(dir, LINK_MODE_ACK_BAD) == 0,
            $sformatf("%s line: every START with retry off has ACK valid and ACK zero (%0d do not)", port,
                      bd_model_link_stat(dir, LINK_MODE_ACK_BAD)));
      check(bd_model_link_stat(dir, LINK_MODE_ABORTS) == 0,
            $sformatf("%s line: no ABORT word with retry off (%0d)", port, bd_model_link_stat(dir, LINK_MODE_ABORTS)));
      check(bd_model_link_stat(dir, LINK_MODE_PARTS) == 0 && bd_model_cut_stat(dir, CUT_UNKNOWN) == 0,
            $sformatf("%s line: no part of a frame of the retry session after the link returned (%0d parts, %0d unknown)",
                      port, bd_model_link_stat(dir, LINK_MODE_PARTS), bd_model_cut_stat(dir, CUT_UNKNOWN)));
      check(bd_model_link_stat(dir, LINK_MODE_WHOLE) > 0 && bd_model_link_stat(dir, LINK_MODE_RX_MISSING) == 0 &&
                bd_model_link_stat(dir, LINK_MODE_RX_REPEAT) == 0 && bd_model_link_stat(dir, LINK_MODE_RX_BAD) == 0,
            $sformatf("%s to %s: every frame sent whole with retry off delivered once, whole and OK", port, partner));
      check(bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK) == 0,
            $sformatf("%s to %s: no frame delivered OK that was never whole on the line (%0d)", port, partner,
                      bd_model_cut_stat(dir, CUT_RX_UNKNOWN_OK)));
    end
    drop_judge_rx();
  endtask

  // Link drop tests of both lines by name; returns 0 for a name it does not know
  function automatic bit link_test_known(input string name);
    case (name)
      "drop_both_retry", "retry_off_down": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_link_test(input string name);
    case (name)
      "drop_both_retry": test_drop_both_retry();
      "retry_off_down": test_retry_off_down();
      default: check(0, {"known test name ", name});
    endcase
  endtask
