// Message scheduling tests

  localparam int SCHED_DEADLINE = 64;

  // Path from a message handed to the PCS to the model's view of the line, as the NACK limit allows, with room for
  // the credit unit's own cycles
  localparam int SCHED_SLOT_PATH = 48;

  // Queue copies of a pcap file on a class driver, rotating over the classes of a mask
  task automatic sched_load(input bd_top_class_driver driver, input string file, input int copies,
                            input bit [7:0] classes);
    int count = bd_pcap_load({CASES, "/", file});
    int next = 0;
    for (int c = 0; c < copies; c++)
      for (int i = 0; i < count; i++) begin
        bd_top_frame f = new();
        f.bytes = new[bd_pcap_len(i)];
        foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i, k));
        while (!classes[next%8]) next++;
        f.cls = next % 8;
        next++;
        driver.add_class(f);
      end
  endtask

  // Give one class of B to A its own buffer, so that B's in-order client never waits behind it
  task automatic sched_back_buffer(input int c, input int units);
    regs_b.apb.write(12'(BD_REG_CBF_TX_BUF + BD_REG_CBF_TX_BUF_STRIDE * c), 32'(units));
    regs_a.apb.write(12'(BD_REG_CBF_RX_BUF + BD_REG_CBF_RX_BUF_STRIDE * c), 32'(units));
    credit_ba.tx_buf[c] = units;
    credit_ba.rx_buf[c] = units;
  endtask

  function automatic int sched_queued(input bd_top_class_driver driver, input bit [7:0] classes);
    int n = 0;
    for (int c = 0; c < 8; c++) if (classes[c]) n += driver.queues[c].size();
    return n;
  endfunction

  // Cycles from the line being clean again until class c of A opens, or -1
  task automatic sched_wait_open(input int c, input int limit, output longint opened);
    longint start = cycle;
    opened = -1;
    for (int i = 0; i < limit && opened < 0; i++) begin
      @(posedge clk_a);
      if (a_if.tx_credit_ok[c]) opened = cycle - start;
    end
  endtask

  // Fill class c of A to B with jumbo frames that B's client holds, then lose everything B sends while the client
  // frees them, so that the last count of the class is lost
  task automatic sched_lose_last_count(input bd_top_class_driver driver, input int c);
    bd_top_frame f;
    int count = bd_pcap_load({CASES, "/jumbo.pcap"});
    credit_ab.release_hold[c] = 1;
    for (int i = 0; i < 4; i++) begin
      f = new();
      f.bytes = new[bd_pcap_len(i % count)];
      foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i % count, k));
      f.cls = c;
      driver.add_class(f);
    end
    cycles_a(1500);
    check(credit_ab.starts[c] >= 1 && credit_ab.starts[c] <= 2 && !a_if.tx_credit_ok[c],
          $sformatf("class %0d gated once jumbo frames fill its buffer (%0d started)", c, credit_ab.starts[c]));

    // At N = 16 the damage covers at most two marker codewords, so the lanes keep lock
    bd_model_damage(1, DMG_RANDOM, 20, 24, 1, 0);
    cycles_a(10);
    credit_ab.release_hold[c] = 0;
    cycles_a(150);
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    $display("[%0d] return line clean again, %0d credit or ACK words lost", cycle, bd_model_stat(0, STAT_LOST_UPDATES));
    check(bd_model_stat(0, STAT_LOST_UPDATES) > 0, "credit updates lost in uncorrectable codewords");
  endtask

  // The last count of class 0 is lost while classes 1 to 7 keep B sending credit messages
  task automatic test_sched_lost_busy();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    longint opened;
    int busy;
    refresh_cycles = 400;
    void'(equal_buffers(512, buffers));
    buffers[0] = 72;
    start_link(1, 1, 4, buffers, up);
    if (!up) return;
    driver = class_driver_a();
    sched_load(driver, "mixed.pcap", 6, 8'hFE);
    sched_lose_last_count(driver, 0);
    sched_wait_open(0, 6 * refresh_cycles, opened);
    busy = sched_queued(driver, 8'hFE);
    $display("[%0d] class 0 open again after %0d cycles (refresh %0d cycles), %0d frames of classes 1 to 7 still queued",
             cycle, opened, refresh_cycles, busy);
    check(busy > 0, "classes 1 to 7 still sending while class 0 waited");
    check(opened >= 0 && opened <= 2 * refresh_cycles + 200,
          "the lost count of class 0 is repaired within two refresh periods while other classes send");

    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 0, 1);
    check_credit(credit_ab);
  endtask

  // M5 with B sending 9,216-byte frames, so the refresh words wait for IDLE words
  task automatic test_sched_refresh_jumbo();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    longint opened;
    int back_queued;
    refresh_cycles = 400;
    void'(equal_buffers(512, buffers));
    buffers[7] = 72;
    start_link(1, 1, 4, buffers, up);
    if (!up) return;
    sched_back_buffer(7, 512);
    driver = class_driver_a();
    load(driver_b, "jumbo.pcap", 20);
    sched_lose_last_count(driver, 7);
    sched_wait_open(7, 8000, opened);
    back_queued = driver_b.pending();
    $display("[%0d] class 7 open again after %0d cycles (refresh %0d cycles), B still had %0d frames queued", cycle,
             opened, refresh_cycles, back_queued);
    check(back_queued > 0, "B sent 9,216-byte frames while class 7 waited");
    check(opened >= 0 && opened <= refresh_cycles + 200, "a refresh reopens the class within one refresh period");
    driver_b.frames = driver_b.frames[0:driver_b.next_head];

    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, "all four frames sent");
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // A low class's count must reach the line within CBF_DEADLINE and a slot beat while 9,216-byte frames leave B
  // few IDLE words. Class 3's buffer is below the 288 units of the low mark, so the class is low in every cycle, and
  // each release is timed from its presentation until the line count covers it. The buffer still holds more than
  // the 216 units that keep the gate open, so the class sends often enough to be timed.
  task automatic test_sched_low_age();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    longint due[$];
    int value[$];
    longint last;
    longint worst = 0;
    longint stop;
    int samples = 0;
    watchdog_limit = 300000;
    void'(equal_buffers(512, buffers));
    buffers[3] = 250;
    start_link(1, 1, 4, buffers, up);
    if (!up) return;
    sched_back_buffer(3, 512);
    regs_b.apb.write(BD_REG_CBF_DEADLINE, 32'(SCHED_DEADLINE));
    driver = class_driver_a();
    sched_load(driver, "jumbo.pcap", 28, 8'hFF);
    load(driver_b, "jumbo.pcap", 28);
    cycles_a(1500);

    last = credit_ab.released[3];
    stop = cycle + 15000;
    while (cycle < stop) begin
      @(posedge clk_a);
      if (credit_ab.released[3] != last) begin
        last = credit_ab.released[3];
        due.push_back(cycle);
        value.push_back(int'(last & 16'hFFFF));
      end
      while (due.size() > 0 && credit_ab.diff16(credit_ab.line_count(3), value[0]) >= 0) begin
        if (cycle - due[0] > worst) worst = cycle - due[0];
        samples++;
        void'(due.pop_front());
        void'(value.pop_front());
      end
    end
    if (due.size() > 0 && cycle - due[0] > worst) worst = cycle - due[0];
    $display("[%0d] class 3: %0d releases timed, longest from release to count on B's line %0d cycles, %0d slot beats on B's line",
             cycle, samples, worst, bd_model_stat(1, STAT_SLOT_BEATS));
    check(samples >= 10, "at least ten class 3 releases timed");
    check(worst <= SCHED_DEADLINE + SCHED_SLOT_PATH,
          $sformatf("every count of low class 3 on the line within CBF_DEADLINE %0d plus %0d cycles (longest %0d)",
                    SCHED_DEADLINE, SCHED_SLOT_PATH, worst));
    driver_b.frames = driver_b.frames[0:driver_b.next_head];

    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // One class with a small buffer and a slow client beside seven classes of 9,216-byte frames. The slow class's
  // counts force slot beats on B's line, whose words must be paid back to keep 400 Gb/s.
  task automatic test_sched_slow_jumbo();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int period_log2 = 10;
    int window = 12000;
    watchdog_limit = 600000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    void'(equal_buffers(512, buffers));
    buffers[3] = 80;
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    sched_back_buffer(3, 512);
    credit_ab.release_delay[3] = 400;
    driver = class_driver_a();
    sched_load(driver, "jumbo.pcap", 60, 8'hFF);
    load(driver_b, "jumbo.pcap", 60);
    cycles_a(2000);
    measure_rate(period_log2, window);
    check(driver_b.pending() > 0 && sched_queued(driver, 8'hF7) > 0,
          "clients still had frames of the open classes queued at the end of the window");
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    for (int c = 0; c < 8; c++) if (driver.queues[c].size() > 2) driver.queues[c] = driver.queues[c][0:1];
    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
    check(credit_ab.gated_cycles[3] > 0, "class 3 was gated");
  endtask

  // Runs of uncorrectable codewords from A to B while both lines owe debt: at N = 16 the markers alone need more
  // IDLE words than 9,216-byte frames leave
  task automatic test_sched_nack_burst();
    bit up;
    int buffers[8];
    longint pulses0;
    void'(equal_buffers(512, buffers));
    start_link(1, 1, 4, buffers, up);
    if (!up) return;
    load(driver_a, "jumbo.pcap", 16);
    load(driver_b, "jumbo.pcap", 16);
    cycles_a(1500);
    pulses0 = bd_model_stat(0, STAT_PULSES);
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] run of uncorrectable codewords A to B", cycle);
      bd_model_damage(0, DMG_RANDOM, 16, 24, 1, 0);
      cycles_a(27);
      bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
      cycles_a(1500);
    end
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    $display("[%0d] %0d uncorrectable flags at B, %0d NACK messages on B's line", cycle,
             bd_model_stat(0, STAT_PULSES) - pulses0, bd_model_stat(1, STAT_NACK_MSGS));
    check(bd_model_stat(0, STAT_PULSES) - pulses0 >= 12, "at least four uncorrectable flags in each of three runs");
    report_retry_latency(0);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // A NACK from B reaches A while A's line still owes the 32 words of its own NACK
  task automatic test_sched_nack_debt();
    bit up;
    int buffers[8];
    void'(equal_buffers(512, buffers));
    start_link(1, 1, 4, buffers, up);
    if (!up) return;
    load(driver_a, "jumbo.pcap", 16);
    load(driver_b, "jumbo.pcap", 16);
    cycles_a(1500);
    for (int round = 0; round < 3; round++) begin
      $display("[%0d] B to A codeword lost, then A to B", cycle);
      uncorrectable_once(1);
      uncorrectable_once(0);
      cycles_a(1500);
    end
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0 && bd_model_stat(1, STAT_LINE_REPLAYS) > 0, "both ways replayed");
    report_retry_latency(0);
    report_retry_latency(1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // A NACK at sequence wrap with the replay buffer full. Every ACK to A is lost for 1,800 cycles as A's sequence
  // numbers wrap, which fills A's window, and a codeword of A lost near the end draws a NACK that B sends again
  // every 200 cycles until one arrives.
  task automatic test_sched_wrap_full();
    bit up;
    int buffers[8];
    longint start;
    longint delivered0;
    longint unacked;
    longint most = 0;
    watchdog_limit = 600000;
    void'(equal_buffers(512, buffers));
    start_link(1, 0, 10, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_NACK, 32'd200);
    load(driver_a, "min64.pcap", 16);
    load(driver_b, "jumbo.pcap", 40);
    for (int i = 0; i < 20000 && bd_model_stat(0, STAT_DELIVERED) < 4096 - 1800; i++) cycles_a(1);
    delivered0 = bd_model_stat(0, STAT_DELIVERED);
    $display("[%0d] %0d frames delivered A to B, losing every ACK to A", cycle, delivered0);
    bd_model_damage(1, DMG_RANDOM, 20, 24, 1, 0);
    start = cycle;
    while (cycle - start < 1800) begin
      cycles_a(10);
      unacked = bd_model_stat(0, STAT_UNACKED);
      if (unacked > most) most = unacked;
      if (cycle - start >= 1300 && cycle - start < 1310) uncorrectable_once(0);
    end
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    $display("[%0d] return line clean, %0d frames delivered, at most %0d unacknowledged on the line", cycle,
             bd_model_stat(0, STAT_DELIVERED), most);
    check(delivered0 < 4096 && bd_model_stat(0, STAT_DELIVERED) > 4096, "A's sequence numbers wrapped while ACKs were lost");
    check(most >= 2000, $sformatf("A's window filled (%0d of 2,047 frames unacknowledged)", most));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0, "A to B replayed");
    report_retry_latency(0);
  endtask

  // Every frame delivered at B must be acknowledged on B's line within the 264 cycles that the message budget
  // leaves the ACK for the replay buffer at a 2 us round trip, with 9,216-byte frames both ways, N = 8,192 and the
  // reset ACK timers. Without replays the line's frame count is A's next sequence number, which gives the ACK that
  // B's line last carried.
  task automatic test_sched_ack_age();
    bit up;
    int buffers[8];
    int period_log2 = 13;
    int window = 50000;
    longint reached[$];
    longint first;
    longint acked;
    longint worst = 0;
    longint stop;
    int samples = 0;
    watchdog_limit = 600000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    void'(equal_buffers(512, buffers));
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_ACK, 32'h0080_0010);
    load(driver_a, "jumbo.pcap", window / 600 + 8);
    load(driver_b, "jumbo.pcap", window / 600 + 8);
    cycles_a(2000);

    first = bd_model_stat(0, STAT_DELIVERED);
    stop = cycle + window;
    while (cycle < stop) begin
      longint delivered;
      longint ack;
      @(posedge clk_a);
      delivered = bd_model_stat(0, STAT_DELIVERED);
      while (first + reached.size() < delivered) reached.push_back(cycle);

      // The ACK may run a frame or two ahead of the client bus
      if (bd_model_stat(0, STAT_UNACKED) < 0) continue;
      ack = (bd_model_stat(0, STAT_LINE_FRAMES) - bd_model_stat(0, STAT_UNACKED)) % 4096;
      acked = delivered + 8 - ((delivered + 8 - ack) % 4096 + 4096) % 4096;
      while (reached.size() > 0 && first < acked) begin
        if (cycle - reached[0] > worst) worst = cycle - reached[0];
        samples++;
        first++;
        void'(reached.pop_front());
      end
    end
    if (reached.size() > 0 && cycle - reached[0] > worst) worst = cycle - reached[0];
    $display("[%0d] %0d frames delivered at B and acknowledged on its line, longest wait %0d cycles, %0d ACK words seen",
             cycle, samples, worst, bd_model_stat(0, STAT_ACKS));
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0 && bd_model_stat(0, STAT_UNACKED) >= 0,
          "no replay, so the line's frame count gives A's next sequence number");
    check(samples >= window / 100, $sformatf("at least %0d frames timed", window / 100));
    measured("wait from a frame's delivery at B to its ACK on B's line", real'(worst), 264.0, 1, "cycles");
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  function automatic bit sched_test_known(input string name);
    case (name)
      "sched_lost_busy", "sched_refresh_jumbo", "sched_low_age", "sched_slow_jumbo", "sched_nack_burst",
          "sched_nack_debt", "sched_wrap_full", "sched_ack_age":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_sched_test(input string name);
    case (name)
      "sched_lost_busy": test_sched_lost_busy();
      "sched_refresh_jumbo": test_sched_refresh_jumbo();
      "sched_low_age": test_sched_low_age();
      "sched_slow_jumbo": test_sched_slow_jumbo();
      "sched_nack_burst": test_sched_nack_burst();
      "sched_nack_debt": test_sched_nack_debt();
      "sched_wrap_full": test_sched_wrap_full();
      "sched_ack_age": test_sched_ack_age();
      default: check(0, {"known test name ", name});
    endcase
  endtask
