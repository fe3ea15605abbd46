// Message scheduling tests

  localparam int SCHED_DEADLINE = 64;

  // Reset value of LLR_ACK.TIME
  localparam int SCHED_ACK_TIME = 128;

  // Model statistics of the scheduling cases
  localparam int STAT_SLOT_DEBT = 97;
  localparam int STAT_NEXT_SEQ = 98;
  localparam int STAT_SEQ_WRAPS = 99;
  localparam int STAT_REPLAY_WRAPS = 169;

  // Cycles that the test adds to every count wait: the release is driven after an edge and taken at the next, the
  // test reads the line count an edge after the model takes it, and the model decodes a word only once the last
  // symbol of its codeword (5.44 cycles) is on the lanes
  localparam int SCHED_SEEN = 2 + 6;

  // Frame of jumbo.pcap on the line, FCS included
  localparam int SCHED_JUMBO_BYTES = 9216;

  // Waits of class c releases, each with the highest slot debt of B's line seen around it
  longint sched_waits[$];
  int sched_debts[$];
  longint sched_owed_min;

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

  // Time every release of class c of B's client until the count on B's line covers it. The slot debt of each sample
  // is the highest that the model saw on B's line from 32 cycles before the release until the count arrived, because
  // the model sees slot words and payments later than the MAC counts them. A count still on its way at the end is a
  // sample of the time it has waited so far.
  task automatic sched_time_releases(input int c, input int span);
    longint last = credit_ab.released[c];
    longint stop = cycle + span;
    longint due[$];
    int value[$];
    int debt_open[$];
    int history[$];
    while (cycle < stop) begin
      int debt;
      @(posedge clk_a);
      debt = int'(bd_model_stat(1, STAT_SLOT_DEBT));
      if (bd_model_stat(1, STAT_OWED) < sched_owed_min) sched_owed_min = bd_model_stat(1, STAT_OWED);
      history.push_back(debt);
      if (history.size() > 32) void'(history.pop_front());
      foreach (debt_open[i]) if (debt > debt_open[i]) debt_open[i] = debt;

      // Start a sample at each release
      if (credit_ab.released[c] != last) begin
        int prior = 0;
        last = credit_ab.released[c];
        foreach (history[i]) if (history[i] > prior) prior = history[i];
        due.push_back(cycle);
        value.push_back(int'(last & 16'hFFFF));
        debt_open.push_back(prior);
      end

      // Close the samples that the line count covers
      while (due.size() > 0 && credit_ab.diff16(credit_ab.line_count(c), value[0]) >= 0) begin
        sched_waits.push_back(cycle - due[0]);
        sched_debts.push_back(debt_open[0]);
        void'(due.pop_front());
        void'(value.pop_front());
        void'(debt_open.pop_front());
      end
    end
    foreach (due[i]) begin
      sched_waits.push_back(cycle - due[i]);
      sched_debts.push_back(debt_open[i]);
    end
  endtask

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

  // Message interval of B's line when it sends 9,216-byte frames at marker period 2^period_log2 and its debt takes
  // one IDLE word in two while messages wait. Four frames then leave one IDLE word for messages. A marker beat
  // takes one of every 5N beats, and 125 beats leave in 136 cycles.
  function automatic int sched_interval(input int period_log2);
    real words = 4.0 * real'(SCHED_JUMBO_BYTES + 20) / 8.0 - 1.0;
    real beats = 5.0 * real'(1 << period_log2);
    real per_cycle = 16.0 * (beats - 1.0) / beats * 125.0 / 136.0;
    return int'($ceil(words / per_cycle));
  endfunction

  // A low class whose buffer reaches 288 units asks for a slot once its count has waited CBF_DEADLINE in the retry
  // unit, which it does while the PCS already holds an ACK_CREDIT that asked for none. B acknowledges every frame at
  // once, so that ACK is queued when the client releases the frame 8 cycles later. Class 3 alone carries A's
  // traffic, one 9,216-byte frame every SCHED_URGENT_SPACING cycles, into a buffer of 320 units, so the class is low
  // from each delivery until its count is handed over (320 less 36 units is under 288) and no other class is ever
  // low. B sends 9,216-byte frames at N = 1,024 with the refresh stretched to 20,000 cycles, so few messages wait and
  // the IDLE words pay the slot debt between frames.
  //
  // The INIT exchange leaves slot debt on B's line, and from 16 words an urgent count asks for no slot, so the case
  // lets B's frames pay that debt before the first class 3 frame. B's frames must last until the end, because a slot
  // beat on an idle line looks like any other IDLE words and the model could not count it.
  //
  // An IDLE word that takes the queued ACK_CREDIT just before the deadline lets the count into the PCS without a
  // slot, where it waits up to one message interval for the next, so the bound is CBF_DEADLINE, one interval at the
  // one-in-two debt share, a cycle for the hand-over, the 24 cycles that the TX path may take to the lanes and the
  // test's own cycles. A count that found the queued ACK_CREDIT and no slot would wait two intervals. Only counts
  // that found the model's slot debt under 12 words are timed, leaving room for one slot beat that the MAC has
  // counted and the line does not show yet.
  localparam int SCHED_URGENT_PERIOD_LOG2 = 10;
  localparam int SCHED_URGENT_BUFFER = 320;
  localparam int SCHED_URGENT_FRAMES = 28;
  localparam int SCHED_URGENT_SPACING = 1800;
  localparam int SCHED_DEBT_FREE = 12;
  localparam int SCHED_DEBT_WAIT = 40000;

  task automatic test_sched_low_age();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int count;
    int timed = 0;
    int late = 0;
    int skipped = 0;
    int interval = sched_interval(SCHED_URGENT_PERIOD_LOG2);
    int bound = SCHED_DEADLINE + interval + 1 + 24 + SCHED_SEEN;
    longint worst = 0;
    longint slots0;
    longint debt_start;
    longint paid_at;
    int back_queued;
    watchdog_limit = 350000;
    refresh_cycles = 20000;
    void'(equal_buffers(512, buffers));
    buffers[3] = SCHED_URGENT_BUFFER;
    start_link(1, 1, SCHED_URGENT_PERIOD_LOG2, buffers, up);
    if (!up) return;
    sched_back_buffer(3, 512);
    regs_b.apb.write(BD_REG_CBF_DEADLINE, 32'(SCHED_DEADLINE));
    regs_b.apb.write(BD_REG_LLR_ACK, 32'(1) << BD_LLR_ACK_FRAMES_LSB | 32'(64) << BD_LLR_ACK_TIME_LSB);
    driver = class_driver_a();
    count = bd_pcap_load({CASES, "/jumbo.pcap"});
    load(driver_b, "jumbo.pcap", (SCHED_DEBT_WAIT + SCHED_URGENT_FRAMES * SCHED_URGENT_SPACING) / 500 + 8);
    cycles_a(1500);

    // Wait for B's line to pay the slot debt
    debt_start = bd_model_stat(1, STAT_SLOT_DEBT);
    paid_at = -1;
    for (int i = 0; i < SCHED_DEBT_WAIT / 100 && paid_at < 0; i++) begin
      if (bd_model_stat(1, STAT_SLOT_DEBT) == 0) paid_at = 100 * i;
      else cycles_a(100);
    end
    $display("[%0d] B's slot debt %0d words after the INIT exchange, paid after %0d cycles", cycle, debt_start,
             paid_at);
    check(paid_at >= 0, $sformatf("B's line paid its slot debt within %0d cycles (%0d words left)",
                                  SCHED_DEBT_WAIT, bd_model_stat(1, STAT_SLOT_DEBT)));

    // Send one class 3 frame at a time and time its release
    slots0 = bd_model_stat(1, STAT_SLOT_BEATS);
    sched_waits.delete();
    sched_debts.delete();
    sched_owed_min = bd_model_stat(1, STAT_OWED);
    for (int n = 0; n < SCHED_URGENT_FRAMES; n++) begin
      bd_top_frame f = new();
      f.bytes = new[bd_pcap_len(n % count)];
      foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(n % count, k));
      f.cls = 3;
      driver.add_class(f);
      sched_time_releases(3, SCHED_URGENT_SPACING);
    end
    back_queued = driver_b.pending();
    $display("[%0d] class 3: %0d frames sent, B's line formed %0d slot beats, B still had %0d frames queued", cycle,
             driver.class_sent[3], bd_model_stat(1, STAT_SLOT_BEATS) - slots0, back_queued);
    check(back_queued > 0, "B sent 9,216-byte frames throughout, so every slot beat stood in a frame");

    // Judge the counts that found the slot debt low
    foreach (sched_waits[i]) begin
      if (sched_debts[i] >= SCHED_DEBT_FREE) begin
        skipped++;
        continue;
      end
      timed++;
      if (sched_waits[i] > SCHED_DEADLINE) late++;
      if (sched_waits[i] > worst) worst = sched_waits[i];
    end
    $display("[%0d] class 3: %0d releases, %0d timed with B's slot debt under %0d words, %0d of them past CBF_DEADLINE, longest %0d cycles; %0d left out for debt",
             cycle, sched_waits.size(), timed, SCHED_DEBT_FREE, late, worst, skipped);
    foreach (sched_waits[i])
      $display("[%0d] class 3 release %0d: %0d cycles, slot debt up to %0d words%s", cycle, i, sched_waits[i],
               sched_debts[i], sched_debts[i] >= SCHED_DEBT_FREE ? ", not timed" : "");
    check(sched_waits.size() >= SCHED_URGENT_FRAMES - 2, "a release of class 3 for nearly every frame");
    check(timed >= SCHED_URGENT_FRAMES / 2, $sformatf("at least %0d counts timed with the slot debt low (%0d)",
                                                      SCHED_URGENT_FRAMES / 2, timed));
    check(late >= 4, $sformatf("at least four timed counts waited past CBF_DEADLINE (%0d)", late));
    check(bd_model_stat(1, STAT_SLOT_BEATS) - slots0 >= 4,
          "B's line formed slot beats, which only urgent class 3 counts ask for in this case");
    check(worst <= bound,
          $sformatf("every timed count of low class 3 on the line within CBF_DEADLINE %0d, one message interval of %0d cycles and %0d (longest %0d)",
                    SCHED_DEADLINE, interval, bound - SCHED_DEADLINE - interval, worst));
    driver_b.frames = driver_b.frames[0:driver_b.next_head];

    for (int i = 0; i < 100 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // A class whose buffer is under 288 units is low in every cycle and never asks for a slot. While no other class is
  // low its count is on the line within three message intervals. Class 3 alone carries A's traffic, so the other
  // classes deliver nothing and cannot turn low. B sends 9,216-byte frames at N = 16, where the markers alone need
  // more IDLE words than such frames leave, so the debt stays above 16 words and takes one IDLE word in two while
  // messages wait. The bound adds the 24 cycles that the TX path may take to the lanes and the test's own cycles.
  localparam int SCHED_SMALL_BUFFER = 250;
  localparam int SCHED_SMALL_PERIOD_LOG2 = 4;

  task automatic test_sched_low_small();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int interval = sched_interval(SCHED_SMALL_PERIOD_LOG2);
    int bound = 3 * interval + 24 + SCHED_SEEN;
    longint worst = 0;
    longint slots0;
    longint others = 0;
    watchdog_limit = 300000;
    void'(equal_buffers(512, buffers));
    buffers[3] = SCHED_SMALL_BUFFER;
    start_link(1, 1, SCHED_SMALL_PERIOD_LOG2, buffers, up);
    if (!up) return;
    sched_back_buffer(3, 512);
    regs_b.apb.write(BD_REG_CBF_DEADLINE, 32'(SCHED_DEADLINE));
    driver = class_driver_a();
    sched_load(driver, "jumbo.pcap", 8, 8'h08);
    load(driver_b, "jumbo.pcap", 40);
    cycles_a(1500);

    // Time class 3 over the window
    slots0 = bd_model_stat(1, STAT_SLOT_BEATS);
    sched_owed_min = bd_model_stat(1, STAT_OWED);
    sched_waits.delete();
    sched_debts.delete();
    sched_time_releases(3, 15000);
    foreach (sched_waits[i]) if (sched_waits[i] > worst) worst = sched_waits[i];
    for (int c = 0; c < 8; c++) if (c != 3) others += credit_ab.delivered[c];
    $display("[%0d] class 3: %0d releases timed, longest from release to count on B's line %0d cycles, message interval %0d cycles, %0d slot beats on B's line, B's line owed at least %0d debt words",
             cycle, sched_waits.size(), worst, interval, bd_model_stat(1, STAT_SLOT_BEATS) - slots0, sched_owed_min);
    check(sched_waits.size() >= 10, "at least ten class 3 releases timed");
    check(others == 0, "no other class delivered a frame, so none turned low");
    check(sched_owed_min > 16, "B's line owed more than 16 debt words throughout");
    check(driver_b.pending() > 0, "B still had frames queued at the end of the window");
    check(bd_model_stat(1, STAT_SLOT_BEATS) == slots0, "class 3 forced no slot beat on B's line");
    check(worst <= bound,
          $sformatf("every count of low class 3 on the line within three message intervals of %0d cycles plus %0d (longest %0d)",
                    interval, bound - 3 * interval, worst));
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    for (int c = 0; c < 8; c++) if (driver.queues[c].size() > 2) driver.queues[c] = driver.queues[c][0:1];

    for (int i = 0; i < 100 && driver.class_pending() > 0; i++) cycles_a(100);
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

  // A NACK at sequence wrap with the replay buffer full. Every ACK to A is lost from the moment B's line last carried
  // ACK 2,196, so A's window of 2,047 frames ends past the wrap, about 200 numbers after it. A codeword of A's is lost
  // while frames numbered within 24 of the wrap leave, a little before the window fills, and B sends its NACK again
  // every 200 cycles until one arrives after the line is clean. Minimum frames fill the 1,024-beat replay buffer at
  // the same frame as the window.
  localparam int SCHED_WRAP_ACK = 4096 - 1900;
  localparam int SCHED_WRAP_LEAD = 24;

  task automatic test_sched_wrap_full();
    bit up;
    int buffers[8];
    longint start;
    longint next;
    longint unacked;
    longint frozen;
    longint most = 0;
    longint lost_at = -1;
    longint lost_unacked = -1;
    watchdog_limit = 600000;
    void'(equal_buffers(512, buffers));
    start_link(1, 0, 10, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_NACK, 32'd200);
    load(driver_a, "min64.pcap", 16);
    load(driver_b, "jumbo.pcap", 40);

    // Wait for the ACK on B's line to reach the start of the window
    for (int i = 0; i < 20000; i++) begin
      cycles_a(1);
      unacked = bd_model_stat(0, STAT_UNACKED);
      next = bd_model_stat(0, STAT_NEXT_SEQ);
      if (unacked >= 0 && bd_model_stat(0, STAT_DELIVERED) < 4096 && (next - unacked + 4096) % 4096 >= SCHED_WRAP_ACK)
        break;
    end
    $display("[%0d] %0d frames delivered A to B, ACK %0d on B's line, losing every ACK to A", cycle,
             bd_model_stat(0, STAT_DELIVERED), (next - unacked + 4096) % 4096);
    bd_model_damage(1, DMG_RANDOM, 20, 24, 1, 0);
    start = cycle;

    // ACKs already past the damage still count, so read the last one once the line has passed it
    cycles_a(100);
    frozen = (bd_model_stat(0, STAT_NEXT_SEQ) - bd_model_stat(0, STAT_UNACKED) + 4096) % 4096;
    $display("[%0d] last ACK to A %0d, so A's window ends at %0d", cycle, frozen, (frozen + 2047) % 4096);
    check(frozen >= SCHED_WRAP_ACK && frozen + 2047 >= 4096 + 2 * SCHED_WRAP_LEAD,
          "A's window ends past the sequence wrap");

    // Lose a codeword as the frames next to the wrap leave
    while (cycle - start < 1800) begin
      cycles_a(1);
      unacked = bd_model_stat(0, STAT_UNACKED);
      if (unacked > most) most = unacked;
      next = bd_model_stat(0, STAT_NEXT_SEQ);
      if (lost_at < 0 && next >= 4096 - SCHED_WRAP_LEAD) begin
        lost_at = next;
        lost_unacked = unacked;
        uncorrectable_once(0);
      end
    end
    bd_model_damage(1, DMG_RANDOM, 0, 0, 1, 0);
    $display("[%0d] return line clean, codeword lost at next sequence number %0d with %0d frames unacknowledged, at most %0d unacknowledged",
             cycle, lost_at, lost_unacked, most);
    check(lost_at >= 0, "a codeword of A lost next to the sequence wrap");
    check(most >= 2040 && most <= 2047, $sformatf("A's window filled to its limit of 2,047 frames (%0d)", most));

    // Let the replay run, then trim B's queue so that the settle can end
    cycles_a(2000);
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    $display("[%0d] A to B: %0d sequence wraps of new frames, %0d replays across the wrap", cycle,
             bd_model_stat(0, STAT_SEQ_WRAPS), bd_model_stat(0, STAT_REPLAY_WRAPS));
    check(bd_model_stat(0, STAT_SEQ_WRAPS) >= 1, "A's sequence numbers wrapped");
    check(bd_model_stat(0, STAT_REPLAY_WRAPS) >= 1, "A's replay ran across the wrap");
    check(bd_model_stat(0, STAT_LINE_REPLAYS) > 0, "A to B replayed");
    report_retry_latency(0);
  endtask

  // Every frame delivered at B must be acknowledged on B's line within the ACK delay bound of the message budget,
  // with 9,216-byte frames both ways, N = 8,192 and the reset ACK timers. Without replays the line's frame count is
  // A's next sequence number, which gives the ACK that B's line last carried.
  task automatic test_sched_ack_age();
    bit up;
    int buffers[8];
    int period_log2 = 13;
    int window = 50000;
    int limit = ack_age_limit("jumbo.pcap", SCHED_ACK_TIME);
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
    regs_b.apb.write(BD_REG_LLR_ACK, 32'(SCHED_ACK_TIME) << BD_LLR_ACK_TIME_LSB | 32'(16) << BD_LLR_ACK_FRAMES_LSB);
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
    $display("[%0d] ACK delay bound %0d cycles with 9,216-byte frames and LLR_ACK.TIME %0d, plus %0d for the model to decode the word",
             cycle, ack_bound("jumbo.pcap", SCHED_ACK_TIME), SCHED_ACK_TIME,
             limit - ack_bound("jumbo.pcap", SCHED_ACK_TIME));
    measured("wait from a frame's delivery at B to its ACK on B's line", real'(worst), real'(limit), 1, "cycles");
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // Line delay of the round-trip test, each way, in cycles
  localparam int TRIP_DELAY = 425;

  // Round trip of the replay buffer budget, and the port latencies measured by rx_latency and tx_latency
  localparam int TRIP_BUDGET = 850;
  localparam int TRIP_RX_MEASURED = 53;
  localparam int TRIP_TX_MEASURED = 23;

  // Replay buffer and window limits at the sender; tx_ready needs room for one more beat and two more starts
  localparam int TRIP_BUFFER_BEATS = 1024;
  localparam int TRIP_WINDOW_READY = 2045;

  // Class buffers that cover the credit round trip and the longest count wait of 9,216-byte frames on this line
  localparam int TRIP_BUFFER_UNITS = 1024;

  // Fixed receive latency of the specification, taken as the latest an ACK reaches the retry unit after the lanes
  localparam int TRIP_RX_LATENCY = 56;

  // Cycles of the ACK delay bound for the retry unit, the PCS and the TX path
  localparam int TRIP_ACK_PATH = 20;

  // Line bytes a cycle at 400 Gb/s, and the words that the model needs to decode a word after it is on the lanes
  localparam real TRIP_BYTES_PER_CYCLE = 117.65;
  localparam int TRIP_SEEN = 7;

  // Longest wait for an IDLE word that carries a message, behind a line of the frames of a pcap file in turn. The
  // deficit idle count gives the IDLE words, and the debt may take every other one, so the gap spans three of them.
  function automatic int message_gap(input string file);
    int count = bd_pcap_load({CASES, "/", file});
    real at = 0.0;
    real idle_at[$];
    real gap = 0.0;
    int dic = 0;
    for (int round = 0; round < 2; round++)
      for (int i = 0; i < count; i++) begin
        int len = bd_pcap_len(i) < 60 ? 64 : bd_pcap_len(i) + 4;
        at += real'(len + 20) / TRIP_BYTES_PER_CYCLE;
        dic += 4 + len % 8;
        while (dic >= 8) begin
          dic -= 8;
          idle_at.push_back(at);
        end
      end
    for (int i = 0; i + 2 < idle_at.size(); i++) if (idle_at[i+2] - idle_at[i] > gap) gap = idle_at[i+2] - idle_at[i];
    return int'($ceil(gap));
  endfunction

  // Line time of the longest frame of a pcap file, rounded up, which bounds the wait for the next START word
  function automatic int frame_cycles(input string file);
    int count = bd_pcap_load({CASES, "/", file});
    int longest = 0;
    for (int i = 0; i < count; i++) begin
      int len = bd_pcap_len(i) < 60 ? 64 : bd_pcap_len(i) + 4;
      if (len > longest) longest = len;
    end
    return int'($ceil(real'(longest + 20) / TRIP_BYTES_PER_CYCLE));
  endfunction

  // ACK delay bound of the message budget: the next START word, or an ACK_CREDIT in the next free IDLE word,
  // whichever leaves first, each with 20 cycles of path
  function automatic int ack_bound(input string file, input int ack_time);
    int by_start = frame_cycles(file) + TRIP_ACK_PATH;
    int by_message = ack_time + message_gap(file) + TRIP_ACK_PATH;
    return by_start < by_message ? by_start : by_message;
  endfunction

  // The same bound as the test sees it, from a delivery on the client bus to the model decoding the ACK
  function automatic int ack_age_limit(input string file, input int ack_time);
    return ack_bound(file, ack_time) + TRIP_SEEN;
  endfunction

  // Findings of the ACK watch of each direction
  bit trip_stop;
  longint trip_age_worst[2];
  longint trip_age_samples[2];
  longint trip_beats_worst[2];
  longint trip_window_worst[2];

  // Follow the data of one direction until trip_stop: the age of the ACK that covers each delivered frame on the
  // receiver's line, and the replay buffer and window that the sender holds while that ACK crosses back
  task automatic trip_watch(input int dir, input int delay);
    bd_top_driver driver = dir == 0 ? driver_a : driver_b;
    longint reached[$];
    longint end_beats[$];
    longint ack_cycle[$];
    longint ack_value[$];
    longint first = bd_model_stat(dir, STAT_DELIVERED);
    longint acked = first;
    longint sender_acked = first;
    longint known = driver.frames_sent;
    trip_age_worst[dir] = 0;
    trip_age_samples[dir] = 0;
    trip_beats_worst[dir] = 0;
    trip_window_worst[dir] = 0;

    // The buffer is counted from the first ACK that frees a frame sent during the watch
    for (longint i = 0; i < known; i++) end_beats.push_back(0);
    while (!trip_stop) begin
      longint delivered;
      longint line_ack;
      longint beats;
      @(posedge clk_a);

      // Record frame ends at the sender and deliveries at the receiver
      while (end_beats.size() < driver.frames_sent) end_beats.push_back(driver.beats);
      delivered = bd_model_stat(dir, STAT_DELIVERED);
      while (first + reached.size() < delivered) reached.push_back(cycle);

      // Take the newest ACK on the receiver's line, as an absolute frame count
      if (bd_model_stat(dir, STAT_UNACKED) >= 0) begin
        line_ack = (bd_model_stat(dir, STAT_NEXT_SEQ) - bd_model_stat(dir, STAT_UNACKED) + 4096) % 4096;
        line_ack = delivered + 8 - ((delivered + 8 - line_ack) % 4096 + 4096) % 4096;
        if (line_ack > acked) begin
          acked = line_ack;
          ack_cycle.push_back(cycle);
          ack_value.push_back(acked);
        end
      end
      while (reached.size() > 0 && first < acked) begin
        if (cycle - reached[0] > trip_age_worst[dir]) trip_age_worst[dir] = cycle - reached[0];
        trip_age_samples[dir]++;
        first++;
        void'(reached.pop_front());
      end

      // Free the sender's frames once the ACK has crossed the line and the receive path
      while (ack_cycle.size() > 0 && cycle - ack_cycle[0] >= delay + TRIP_RX_LATENCY) begin
        sender_acked = ack_value[0];
        void'(ack_cycle.pop_front());
        void'(ack_value.pop_front());
      end
      if (sender_acked > known && sender_acked <= end_beats.size()) begin
        beats = driver.beats - end_beats[sender_acked-1];
        if (beats > trip_beats_worst[dir]) trip_beats_worst[dir] = beats;
      end
      if (driver.frames_sent - sender_acked > trip_window_worst[dir])
        trip_window_worst[dir] = driver.frames_sent - sender_acked;
    end
    if (reached.size() > 0 && cycle - reached[0] > trip_age_worst[dir]) trip_age_worst[dir] = cycle - reached[0];
  endtask

  // Rate of both lines with the ACK watch of both directions running over the same window
  task automatic trip_measure(input string what, input string file, input int period_log2, input int window,
                              input int delay, input int ack_time);
    int gap = message_gap(file);
    int frame = frame_cycles(file);
    int bound = ack_age_limit(file, ack_time);
    trip_stop = 0;
    fork
      begin
        measure_rate(period_log2, window);
        trip_stop = 1;
      end
      trip_watch(0, delay);
      trip_watch(1, delay);
    join
    $display("[%0d] %s: longest frame %0d cycles, message gap %0d cycles, LLR_ACK.TIME %0d, so the ACK delay may reach %0d cycles, plus %0d for the model to decode the word",
             cycle, what, frame, gap, ack_time, bound - TRIP_SEEN, TRIP_SEEN);
    for (int dir = 0; dir < 2; dir++) begin
      string data = dir == 0 ? "A to B" : "B to A";
      string receiver = dir == 0 ? "B" : "A";
      $display("[%0d] %s, %s: %0d frames acknowledged, longest ACK age %0d cycles, sender held up to %0d beats and %0d frames",
               cycle, what, data, trip_age_samples[dir], trip_age_worst[dir], trip_beats_worst[dir],
               trip_window_worst[dir]);
      check(trip_age_samples[dir] >= window / 200,
            $sformatf("%s, %s: at least %0d frames acknowledged (%0d)", what, data, window / 200,
                      trip_age_samples[dir]));
      measured($sformatf("%s, %s: ACK age, delivery at %s to the first ACK covering it on %s lanes", what, data,
                         receiver, receiver), real'(trip_age_worst[dir]), real'(bound), 1, "cycles");
      check(trip_beats_worst[dir] < TRIP_BUFFER_BEATS,
            $sformatf("%s, %s: replay buffer never full, at most %0d of %0d beats held", what, data,
                      trip_beats_worst[dir], TRIP_BUFFER_BEATS));
      check(trip_window_worst[dir] < TRIP_WINDOW_READY,
            $sformatf("%s, %s: window never full, at most %0d frames outstanding", what, data,
                      trip_window_worst[dir]));
    end
  endtask

  // Line delay each way that makes the budget's round trip exactly 850 cycles with 9,216-byte frames. The round trip
  // holds the frame, its TX path, the line to the receiver, its RX path, the line back and the RX path of the ACK,
  // so 2 D = 850 - F - TX - 2 RX = 850 - 78.5 - 23 - 106 = 642.5, and D is rounded up to 322.
  function automatic int budget_delay();
    real frame = real'(SCHED_JUMBO_BYTES + 20) / TRIP_BYTES_PER_CYCLE;
    real line = real'(TRIP_BUDGET) - frame - real'(TRIP_TX_MEASURED) - 2.0 * real'(TRIP_RX_MEASURED);
    return int'($ceil(line / 2.0));
  endfunction

  // Retry and credits on a 2 us round trip, 9,216-byte frames both ways and then mixed frames, each at 400 Gb/s.
  // With budget set the line takes only what the round trip leaves after the frame and the port paths.
  task automatic test_ack_round_trip(input bit budget);
    bit up;
    int buffers[8];
    int period_log2 = 13;
    int window = 50000;
    int delay = budget ? budget_delay() : TRIP_DELAY;
    int copies;
    watchdog_limit = 900000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("delay=%d", delay));
    if (budget)
      $display("[%0d] round trip %0d cycles: frame %0.1f, TX path %0d, RX path %0d twice, so %0d cycles of line each way",
               cycle, TRIP_BUDGET, real'(SCHED_JUMBO_BYTES + 20) / TRIP_BYTES_PER_CYCLE, TRIP_TX_MEASURED,
               TRIP_RX_MEASURED, delay);
    u_chan_ab.set_delay(delay);
    u_chan_ba.set_delay(delay);
    $display("[%0d] line delay %0d cycles each way, marker period %0d codewords, window %0d cycles", cycle, delay,
             1 << period_log2, window);
    void'(equal_buffers(TRIP_BUFFER_UNITS, buffers));
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;

    // Acknowledge every frame at once, the setting under which the replay buffer covers the longest round trip
    regs_a.apb.write(BD_REG_LLR_ACK, 32'(1) << BD_LLR_ACK_FRAMES_LSB);
    regs_b.apb.write(BD_REG_LLR_ACK, 32'(1) << BD_LLR_ACK_FRAMES_LSB);

    // Measure with 9,216-byte frames
    copies = (window + 3 * int'(5.44 * real'(1 << period_log2))) / 600 + 8;
    load(driver_a, "jumbo.pcap", copies);
    load(driver_b, "jumbo.pcap", copies);
    cycles_a(2000 + 2 * delay);
    trip_measure("9,216-byte frames", "jumbo.pcap", period_log2, window, delay, 0);
    check(driver_a.pending() > 0 && driver_b.pending() > 0, "clients still had 9,216-byte frames queued");

    // Queue mixed frames behind what is left, and measure once they lead
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    copies = (window + 3 * int'(5.44 * real'(1 << period_log2))) / 2400 + 4;
    load(driver_a, "mixed.pcap", copies);
    load(driver_b, "mixed.pcap", copies);
    cycles_a(2000 + 2 * delay);
    trip_measure("mixed frames", "mixed.pcap", period_log2, window, delay, 0);
    check(driver_a.pending() > 0 && driver_b.pending() > 0, "clients still had mixed frames queued");

    // Drain and check delivery
    driver_a.frames = driver_a.frames[0:driver_a.next_head];
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT + 2 * delay);
    finish_retry(1, 1, 1);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0 && bd_model_stat(1, STAT_LINE_REPLAYS) == 0,
          "nothing replayed, so no frame waited on a timeout");
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // Classes of A to B kept low by buffers under 288 units, and the buffers they get
  localparam bit [7:0] LOW_CLASSES = 8'b1010_0100;
  localparam int LOW_BUFFERS[8] = '{1024, 1024, 250, 1024, 1024, 200, 1024, 144};

  // Count waits that the message budget allows, in message gaps of B's line, for any class and for a low class
  // while three are low, and the cycles of the release pipeline and TX path on top
  localparam int LOW_WAIT_GAPS = 17;
  localparam int LOW_WAIT_GAPS_LOW = 7;
  localparam int LOW_WAIT_PATH = 24;

  longint low_worst[8];
  longint low_samples[8];

  // Time every release of every class of B's client until the count on B's line covers it. A count still on its
  // way at the end is a sample of the time it has waited so far.
  task automatic low_time_releases(input int span);
    longint last[8];
    longint due[8][$];
    int value[8][$];
    longint stop = cycle + span;
    for (int c = 0; c < 8; c++) begin
      last[c] = credit_ab.released[c];
      low_worst[c] = 0;
      low_samples[c] = 0;
    end
    while (cycle < stop) begin
      @(posedge clk_a);
      for (int c = 0; c < 8; c++) begin
        // Start a sample at each release
        if (credit_ab.released[c] != last[c]) begin
          last[c] = credit_ab.released[c];
          due[c].push_back(cycle);
          value[c].push_back(int'(last[c] & 16'hFFFF));
        end

        // Close the samples that the line count covers
        while (due[c].size() > 0 && credit_ab.diff16(credit_ab.line_count(c), value[c][0]) >= 0) begin
          if (cycle - due[c][0] > low_worst[c]) low_worst[c] = cycle - due[c][0];
          low_samples[c]++;
          void'(due[c].pop_front());
          void'(value[c].pop_front());
        end
      end
    end
    for (int c = 0; c < 8; c++)
      foreach (due[c][i]) begin
        if (cycle - due[c][i] > low_worst[c]) low_worst[c] = cycle - due[c][i];
        low_samples[c]++;
      end
  endtask

  // Three classes of A low throughout with busy clients beside five at full rate, while B sends 9,216-byte frames,
  // so that B's line leaves few IDLE words for the counts
  task automatic test_credit_low_three();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int period_log2 = 10;
    int window = 12000;
    int gap = message_gap("jumbo.pcap");
    int bound = LOW_WAIT_GAPS * (gap > 3 ? gap : 3) + LOW_WAIT_PATH + SCHED_SEEN;
    int bound_low = LOW_WAIT_GAPS_LOW * (gap > 3 ? gap : 3) + LOW_WAIT_PATH + SCHED_SEEN;
    longint gated_before[8];
    watchdog_limit = 400000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    buffers = LOW_BUFFERS;
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    for (int c = 0; c < 8; c++) sched_back_buffer(c, 512);
    regs_b.apb.write(BD_REG_CBF_DEADLINE, 32'(SCHED_DEADLINE));
    driver = class_driver_a();
    sched_load(driver, "mixed.pcap", (window + 3 * int'(5.44 * real'(1 << period_log2))) / 1200 + 6, 8'hFF);
    load(driver_b, "jumbo.pcap", (window + 3 * int'(5.44 * real'(1 << period_log2))) / 600 + 8);
    cycles_a(2000);

    // Time the counts of every class over the rate window
    for (int c = 0; c < 8; c++) gated_before[c] = credit_ab.gated_cycles[c];
    fork
      measure_rate(period_log2, window);
      low_time_releases(window);
    join
    $display("[%0d] B's message gap with 9,216-byte frames is %0d cycles, so a count may wait %0d cycles, and %0d for a low class, with %0d for the test's sampling",
             cycle, gap, bound, bound_low, SCHED_SEEN);
    for (int c = 0; c < 8; c++) begin
      string kind = LOW_CLASSES[c] ? "low" : "full rate";
      $display("[%0d] class %0d (%s, buffer %0d units): %0d frames sent, gated %0d cycles, %0d counts timed, longest %0d cycles",
               cycle, c, kind, LOW_BUFFERS[c], driver.class_sent[c], credit_ab.gated_cycles[c] - gated_before[c],
               low_samples[c], low_worst[c]);
      check(low_samples[c] >= 4, $sformatf("class %0d: at least four counts timed (%0d)", c, low_samples[c]));
      check(driver.queues[c].size() > 0, $sformatf("class %0d: client still had frames queued", c));
      measured($sformatf("class %0d (%s): wait from a release at B to its count on B's lanes", c, kind),
               real'(low_worst[c]), real'(LOW_CLASSES[c] ? bound_low : bound), 1, "cycles");
    end
    check(driver_b.pending() > 0, "B still had 9,216-byte frames queued at the end of the window");

    // Drain and check credit and delivery
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    for (int c = 0; c < 8; c++) if (driver.queues[c].size() > 2) driver.queues[c] = driver.queues[c][0:1];
    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  // Resend period of the one-way NACK case, the reset value of LLR_NACK.RESEND
  localparam int ONE_WAY_RESEND = 2048;

  // Highest slot debt with a NACK outstanding: a resent NACK forces its 32 words only while fewer than 16 are owed,
  // and no other slot asks while 16 or more are owed
  localparam int ONE_WAY_DEBT_LIMIT = 15 + 32;

  // One-way traffic with a NACK that stays outstanding. B sends 9,216-byte frames to A, and A's client sends
  // nothing. A codeword of A's idle line is lost, so B sends a NACK with E equal to A's next sequence number. A has
  // nothing to replay and E at B never advances, so the NACK stays outstanding and falls due again every resend
  // period. A resend waits while 16 or more slot words are owed, so B's slot debt stays at 47 words or less and B's
  // line keeps its rate. At N = 1,024 the markers hold the debt near 16 words, so few resends leave in the window.
  task automatic test_nack_one_way();
    bit up;
    int buffers[8];
    int period_log2 = 10;
    int window = 12000;
    longint nacks0, events0;
    int debt_worst = 0;
    int debt_now;
    int debt_before;
    int limit;
    longint stop;
    watchdog_limit = 400000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    void'(equal_buffers(TRIP_BUFFER_UNITS, buffers));
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_NACK, 32'(ONE_WAY_RESEND));
    load(driver_b, "jumbo.pcap", (window + 3 * int'(5.44 * real'(1 << period_log2)) + 4 * ONE_WAY_RESEND) / 600 + 8);
    cycles_a(2000);

    // Lose one codeword of A's idle line. The first NACK asks for slots whatever is owed, so the bound is the higher
    // of the resend limit and the debt before it plus its 32 words.
    debt_before = int'(bd_model_stat(1, STAT_SLOT_DEBT));
    limit = debt_before + 32 > ONE_WAY_DEBT_LIMIT ? debt_before + 32 : ONE_WAY_DEBT_LIMIT;
    nacks0 = bd_model_stat(1, STAT_NACK_MSGS);
    events0 = bd_model_stat(0, STAT_NACK_EVENTS);
    $display("[%0d] losing a codeword of A's idle line", cycle);
    uncorrectable_once(0);
    for (int i = 0; i < 200; i++) begin
      @(posedge clk_a);
      debt_now = int'(bd_model_stat(1, STAT_SLOT_DEBT));
      if (debt_now > debt_worst) debt_worst = debt_now;
    end
    check(bd_model_stat(1, STAT_NACK_MSGS) > nacks0, "B sent a NACK for the lost codeword");
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0, "A had nothing to replay");

    // Wait two resend periods, then measure B's rate while the NACK stays outstanding
    for (int i = 0; i < 2 * ONE_WAY_RESEND; i++) begin
      @(posedge clk_a);
      debt_now = int'(bd_model_stat(1, STAT_SLOT_DEBT));
      if (debt_now > debt_worst) debt_worst = debt_now;
    end
    rate_arm(period_log2, window);
    stop = cycle + longint'(real'(window) * 1.5) + 4 * int'(5.44 * real'(1 << period_log2));
    while (bd_model_stat(1, STAT_RATE_DONE) == 0 && cycle < stop) begin
      @(posedge clk_a);
      debt_now = int'(bd_model_stat(1, STAT_SLOT_DEBT));
      if (debt_now > debt_worst) debt_worst = debt_now;
    end
    $display("[%0d] B's NACK sent %0d times while it stayed outstanding, slot debt on B's line %0d words before it and at most %0d after, %0d NACKs taken by A",
             cycle, bd_model_stat(1, STAT_NACK_MSGS) - nacks0, debt_before, debt_worst,
             bd_model_stat(0, STAT_NACK_EVENTS) - events0);
    check(driver_b.pending() > 0, "B still had 9,216-byte frames queued");
    report_line_rate(1, "B TX line");
    measured("slot debt on B's line with an outstanding NACK", real'(debt_worst), real'(limit), 1, "words");

    // Drain and check delivery
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    settle(3 * RETRY_TIMEOUT);
    finish_retry(0, 1, 1);
    check_credit(credit_ba);
  endtask

  // Model statistics of messages per beat, and the partner's event counter of message words dropped at the MAC
  // receiver because another message word of the same block position came in the same cycle
  localparam int STAT_MSG_BEAT_MOST = 217;
  localparam int STAT_MSG_BEATS_THREE = 218;
  localparam int STAT_MSG_BLOCKS_SHARED = 220;
  localparam int EVENT_RX_MSG_DROP = 7;

  // Three messages in one beat. Three classes of A stay low with busy clients while B sends 9,216-byte frames, so
  // B's counts are urgent and ask for slots, and each slot beat can carry the counts queued while it forms. Runs of
  // uncorrectable codewords from A to B add NACK copies to B's slot beats. Every message word that B places must
  // be taken by A's MAC receiver, so A drops none.
  task automatic test_msg_three();
    bit up;
    int buffers[8];
    bd_top_class_driver driver;
    int period_log2 = 10;
    int window = 12000;
    longint drops_a0, drops_b0, drops_a1, drops_b1;
    longint three0;
    watchdog_limit = 400000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("window=%d", window));
    buffers = LOW_BUFFERS;
    start_link(1, 1, period_log2, buffers, up);
    if (!up) return;
    for (int c = 0; c < 8; c++) sched_back_buffer(c, 512);
    regs_b.apb.write(BD_REG_CBF_DEADLINE, 32'(SCHED_DEADLINE));
    driver = class_driver_a();
    sched_load(driver, "mixed.pcap", window / 1200 + 6, 8'hFF);
    load(driver_b, "jumbo.pcap", window / 600 + 8);
    cycles_a(2000);
    event_read(regs_a, EVENT_RX_MSG_DROP, drops_a0);
    event_read(regs_b, EVENT_RX_MSG_DROP, drops_b0);
    three0 = bd_model_stat(1, STAT_MSG_BEATS_THREE);

    // Lose runs of A's codewords through the window, so that B's NACKs meet its urgent counts
    for (int round = 0; round < window / 3000; round++) begin
      cycles_a(2500);
      bd_model_damage(0, DMG_RANDOM, 16, 24, 1, 0);
      cycles_a(27);
      bd_model_damage(0, DMG_RANDOM, 0, 0, 1, 0);
    end
    cycles_a(500);
    event_read(regs_a, EVENT_RX_MSG_DROP, drops_a1);
    event_read(regs_b, EVENT_RX_MSG_DROP, drops_b1);
    $display("[%0d] B's line: %0d beats with three or more MSG words, at most %0d in one beat; A's line at most %0d; message words dropped by A's MAC receiver %0d, by B's %0d",
             cycle, bd_model_stat(1, STAT_MSG_BEATS_THREE) - three0, bd_model_stat(1, STAT_MSG_BEAT_MOST),
             bd_model_stat(0, STAT_MSG_BEAT_MOST), drops_a1 - drops_a0, drops_b1 - drops_b0);
    check(bd_model_stat(1, STAT_MSG_BEATS_THREE) > three0, "B placed three messages in one beat");
    for (int dir = 0; dir < 2; dir++)
      check(bd_model_stat(dir, STAT_MSG_BLOCKS_SHARED) == 0,
            $sformatf("%s line: never more than one MSG word in a block (%0d blocks with more)", dir == 0 ? "A's" : "B's",
                      bd_model_stat(dir, STAT_MSG_BLOCKS_SHARED)));
    check(drops_a1 == drops_a0, $sformatf("A's MAC receiver dropped no message word of B's (%0d dropped)",
                                          drops_a1 - drops_a0));
    check(drops_b1 == drops_b0, $sformatf("B's MAC receiver dropped no message word of A's (%0d dropped)",
                                          drops_b1 - drops_b0));

    // Drain and check credit and delivery
    driver_b.frames = driver_b.frames[0:driver_b.next_head];
    for (int c = 0; c < 8; c++) if (driver.queues[c].size() > 2) driver.queues[c] = driver.queues[c][0:1];
    for (int i = 0; i < 400 && driver.class_pending() > 0; i++) cycles_a(100);
    check(driver.class_pending() == 0, $sformatf("A client sent every frame (%0d left)", driver.class_pending()));
    settle(3 * RETRY_TIMEOUT);
    finish_retry(1, 1, 1);
    report_retry_latency(0);
    check_credit(credit_ab);
    check_credit(credit_ba);
  endtask

  function automatic bit sched_test_known(input string name);
    case (name)
      "sched_lost_busy", "sched_refresh_jumbo", "sched_low_age", "sched_low_small", "sched_slow_jumbo",
          "sched_nack_burst", "sched_nack_debt", "sched_wrap_full", "sched_ack_age", "ack_round_trip",
          "ack_round_trip_budget", "credit_low_three", "nack_one_way",
          "msg_three":
      return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_sched_test(input string name);
    case (name)
      "sched_lost_busy": test_sched_lost_busy();
      "sched_refresh_jumbo": test_sched_refresh_jumbo();
      "sched_low_age": test_sched_low_age();
      "sched_low_small": test_sched_low_small();
      "sched_slow_jumbo": test_sched_slow_jumbo();
      "sched_nack_burst": test_sched_nack_burst();
      "sched_nack_debt": test_sched_nack_debt();
      "sched_wrap_full": test_sched_wrap_full();
      "sched_ack_age": test_sched_ack_age();
      "ack_round_trip": test_ack_round_trip(0);
      "ack_round_trip_budget": test_ack_round_trip(1);
      "credit_low_three": test_credit_low_three();
      "nack_one_way": test_nack_one_way();
      "msg_three": test_msg_three();
      default: check(0, {"known test name ", name});
    endcase
  endtask
