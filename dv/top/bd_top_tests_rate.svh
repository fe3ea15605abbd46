// MAC rate with a NACK resent

  import "DPI-C" function void bd_model_rate_debt_free(
    input int dir,
    input int markers
  );

  // Marker debt that the model's window of earlier tests would add back over the same START words
  localparam int STAT_RATE_MARKER_DEBT = 400;

  localparam int RATE_RESEND = 604;
  localparam int RATE_TIMEOUT_MAX = (1 << BD_LLR_REPLAY_TIMEOUT_W) - 1;
  localparam int RATE_BUFFER_UNITS = 1024;
  localparam int RATE_QUEUE_LOW = 3000;

  // A resend adds 32 slot words, which frames of 64 to 71 bytes pay back within about 100 cycles, so a resend must
  // leave at least once in every 1,000 cycles while the NACK stays outstanding
  localparam int RATE_RESEND_SPAN = 1000;

  int rate_client_bytes = 60;
  int rate_queued = 0;

  // Lengthen the IPv4 and UDP headers of a frame by extra bytes, with a new header checksum and no UDP checksum
  function automatic void rate_udp_length(input bd_top_frame f, input int extra);
    int total = (int'(f.bytes[16]) << 8 | int'(f.bytes[17])) + extra;
    int udp = (int'(f.bytes[38]) << 8 | int'(f.bytes[39])) + extra;
    int sum = 0;
    f.bytes[16] = 8'(total >> 8);
    f.bytes[17] = 8'(total);
    f.bytes[38] = 8'(udp >> 8);
    f.bytes[39] = 8'(udp);
    f.bytes[24] = 8'h00;
    f.bytes[25] = 8'h00;
    f.bytes[40] = 8'h00;
    f.bytes[41] = 8'h00;
    for (int k = 14; k < 34; k += 2) sum += int'(f.bytes[k]) << 8 | int'(f.bytes[k+1]);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    f.bytes[24] = 8'(~sum >> 8);
    f.bytes[25] = 8'(~sum);
  endfunction

  // Queue client frames of one length, or of 60 to 67 bytes in turn when the length is 0. Each is a 60-byte IPv4 UDP
  // frame of min64.pcap with its UDP payload extended, so that tshark finds no trailer.
  task automatic rate_queue_short(input int length);
    int count = bd_pcap_load({CASES, "/min64.pcap"});
    for (int i = 0; i < count; i++) begin
      bd_top_frame f = new();
      int extra;
      f.bytes = new[length > 0 ? length : 60 + rate_queued % 8];
      extra = f.bytes.size() - 60;
      foreach (f.bytes[k]) f.bytes[k] = k < 60 ? 8'(bd_pcap_byte(i, k)) : 8'(7 * k + rate_queued);
      if (extra > 0) rate_udp_length(f, extra);
      f.cls = rate_queued % 8;
      driver_b.add(f);
      rate_queued++;
    end
  endtask

  // Keep B's client queue full with the frames of the phase
  task automatic rate_top_up();
    while (driver_b.pending() < RATE_QUEUE_LOW) rate_queue_short(rate_client_bytes);
  endtask

  // Drop the frames that B's client has not started. A slice past the end of the queue crashes the simulator.
  task automatic rate_trim();
    if (driver_b.next_head + 1 < driver_b.frames.size()) driver_b.frames = driver_b.frames[0:driver_b.next_head];
  endtask

  // Switch B's client to the frames of the next phase and let the old ones leave the line
  task automatic rate_switch(input int client_bytes);
    rate_trim();
    rate_client_bytes = client_bytes;
    rate_top_up();
    for (int i = 0; i < 30; i++) begin
      cycles_a(100);
      rate_top_up();
    end
  endtask

  // A frame costs its length plus 20 bytes and deleted IDLE words pay back marker beats and slot words, so 400 Gb/s
  // means 8 frame bytes per line word between two STARTs at which no debt is owed
  task automatic rate_phase(input string what, input int period_log2, input int markers);
    longint nacks0 = bd_model_stat(1, STAT_NACK_MSGS);
    longint start = cycle;
    longint stop = cycle + longint'(real'(markers + 3) * 5.44 * real'(1 << period_log2)) + 2000;
    longint nacks;
    longint words, marker_words, bytes;
    $display("[%0d] %s: counting B's rate over %0d marker periods", cycle, what, markers);
    rate_markers = markers;
    bd_model_rate_debt_free(1, markers);
    while (bd_model_stat(1, STAT_RATE_DONE) == 0 && cycle < stop) begin
      cycles_a(100);
      rate_top_up();
    end
    nacks = bd_model_stat(1, STAT_NACK_MSGS) - nacks0;
    $display("[%0d] %s: B sent its outstanding NACK %0d times in %0d cycles", cycle, what, nacks, cycle - start);
    check(driver_b.pending() > 0, $sformatf("%s: B's client still had frames queued", what));
    if (bd_model_stat(1, STAT_RATE_DONE) == 0) begin
      check(0, $sformatf("%s: rate window closed at a START with no debt owed", what));
      return;
    end
    report_line_rate(1, {what, ", B TX line"});
    report_slots(1, {what, ", B TX line"});

    // Show the figure with only the marker debt carried across the window, which charges it every slot word
    words = bd_model_stat(1, STAT_RATE_WORDS);
    marker_words = words + bd_model_stat(1, STAT_RATE_MARKER_DEBT);
    bytes = bd_model_stat(1, STAT_RATE_BYTES) + bd_model_stat(1, STAT_RATE_DIC);
    if (marker_words > 0)
      $display("[%0d] %s: %0.6f Gb/s with only the marker debt carried across the window", cycle, what,
               real'(bytes) * 400.0 / (8.0 * real'(marker_words)));
    check(nacks * RATE_RESEND_SPAN >= cycle - start,
          $sformatf("%s: B resent its NACK at least once in every %0d cycles (%0d in %0d cycles)", what,
                    RATE_RESEND_SPAN, nacks, cycle - start));
  endtask

  // One-way traffic from B at minimum gap over eight classes while B's NACK stays outstanding. A's client is idle
  // and one codeword of A's line is lost, so B sends a NACK whose E is A's next number. A has nothing to replay and
  // E never advances, so B resends the NACK every LLR_NACK.RESEND cycles. A acknowledges every frame of B's. Credits
  // are off, because the case has a partner that returns ACKs only.
  task automatic test_nack_rate_short();
    bit up;
    int buffers[8];
    int period_log2 = 10;
    int markers = 12;
    int extra_markers = 4;
    longint events0;
    watchdog_limit = 2000000;
    void'($value$plusargs("period=%d", period_log2));
    void'($value$plusargs("markers=%d", markers));
    void'($value$plusargs("extra_markers=%d", extra_markers));
    void'(equal_buffers(RATE_BUFFER_UNITS, buffers));
    $display("[%0d] marker period %0d codewords, retry on, credits off, NACK resend %0d cycles, replay timeout %0d",
             cycle, 1 << period_log2, RATE_RESEND, RATE_TIMEOUT_MAX);
    start_link(1, 0, period_log2, buffers, up);
    if (!up) return;
    regs_b.apb.write(BD_REG_LLR_REPLAY, 32'(RATE_TIMEOUT_MAX));
    regs_b.apb.write(BD_REG_LLR_NACK, 32'(RATE_RESEND));
    bd_model_slot_window(1, TXLAT_NEAR_CYCLES);
    slot_watch = 1;

    // Start B's client on 60-byte frames
    rate_switch(60);

    // Lose one codeword of A's idle line, then let the resends run
    events0 = bd_model_stat(0, STAT_NACK_EVENTS);
    $display("[%0d] losing a codeword of A's idle line", cycle);
    uncorrectable_once(0);
    for (int i = 0; i < 2 * RATE_RESEND / 100; i++) begin
      cycles_a(100);
      rate_top_up();
    end
    check(bd_model_stat(1, STAT_NACK_MSGS) > 0, "B sent a NACK for the lost codeword");

    // Count the rate with 64-byte line frames, then 65-byte ones and 64 to 71 bytes in turn. With longer frames the
    // resends keep some slot debt owed throughout, so no START shows a line free of debt.
    rate_phase("64-byte frames", period_log2, markers);
    if (extra_markers > 0) begin
      rate_switch(61);
      rate_phase("65-byte frames", period_log2, extra_markers);
      rate_switch(0);
      rate_phase("frames of 64 to 71 bytes", period_log2, extra_markers);
    end
    $display("[%0d] A took %0d of B's NACKs", cycle, bd_model_stat(0, STAT_NACK_EVENTS) - events0);
    check(bd_model_stat(0, STAT_LINE_REPLAYS) == 0, "A had nothing to replay, so the NACK stayed outstanding");

    // Drain and check delivery and the TX latency of the whole run
    rate_trim();
    settle(3 * RETRY_TIMEOUT);
    slot_watch = 0;
    finish_retry(0, 1, 1);
    report_start_latency(1);
    check(start_lat(1, START_LAT_NEAR_COUNT) > 0,
          $sformatf("B took %0d frames within 8 beats of a NACK slot request", start_lat(1, START_LAT_NEAR_COUNT)));
    check(start_lat(1, START_LAT_COUNT) == bd_model_stat(1, STAT_CLIENT_FRAMES),
          $sformatf("B line: TX latency taken once for each of the %0d client frames (%0d taken)",
                    bd_model_stat(1, STAT_CLIENT_FRAMES), start_lat(1, START_LAT_COUNT)));
    measured("TX latency B with NACK slot beats, client beat to START header on lanes",
             real'(start_lat(1, START_LAT_MAX)), 24.0, 1, "cycles");
  endtask

  function automatic bit rate_test_known(input string name);
    return name == "nack_rate_short";
  endfunction

  task automatic run_rate_test(input string name);
    case (name)
      "nack_rate_short": test_nack_rate_short();
      default: check(0, {"known test name ", name});
    endcase
  endtask
