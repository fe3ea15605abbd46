// Retry and credit parts of the testbench

  // Model statistics of the retry view
  localparam int STAT_DELIVERED = 50;
  localparam int STAT_ORDER_ERRORS = 51;
  localparam int STAT_LINE_DUP = 52;
  localparam int STAT_LINE_FUTURE = 53;
  localparam int STAT_RX_RETRY = 54;
  localparam int STAT_LINE_REPLAYS = 55;
  localparam int STAT_LINE_ABORTS = 56;
  localparam int STAT_NACK_EVENTS = 57;
  localparam int STAT_NACK_LAT_MAX = 58;
  localparam int STAT_NACK_LAT_COUNT = 59;
  localparam int STAT_REPLAY_LAT_MAX = 60;
  localparam int STAT_REPLAY_LAT_COUNT = 61;
  localparam int STAT_REPLAY_MISSING = 62;
  localparam int STAT_CLIENT_MISSING = 63;
  localparam int STAT_NACK_FIRST_HIT = 64;
  localparam int STAT_LOST_UPDATES = 65;
  localparam int STAT_TX_INITS = 66;
  localparam int STAT_INIT_ACKS = 67;
  localparam int STAT_REPLAYS_DAMAGED = 68;
  localparam int STAT_REPLAY_LAT_FIRST_MAX = 69;
  localparam int STAT_PULSES = 70;
  localparam int STAT_PULSES_OPEN = 71;
  localparam int STAT_RX_INITS = 72;
  localparam int STAT_SKIPPED_AT_DROP = 73;
  localparam int STAT_WINDOW_ERRORS = 74;
  localparam int STAT_ACKS = 75;
  localparam int STAT_MARKERS = 76;
  localparam int STAT_RATE_DONE = 77;
  localparam int STAT_RATE_WORDS = 78;
  localparam int STAT_RATE_BYTES = 79;
  localparam int STAT_RATE_FRAMES = 80;
  localparam int STAT_STAMP_PAIRS = 81;
  localparam int STAT_STAMP_REPLAY_ERRORS = 82;
  localparam int STAT_STAMP_UNPAIRED = 83;
  localparam int STAT_STAMP_PAIR_SPREAD = 84;
  localparam int STAT_STAMP_REPLAYED = 85;
  localparam int STAT_RATE_DIC = 87;
  localparam int STAT_REWINDS = 88;
  localparam int STAT_MSG_SENT = 89;
  localparam int STAT_NACK_MSGS = 90;
  localparam int STAT_UNACKED = 91;
  localparam int STAT_ONCE_LEFT = 92;
  localparam int STAT_EMPTY_FRAMES = 93;
  localparam int STAT_INIT_WORDS = 94;
  localparam int STAT_RATE_DEBT = 95;
  localparam int STAT_OWED = 96;
  localparam int STAT_TX_BANK = 100;
  localparam int STAT_RX_BANK = 120;
  localparam int STAT_CREDIT_LINE = 140;
  localparam int STAT_CREDIT_UPDATES = 150;
  localparam int STAT_SLOT_WORDS = 160;
  localparam int STAT_SLOT_MSGS = 161;
  localparam int STAT_SLOT_BEATS = 162;
  localparam int STAT_SLOT_OFF_WORD1 = 163;
  localparam int STAT_RATE_SLOT_WORDS = 164;
  localparam int STAT_RATE_SLOT_MSGS = 165;
  localparam int STAT_RATE_SLOT_BEATS = 166;
  localparam int STAT_RATE_GAP_EXTRA = 167;
  localparam int STAT_RATE_SLOT_OFF_WORD1 = 168;

  localparam int DMG_MSG_WORD = 6;

  localparam int UNIT_BYTES = 256;
  localparam int MAX_UNITS = 36;

  // Credit units of a frame of a given client length
  function automatic int frame_units(input int client_len);
    int line_len = (client_len < 60 ? 60 : client_len) + 4;
    return (line_len + UNIT_BYTES - 1) / UNIT_BYTES;
  endfunction

  // Credit units that the receiver counts for a frame. A frame longer than 9,212 bytes is cut at 9,216 line bytes,
  // and the ERROR word that ends a bad frame carries none of its last L mod 8 bytes.
  function automatic int sent_units(input int client_len, input bit bad);
    int line_len = (client_len < 60 ? 60 : client_len) + 4;
    if (line_len > 9216) line_len = 9216;
    if (bad || client_len > 9212) line_len = line_len / 8 * 8;
    return (line_len + UNIT_BYTES - 1) / UNIT_BYTES;
  endfunction

  // Client of one direction: charges what the sender takes, holds what the receiver delivers, releases it, and
  // checks the credit invariant every cycle
  class bd_top_credit;
    virtual bd_top_if tx_vif;
    virtual bd_top_if rx_vif;
    int dir;
    int tx_buf[8];
    int rx_buf[8];
    int release_delay[8];
    bit release_hold[8];
    bit checking;

    // Sender side
    bit tx_open;
    bit tx_old;
    int tx_cls;
    int tx_len;
    longint charged[8];
    longint starts[8];
    int gated_cycles[8];

    // Receiver side
    bit rx_open;
    int rx_cls;
    int rx_len;
    longint delivered[8];
    longint released[8];
    int occupancy[8];
    int max_occupancy[8];
    longint release_due[8][$];
    int release_units[8][$];
    bit release_old[8][$];
    int old_left[8];
    int next_class;
    longint cycle_count;

    // Session of this direction as seen on the lines
    longint session_inits;
    longint session_acks;
    bit session_pending;
    longint pending_since;
    bit stale[8];
    int rebases;

    // Findings
    int no_credit_starts;
    int overflows;
    int invariant_errors;
    int reports;

    function new(virtual bd_top_if tx_vif, virtual bd_top_if rx_vif, int dir);
      this.tx_vif = tx_vif;
      this.rx_vif = rx_vif;
      this.dir = dir;
      for (int c = 0; c < 8; c++) begin
        tx_buf[c] = 128;
        rx_buf[c] = 128;
        release_delay[c] = 8;
      end
    endfunction

    function void note(input string text);
      if (reports++ < 20) $display("credit %s: %s", dir == 0 ? "A to B" : "B to A", text);
    endfunction

    // Count seen on the line for class c, mod 2^16
    function int line_count(input int c);
      longint v = bd_model_stat(dir, STAT_CREDIT_LINE + c);
      return v < 0 ? 0 : int'(v);
    endfunction

    // Signed difference of two cumulative counts mod 2^16
    function int diff16(input longint a, input longint b);
      int d = int'((a - b) & 16'hFFFF);
      return d >= 32768 ? d - 65536 : d;
    endfunction

    // Start the accounting of a new session. The sender's charged count restarts at 0, and the receiver's
    // released count becomes released less delivered, so what the client still holds stays in flight. A frame
    // open at the sender belongs to the old session and is not refunded.
    function void rebase();
      for (int c = 0; c < 8; c++) begin
        charged[c] = 0;
        released[c] = diff16(released[c], delivered[c]);
        delivered[c] = 0;
        stale[c] = 1;
      end
      tx_old = tx_open;
      rebases++;
      note($sformatf("new session, counts rebased (%0d)", rebases));
    endfunction

    // Rebase once the new session's INIT_ACK is on the line, because the receiver has taken the INIT and ended
    // any frame open at the drop by then, and the sender has not started a frame of the new session yet
    function void follow_session();
      longint inits = bd_model_stat(dir, STAT_RX_INITS);
      longint acks = bd_model_stat(dir, STAT_INIT_ACKS);
      if (inits != session_inits) begin
        session_inits = inits;
        session_acks = acks;
        session_pending = 1;
        pending_since = cycle_count;
      end

      // A frame left open at the drop would hold the rebase back for ever
      if (session_pending && checking && cycle_count - pending_since == 5000) begin
        invariant_errors++;
        note("no rebase 5,000 cycles after a new INIT");
      end
      if (session_pending && acks != session_acks && !rx_open) begin
        session_pending = 0;
        rebase();
      end
      for (int c = 0; c < 8; c++)
        if (stale[c] && !session_pending && bd_model_stat(dir, STAT_CREDIT_LINE + c) >= 0) stale[c] = 0;
    endfunction

    function int held(input int c);
      if (stale[c] || session_pending) return 0;
      return tx_buf[c] - diff16(charged[c], line_count(c));
    endfunction

    // Every accepted client start must find at least one maximum frame of credit
    task watch_tx();
      forever begin
        @(posedge tx_vif.clk);
        if (!tx_vif.rst_n) begin
          tx_open = 0;
          tx_old = 0;
          continue;
        end
        // Every class is closed from reset until its first count of the session, so gating counts from then on
        if (checking) for (int c = 0; c < 8; c++) if (!tx_vif.tx_credit_ok[c]) gated_cycles[c]++;
        if (!(tx_vif.tx_valid && tx_vif.tx_ready)) continue;
        for (int s = 0; s < 8; s++) begin
          if (tx_vif.tx_sop[s]) begin
            tx_open = 1;
            tx_cls = int'(tx_vif.tx_class[3*s+:3]);
            tx_len = 0;
            starts[tx_cls]++;
            if (checking && held(tx_cls) < MAX_UNITS) begin
              no_credit_starts++;
              note($sformatf("class %0d started a frame holding %0d units", tx_cls, held(tx_cls)));
            end
            charged[tx_cls] += MAX_UNITS;
          end
          if (!tx_open) continue;
          tx_len += tx_vif.tx_eop[s] ? 16 - int'(tx_vif.tx_empty[4*s+:4]) : 16;
          if (tx_vif.tx_eop[s]) begin
            if (!tx_old) charged[tx_cls] -= MAX_UNITS - sent_units(tx_len, tx_vif.tx_err[s]);
            tx_open = 0;
            tx_old = 0;
          end
        end
      end
    endtask

    // Hold every frame delivered with a status other than RETRY, release it later, and check the buffer
    task watch_rx();
      rx_vif.cr_release_valid <= 1'b0;
      forever begin
        bit found = 0;
        @(posedge rx_vif.clk);
        rx_vif.cr_release_valid <= 1'b0;
        if (!rx_vif.rst_n) begin
          // The port forgets the open frame and its counts, and what the client holds now predates the reset
          rx_open = 0;
          for (int c = 0; c < 8; c++) begin
            foreach (release_old[c][i]) release_old[c][i] = 1;
            old_left[c] = release_old[c].size();
            delivered[c] = released[c];
          end
          continue;
        end
        if (rx_vif.rx_valid) begin
          for (int s = 0; s < 8; s++) begin
            if (rx_vif.rx_sop[s]) begin
              rx_open = 1;
              rx_cls = int'(rx_vif.rx_class[3*s+:3]);
              rx_len = 0;
            end
            if (!rx_open) continue;
            rx_len += rx_vif.rx_eop[s] ? 16 - int'(rx_vif.rx_empty[4*s+:4]) : 16;
            if (rx_vif.rx_eop[s]) begin
              int units = (rx_len + UNIT_BYTES - 1) / UNIT_BYTES;
              rx_open = 0;
              if (int'(rx_vif.rx_status[3*s+:3]) == int'(BD_ST_RETRY)) continue;
              delivered[rx_cls] += units;
              occupancy[rx_cls] += units;
              if (occupancy[rx_cls] > max_occupancy[rx_cls]) max_occupancy[rx_cls] = occupancy[rx_cls];
              if (occupancy[rx_cls] > rx_buf[rx_cls]) begin
                overflows++;
                note($sformatf("class %0d buffer holds %0d units, more than its %0d", rx_cls, occupancy[rx_cls],
                               rx_buf[rx_cls]));
              end
              release_due[rx_cls].push_back(cycle_count + release_delay[rx_cls]);
              release_units[rx_cls].push_back(units);
              release_old[rx_cls].push_back(0);
            end
          end
        end

        // Release every due frame of one class a cycle, up to 255 units, round robin over classes. Minimum
        // frames arrive at 1.4 a cycle, so one frame a cycle would fall behind.
        for (int k = 0; k < 8 && !found; k++) begin
          int c = (next_class + k) % 8;
          int units = 0;
          if (release_hold[c] || release_due[c].size() == 0 || release_due[c][0] > cycle_count) continue;
          found = 1;
          next_class = (c + 1) % 8;
          while (release_due[c].size() > 0 && release_due[c][0] <= cycle_count && units + release_units[c][0] <= 255) begin
            units += release_units[c][0];
            occupancy[c] -= release_units[c][0];
            if (release_old[c][0]) old_left[c]--;
            else released[c] += release_units[c][0];
            void'(release_due[c].pop_front());
            void'(release_units[c].pop_front());
            void'(release_old[c].pop_front());
          end
          rx_vif.cr_release_valid <= 1'b1;
          rx_vif.cr_release_class <= 3'(c);
          rx_vif.cr_release_units <= 8'(units);
        end

        // Drained once no frame from before a core reset is left, after its release was presented
        for (int c = 0; c < 8; c++) rx_vif.cr_drained[c] <= old_left[c] == 0;
        cycle_count++;
        follow_session();
        check_invariant();
      end
    endtask

    // Per class, held is the buffer less the flight, and the flight is frames on the way, frames in the client and
    // releases not yet reported, none of them negative, so held never goes below zero
    function void check_invariant();
      if (!checking || session_pending) return;
      for (int c = 0; c < 8; c++) begin
        int line = line_count(c);
        int in_flight = diff16(charged[c], line);
        int transit = diff16(charged[c], delivered[c]);
        int unreported = diff16(released[c], line);
        int holding = diff16(delivered[c], released[c]);
        bit ok = transit >= 0 && unreported >= 0 && in_flight <= tx_buf[c] && holding <= rx_buf[c];
        if (stale[c]) continue;
        if (!ok) begin
          invariant_errors++;
          note($sformatf("class %0d: in flight %0d (frames on the way %0d, in the client %0d, releases not reported %0d), held %0d, buffer %0d",
                         c, in_flight, transit, holding, unreported, tx_buf[c] - in_flight, tx_buf[c]));
        end
      end
    endfunction

    function int waiting();
      int n = 0;
      for (int c = 0; c < 8; c++) n += release_due[c].size();
      return n;
    endfunction

    task run();
      fork
        watch_tx();
        watch_rx();
      join_none
    endtask
  endclass

  // Client TX driver with a queue per class, so that a gated class does not block the others
  class bd_top_class_driver extends bd_top_driver;
    bd_top_frame queues[8][$];
    int open_cls;
    int open_offset;
    int next_open_cls;
    int next_open_offset;
    int rotate;
    int next_rotate;
    int end_class[8];
    longint class_sent[8];

    function new(virtual bd_top_if vif, int dir);
      super.new(vif, dir);
      open_cls = -1;
      obey_credit = 1;
    endfunction

    function void add_class(bd_top_frame f);
      queues[f.cls].push_back(f);
    endfunction

    function int class_pending();
      int n = 0;
      for (int c = 0; c < 8; c++) n += queues[c].size();
      return n;
    endfunction

    // Next beat: the open frame first, then new frames of classes with credit in turn
    function void build_class(output logic [1023:0] data, output logic [7:0] sop, output logic [7:0] eop,
                              output logic [31:0] empty, output logic [23:0] cls, output bit any);
      int oc = open_cls;
      int oo = open_offset;
      int r = rotate;
      int sops = 0;
      int eops = 0;
      int used[8] = '{default: 0};
      data = '0;
      sop = '0;
      eop = '0;
      empty = '0;
      cls = '0;
      any = 0;
      end_class = '{default: -1};
      for (int s = 0; s < 8; s++) begin
        bd_top_frame f;
        int n;
        if (oc < 0) begin
          if (sops == 2) break;
          for (int k = 0; k < 8 && oc < 0; k++) begin
            int c = (r + k) % 8;
            if (queues[c].size() > used[c] && vif.tx_credit_ok[c]) oc = c;
          end
          if (oc < 0) break;
          r = (oc + 1) % 8;
          oo = 0;
          sops++;
          sop[s] = 1'b1;
          cls[3*s+:3] = 3'(oc);
        end
        f = queues[oc][used[oc]];
        n = f.bytes.size() - oo;
        if (n > 16) n = 16;
        for (int k = 0; k < n; k++) data[128*s+8*k+:8] = f.bytes[oo+k];
        any = 1;
        oo += n;
        if (oo == f.bytes.size()) begin
          eop[s] = 1'b1;
          empty[4*s+:4] = 4'(16 - n);
          end_class[s] = oc;
          used[oc]++;
          eops++;
          oc = -1;
          if (eops == 2) break;
        end
      end
      next_open_cls = oc;
      next_open_offset = oo;
      next_rotate = r;
    endfunction

    task run_class();
      logic [1023:0] data;
      logic [7:0] sop, eop;
      logic [31:0] empty;
      logic [23:0] cls;
      bit any;
      vif.tx_valid <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (open_cls >= 0) void'(queues[open_cls].pop_front());
          open_cls = -1;
          in_frame = 0;
          vif.tx_valid <= 1'b0;
          continue;
        end
        if (vif.tx_valid && vif.tx_ready) begin
          accepted();
          for (int s = 0; s < 8; s++)
            if (vif.tx_eop[s] && end_class[s] >= 0) begin
              void'(queues[end_class[s]].pop_front());
              class_sent[end_class[s]]++;
            end
          open_cls = next_open_cls;
          open_offset = next_open_offset;
          rotate = next_rotate;
        end else if (vif.tx_valid) begin
          continue;
        end
        build_class(data, sop, eop, empty, cls, any);
        vif.tx_valid <= any;
        vif.tx_data <= data;
        vif.tx_sop <= sop;
        vif.tx_eop <= eop;
        vif.tx_err <= '0;
        vif.tx_empty <= empty;
        vif.tx_class <= cls;
        vif.tx_ts_req <= '0;
        vif.tx_ts_tag <= '0;
      end
    endtask
  endclass
