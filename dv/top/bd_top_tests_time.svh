// Time counter tests

  // Read TIME_NOW of one port and compare it with the counter model at the read's sample cycle
  task automatic check_time_now(input int port, input string when);
    bd_top_regs regs = port == 0 ? regs_a : regs_b;
    bd_top_time model = port == 0 ? time_a : time_b;
    string name = port == 0 ? "A" : "B";
    logic [31:0] word0, word1, word2;
    regs.apb.read(BD_REG_TIME_NOW0, word0);
    regs.apb.read(BD_REG_TIME_NOW1, word1);
    regs.apb.read(BD_REG_TIME_NOW2, word2);
    check({word2, word1, word0} == {16'd0, model.snapshot},
          $sformatf("%s TIME_NOW %s: read %04h_%08h_%08h, model %020h", name, when, word2, word1, word0,
                    model.snapshot));
  endtask

  task automatic time_incr(input int port, input logic [31:0] value, input string what);
    bd_top_regs regs = port == 0 ? regs_a : regs_b;
    $display("[%0d] %s TIME_INCR = 0x%08h (%s)", cycle, port == 0 ? "A" : "B", value, what);
    regs.apb.write(BD_REG_TIME_INCR, value);
  endtask

  task automatic time_load(input int port, input logic [79:0] value);
    bd_top_regs regs = port == 0 ? regs_a : regs_b;
    $display("[%0d] %s time counter load 0x%020h", cycle, port == 0 ? "A" : "B", value);
    regs.apb.write(BD_REG_TIME_LOAD0, value[31:0]);
    regs.apb.write(BD_REG_TIME_LOAD1, value[63:32]);
    regs.apb.write(BD_REG_TIME_LOAD2, 32'(value[79:64]));
    regs.apb.write(BD_REG_TIME_CMD, 32'(1) << BD_TIME_CMD_LOAD_LSB);
  endtask

  // TIME_INCR changed five times and the counter loaded once on each port while frames flow both ways, every frame
  // stamped. TX stamps and RX stamps must equal the counter model exactly, except an RX stamp given from cycle t+8
  // of a write in cycle t for a frame that arrived in or before cycle t. The specification gives such a stamp no
  // value, so it is only held to differ from the exact one by k times the change of increment, with |k| at most the
  // cycles from arrival to the stamp, which covers any mix of the old and new increment over that path. An RX stamp
  // given after a load in cycle t, for a frame that arrived in or before cycle t, may instead be counted back from the
  // loaded value, so it must be exact or larger by the step of the load. The RX arrival cycle is the core cycle that holds the RX
  // clock edge putting the header symbol's lane word on lane_rx. On both sides the first bit of that symbol decides,
  // so a header symbol split across two lane words is stamped by the word that holds its first bit.
  task automatic test_timestamps_incr();
    bit up;
    int steps = 12;
    int port[12];
    int load[12];
    logic [31:0] value[12];
    string what[12];
    logic [31:0] small_value = 32'($urandom_range(1, 255));
    logic [31:0] large_value = 32'hFFFF_0000 | 32'($urandom_range(0, 16'hFFFF));
    logic [31:0] odd_value = 32'($urandom_range(32'h1_0000, 32'h7_FFFF)) | 32'd1;
    logic [31:0] odd_value2 = 32'($urandom_range(32'h100, 32'hFFFF)) | 32'd1;
    logic [79:0] load_value[2];
    longint start;
    start_short(up);
    if (!up) return;
    bd_model_time_check(1);
    check_time_now(0, "before any change");
    check_time_now(1, "before any change");

    // Alternate the ports, so that the steps of one port are twice the gap apart
    port = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
    load = '{0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0};
    value = '{small_value, odd_value, large_value, small_value, odd_value, 0, 0, large_value,
              BD_REG_TIME_INCR_RESET, BD_REG_TIME_INCR_RESET, odd_value2, odd_value2};
    what = '{"small", "odd", "large", "small", "odd", "", "", "large", "reset value", "reset value", "odd", "odd"};
    for (int p = 0; p < 2; p++) load_value[p] = {16'($urandom()), 32'($urandom()), 32'($urandom())};

    // Stamp every frame both ways
    void'(driver_a.add_pcap({CASES, "/mixed.pcap"}, 4, 7));
    void'(driver_b.add_pcap({CASES, "/mixed.pcap"}, 4, 7));
    foreach (driver_a.frames[i]) begin
      driver_a.frames[i].ts_req = 1;
      driver_a.frames[i].tag = i;
    end
    foreach (driver_b.frames[i]) begin
      driver_b.frames[i].ts_req = 1;
      driver_b.frames[i].tag = i;
    end
    driver_a.idle_percent = 30;
    driver_b.idle_percent = 30;

    // Change the counters in mid-traffic
    start = cycle;
    for (int s = 0; s < steps; s++) begin
      cycles_a($urandom_range(500, 650));
      check(driver_a.pending() > 0 && driver_b.pending() > 0,
            $sformatf("frames still queued both ways at step %0d", s));
      if (load[s]) begin
        time_load(port[s], load_value[port[s]]);
        check_time_now(port[s], "after the load");
      end else begin
        time_incr(port[s], value[s], what[s]);
      end
    end

    // Drain and read both counters once more
    while ((driver_a.pending() > 0 || driver_b.pending() > 0) && cycle - start < 60000) cycles_a(100);
    check(driver_a.pending() == 0 && driver_b.pending() == 0,
          $sformatf("clients sent all frames (A %0d left, B %0d left)", driver_a.pending(), driver_b.pending()));
    cycles_a(400);
    check_time_now(0, "at the end");
    check_time_now(1, "at the end");
    finish_both(1, 1);

    // Compare the stamps of both directions
    for (int dir = 0; dir < 2; dir++) begin
      string name = dir == 0 ? "A to B" : "B to A";
      longint frames = bd_model_stat(dir, STAT_CLIENT_FRAMES);
      $display("[%0d] %s: %0d TX stamps (%0d within %0d cycles after a change), %0d RX stamps (%0d given within 8 cycles of a write, %0d arrived after a write and given within 200 cycles of it, %0d across a load, %0d of them larger by its step, %0d across a write with k from %0d to %0d)",
               cycle, name, bd_model_stat(dir, STAT_TIME_TX_COUNT), bd_model_stat(dir, STAT_TIME_TX_NEAR), 64,
               bd_model_stat(dir, STAT_TIME_RX_COUNT), bd_model_stat(dir, STAT_TIME_RX_EARLY),
               bd_model_stat(dir, STAT_TIME_RX_NEAR), bd_model_stat(dir, STAT_TIME_RX_LOAD),
               bd_model_stat(dir, STAT_TIME_RX_LOAD_STEP), bd_model_stat(dir, STAT_TIME_RX_STRADDLE), bd_model_stat(dir, STAT_TIME_K_MIN),
               bd_model_stat(dir, STAT_TIME_K_MAX));
      check(bd_model_stat(dir, STAT_TIME_EVENTS) == 6,
            $sformatf("%s: sending port's model took 5 writes and 1 load (%0d)", name,
                      bd_model_stat(dir, STAT_TIME_EVENTS)));
      check(bd_model_stat(dir, STAT_TIME_TX_COUNT) * 2 >= frames,
            $sformatf("%s: TX stamps for at least half of %0d frames", name, frames));
      check(bd_model_stat(dir, STAT_TIME_RX_COUNT) * 2 >= frames,
            $sformatf("%s: RX stamps for at least half of %0d frames", name, frames));
      check(bd_model_stat(dir, STAT_TIME_UNMAPPED) == 0,
            $sformatf("%s: every stamp's cycle found in the counter model (%0d not)", name,
                      bd_model_stat(dir, STAT_TIME_UNMAPPED)));
      check(bd_model_stat(dir, STAT_TIME_TX_NEAR) > 0, $sformatf("%s: TX stamps right after a change", name));
      check(bd_model_stat(dir, STAT_TIME_RX_NEAR) > 0, $sformatf("%s: exact RX stamps right after a write", name));
      check(bd_model_stat(dir, STAT_TIME_RX_STRADDLE) > 0, $sformatf("%s: RX stamps across a write", name));
      check(bd_model_stat(dir, STAT_TIME_TX_BAD) == 0,
            $sformatf("%s: every TX stamp equals the counter of its departure cycle (%0d differ)", name,
                      bd_model_stat(dir, STAT_TIME_TX_BAD)));
      check(bd_model_stat(dir, STAT_TIME_RX_BAD) == 0,
            $sformatf("%s: every RX stamp outside the write and load exceptions equals the counter of its arrival cycle (%0d differ, %0d of them across a load)",
                      name, bd_model_stat(dir, STAT_TIME_RX_BAD), bd_model_stat(dir, STAT_TIME_RX_LOAD_BAD)));
      check(bd_model_stat(dir, STAT_TIME_RX_STRADDLE_BAD) == 0,
            $sformatf("%s: RX stamps across a write off by k changes of increment, |k| within their path (%0d not)",
                      name, bd_model_stat(dir, STAT_TIME_RX_STRADDLE_BAD)));
    end
  endtask

  // RX stamps at any lane phase
  import "DPI-C" function longint bd_model_rx_phase(
    input int dir,
    input int kind,
    input int lane
  );
  import "DPI-C" function void bd_model_rx_phase_clear(input int dir);
  import "DPI-C" function longint bd_model_share_start(
    input int dir,
    input int lane,
    input int at_rx
  );

  localparam int PHASE_PERIOD_LOG2 = 4;
  localparam int PHASE_CHECKED = 0;
  localparam int PHASE_WRONG = 1;
  localparam int PHASE_SPLIT = 2;
  localparam int PHASE_SPLIT_WRONG = 3;

  function automatic string lane_list(input int value[8]);
    string text = $sformatf("%0d", value[0]);
    for (int l = 1; l < 8; l++) text = $sformatf("%s %0d", text, value[l]);
    return text;
  endfunction

  // Bit offsets that line up the codeword shares of every lane of A at B's receiver
  function automatic void in_phase_offsets(output int offset[8]);
    int start[8];
    int latest = 0;
    for (int l = 0; l < 8; l++) begin
      start[l] = int'(bd_model_share_start(0, l, 0));
      if (start[l] > latest) latest = start[l];
    end
    for (int l = 0; l < 8; l++) offset[l] = latest - start[l];
    $display("[%0d] A's lanes start their codeword shares at bits %s from lane 0, offsets %s bring them in phase",
             cycle, lane_list(start), lane_list(offset));
  endfunction

  function automatic void show_phase(input string what);
    int start[8];
    for (int l = 0; l < 8; l++) start[l] = int'(bd_model_share_start(0, l, 1));
    $display("[%0d] %s: at B's receiver the lanes start their codeword shares at bits %s from lane 0", cycle, what,
             lane_list(start));
  endfunction

  // Spoil A's markers until B has lost every lane, change the channel, and relock without a reset. The line stays
  // idle meanwhile, so no frame is cut by the drop.
  task automatic phase_relock(input string what, input int skew[8], input int offset[8], input int perm[8],
                              input bit retry, output bit up);
    bit lost;
    int took;
    int period_cycles = int'(real'(1 << PHASE_PERIOD_LOG2) * 5.44);
    longint acks_ab = bd_model_stat(0, STAT_INIT_ACKS);
    longint acks_ba = bd_model_stat(1, STAT_INIT_ACKS);
    $display("[%0d] %s: relock with skew %s, offset %s, lane map %s", cycle, what, lane_list(skew), lane_list(offset),
             lane_list(perm));
    // Drop the link and change the lanes while it is down
    garble(0, 1);
    garble(1, 1);
    u_chan_ab.spoil_markers(1 << PHASE_PERIOD_LOG2);
    wait_lock_lost(20 * period_cycles, lost);
    check(lost, $sformatf("%s: every lane of B lost lock", what));
    u_chan_ab.configure(skew, offset, perm);
    u_chan_ab.spoil_markers(0);
    // Wait for lock, the seeding marker and the sessions
    wait_link(20000, up, took);
    check(up, $sformatf("%s: link back up", what));
    if (!up) return;
    cycles_a(period_cycles + 400);
    if (retry) begin
      wait_new_sessions(acks_ab, acks_ba, 5000, up);
      check(up, $sformatf("%s: new retry sessions both ways", what));
    end
    garble(0, 0);
    garble(1, 0);
  endtask

  // Frames of 64 to 200 bytes on the line, of random length and class, every one stamped both ways
  function automatic void phase_frames(input int count);
    for (int i = 0; i < count; i++) begin
      bd_top_frame f = random_frame($urandom_range(60, 196), $urandom_range(7), 0);
      f.ts_req = 1;
      f.tag = driver_a.frames.size();
      driver_a.add(f);
    end
  endfunction

  // Send frames from A to B and hold every RX stamp to the cycle in which the lane word with the first bit of its
  // header symbol arrived at B, later by that lane's skew in whole cycles. Where the lanes are in phase, split header
  // symbols must be seen on both groups of lanes.
  task automatic phase_run(input string what, input int count, input bit in_phase, input bit retry);
    longint ok0 = bd_model_stat(0, STAT_RX_OK);
    longint stamps0 = monitor_b.stamps;
    longint frames0 = monitor_b.frames;
    longint ok, checked, wrong, split_low, split_high, split_wrong;
    int lanes_seen;
    // Send the frames and let every one arrive
    show_phase(what);
    bd_model_rx_phase_clear(0);
    phase_frames(count);
    run_traffic(80000);
    if (retry) settle(3 * RETRY_TIMEOUT);

    // Tally by the lane of the header symbol
    for (int l = 0; l < 8; l++)
      $display("[%0d] %s: lane %0d, %0d stamps, %0d of them on a header symbol split over two lane words, %0d wrong (%0d split)",
               cycle, what, l, bd_model_rx_phase(0, PHASE_CHECKED, l), bd_model_rx_phase(0, PHASE_SPLIT, l),
               bd_model_rx_phase(0, PHASE_WRONG, l), bd_model_rx_phase(0, PHASE_SPLIT_WRONG, l));
    // Check that every stamp was checked and that the split symbols were reached
    ok = bd_model_stat(0, STAT_RX_OK) - ok0;
    checked = bd_model_rx_phase(0, PHASE_CHECKED, -1);
    wrong = bd_model_rx_phase(0, PHASE_WRONG, -1);
    split_wrong = bd_model_rx_phase(0, PHASE_SPLIT_WRONG, -1);
    split_low = 0;
    split_high = 0;
    for (int l = 0; l < 4; l++) begin
      split_low += bd_model_rx_phase(0, PHASE_SPLIT, l);
      split_high += bd_model_rx_phase(0, PHASE_SPLIT, l + 4);
    end
    lanes_seen = 0;
    for (int l = 0; l < 8; l++) lanes_seen += int'(bd_model_rx_phase(0, PHASE_CHECKED, l) > 0);
    check(ok >= longint'(count), $sformatf("%s: %0d frames delivered OK of %0d sent", what, ok, count));
    if (!retry)
      check(monitor_b.stamps - stamps0 == monitor_b.frames - frames0,
            $sformatf("%s: an RX stamp with every frame (%0d stamps, %0d frames)", what, monitor_b.stamps - stamps0,
                      monitor_b.frames - frames0));
    check(checked == ok, $sformatf("%s: every frame delivered OK had its RX stamp checked (%0d of %0d)", what,
                                   checked, ok));
    check(lanes_seen == 8, $sformatf("%s: stamps checked on header symbols of every lane (%0d lanes)", what,
                                     lanes_seen));
    check(split_high > 0, $sformatf("%s: header symbols on lanes 4 to 7 split over two words (%0d)", what,
                                    split_high));
    if (in_phase)
      check(split_low > 0, $sformatf("%s: header symbols on lanes 0 to 3 split over two words (%0d)", what,
                                     split_low));
    check(wrong == 0,
          $sformatf("%s: every RX stamp equals the counter of the cycle in which the first bit of the header symbol arrived, plus its lane's skew in whole cycles (%0d of %0d differ, %0d of %0d split symbols)",
                    what, wrong, checked, split_wrong, split_low + split_high));
  endtask

  // Bring the link up with A's lanes in phase at B's receiver. The model finds A's codeword shares on A's own lanes
  // while the A to B line is dark, and the channel then moves each lane by the bits that line them up.
  task automatic phase_start(input bit retry, output int offset[8], output bit up);
    int took;
    int buffers[8];
    int skew[8] = '{default: 0};
    int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    void'(equal_buffers(128, buffers));
    // Program both ports with the lanes dark
    bd_model_retry(0, retry);
    bd_model_retry(1, retry);
    u_chan_ab.cut = 1;
    u_chan_ba.cut = 1;
    reset_all();
    regs_a.lane_cfg(PHASE_PERIOD_LOG2, 2, 2);
    regs_b.lane_cfg(PHASE_PERIOD_LOG2, 2, 2);
    if (retry)
      fork
        retry_regs(regs_a, 1, 0, buffers);
        retry_regs(regs_b, 1, 0, buffers);
      join
    // Line up A's lanes and let them through
    for (int i = 0; i < 100 && bd_model_stat(0, STAT_SYNCED) == 0; i++) cycles_a(20);
    check(bd_model_stat(0, STAT_SYNCED) != 0, "model found the codeword boundary on A's lanes");
    in_phase_offsets(offset);
    u_chan_ab.configure(skew, offset, perm);
    u_chan_ab.cut = 0;
    u_chan_ba.cut = 0;
    wait_link(20000, up, took);
    check(up, "link up on both ports");
    if (!up) return;
    cycles_a(int'(real'(1 << PHASE_PERIOD_LOG2) * 5.44) + 100);
    if (retry) wait_session(5000, up);
  endtask

  // RX stamps with the eight lanes of A in phase at B's receiver, then after a relock, with skew in whole cycles, with
  // lanes 0 to 3 five bits behind lanes 4 to 7, with the lanes as A sends them, with leads either side of half a
  // cycle, and at random skew, bit offsets and lane order
  task automatic test_timestamps_phase();
    bit up;
    int offset[8], other[8], skew[8], seen[8];
    int leads[2][8];
    int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int straight[8] = '{default: 0};
    phase_start(0, offset, up);
    if (!up) return;
    bd_model_time_check(1);

    phase_run("in phase", 1200, 1, 0);

    // Relock with the same phases
    phase_relock("in phase after a relock", straight, offset, perm, 0, up);
    if (!up) return;
    phase_run("in phase after a relock", 600, 1, 0);

    // Skew the lanes by whole cycles only
    foreach (skew[l]) skew[l] = $urandom_range(30);
    skew[$urandom_range(7)] = 0;
    phase_relock("in phase with skew", skew, offset, perm, 0, up);
    if (!up) return;
    phase_run("in phase with skew", 600, 1, 0);

    // Turn the sender's striping around, then leave it as sent
    foreach (other[l]) other[l] = offset[l] + (l < 4 ? 5 : 0);
    phase_relock("lanes 0 to 3 five bits behind", straight, other, perm, 0, up);
    if (!up) return;
    phase_run("lanes 0 to 3 five bits behind", 600, 0, 0);

    phase_relock("lanes as sent", straight, straight, perm, 0, up);
    if (!up) return;
    phase_run("lanes as sent", 600, 0, 0);

    // Lead lanes by 62 and 63 bits and by 187 and 188 bits, either side of the rounding to whole cycles
    leads[0] = '{0, 62, 63, 187, 188, 62, 63, 187};
    leads[1] = '{188, 62, 63, 187, 0, 62, 63, 187};
    for (int round = 0; round < 2; round++) begin
      string what = $sformatf("leads of %s bits", lane_list(leads[round]));
      int latest = round == 0 ? 0 : 4;
      foreach (other[l]) other[l] = offset[l] + 188 - leads[round][l];
      phase_relock(what, straight, other, perm, 0, up);
      if (!up) return;
      foreach (seen[l])
        seen[l] = int'(bd_model_share_start(0, latest, 1) - bd_model_share_start(0, l, 1));
      check(seen == leads[round], $sformatf("%s: codeword shares at B lead the latest lane by %s bits", what,
                                            lane_list(seen)));
      phase_run(what, 400, 0, 0);
    end

    // Draw skew, bit offsets and lane order
    for (int round = 0; round < 2; round++) begin
      string what = $sformatf("random phase %0d", round);
      foreach (skew[l]) begin
        skew[l] = $urandom_range(30);
        other[l] = $urandom_range(124);
      end
      skew[$urandom_range(7)] = 0;
      perm.shuffle();
      phase_relock(what, skew, other, perm, 0, up);
      if (!up) return;
      phase_run(what, 600, 0, 0);
    end
    finish_both(1, 0);
  endtask

  // The same with retry on and one codeword in 47 lost, so that replayed copies are stamped too
  task automatic test_timestamps_phase_retry();
    bit up;
    int offset[8], other[8], skew[8];
    int perm[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    phase_start(1, offset, up);
    if (!up) return;
    bd_model_time_check(1);

    bd_model_damage(0, DMG_RANDOM, 16, 24, 47, 0);
    phase_run("retry, in phase", 1200, 1, 1);
    no_damage();

    // Relock at a random phase and start new sessions
    foreach (skew[l]) begin
      skew[l] = $urandom_range(30);
      other[l] = $urandom_range(124);
    end
    skew[$urandom_range(7)] = 0;
    perm.shuffle();
    phase_relock("retry, random phase", skew, other, perm, 1, up);
    if (!up) return;
    bd_model_damage(0, DMG_RANDOM, 16, 24, 47, 0);
    phase_run("retry, random phase", 600, 0, 1);
    no_damage();
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0, "frames replayed");
  endtask

  function automatic bit time_test_known(input string name);
    case (name)
      "timestamps_phase", "timestamps_phase_retry": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_time_test(input string name);
    case (name)
      "timestamps_phase": test_timestamps_phase();
      "timestamps_phase_retry": test_timestamps_phase_retry();
      default: check(0, {"known test name ", name});
    endcase
  endtask
