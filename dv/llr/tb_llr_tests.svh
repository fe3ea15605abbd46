  // Retry unit tests, one per run, chosen with +test=

  task automatic fill_window(int limit);
    int t0 = cyc;
    int last = -1;
    int quiet = 0;
    k_pr_ack_hold = 1;
    cl_traffic = 1;
    while (cyc - t0 < limit && quiet < 200) begin
      @(posedge clk);
      quiet = (sess_ids.size() == last) ? quiet + 1 : 0;
      last = sess_ids.size();
    end
    $display("progress cycle %0d: sender holds %0d frames in %0d beats", cyc, sess_ids.size() - txm.acked,
             buf_beats.size());
  endtask

  task automatic release_acks();
    k_pr_ack_hold = 0;
    pr_send_ack();
  endtask

  // NACK copies on the early path, the corrected path or both in one cycle; count the NACKs taken
  task automatic nack_copies(string what, int early_seq, int early_event, int corr_seq, int corr_event, int want);
    int taken_then = n_ev[1];
    if (early_seq >= 0) unit_push(lm_nack(early_seq & LM_SEQ_MASK, early_event & 8'hFF), 3, 1);
    if (corr_seq >= 0) unit_push(lm_nack(corr_seq & LM_SEQ_MASK, corr_event & 8'hFF), 3, 0);
    wait_cycles(700);
    $display("progress cycle %0d: %s, %0d NACKs taken", cyc, what, n_ev[1] - taken_then);
    check(n_ev[1] - taken_then == want, $sformatf("%s: %0d NACKs taken where %0d are due", what, n_ev[1] - taken_then, want));
  endtask

  task automatic randomize_knobs();
    k_size_mode = $urandom_range(0, 3);
    k_rx_size_mode = $urandom_range(0, 3);
    k_client_pct = $urandom_range(60, 100);
    k_gap_pct = $urandom_range(0, 30);
    k_mtx_ready_pct = $urandom_range(40, 100);
    k_pcs_ready_pct = $urandom_range(20, 100);
    k_rx_pct = $urandom_range(50, 100);
    k_line_delay = $urandom_range(10, 120);
    k_early_delay = $urandom_range(4, 30);
    k_corr_delay = k_early_delay + $urandom_range(0, 60);
    k_back_delay = $urandom_range(10, 100);
    k_line_poison = $urandom_range(0, 15);
    k_line_lost = $urandom_range(0, 8);
    k_ack_loss = $urandom_range(0, 300);
    k_nack_early_loss = $urandom_range(0, 500);
    k_nack_corr_loss = $urandom_range(0, 500);
    k_nack_dup = $urandom_range(0, 500);
    k_nack_stale = $urandom_range(0, 300);
    k_nack_damage = $urandom_range(0, 60);
    k_rx_poison = $urandom_range(0, 15);
    k_rx_fcs = $urandom_range(0, 8);
    k_rx_length = $urandom_range(0, 4);
    k_rx_lost = $urandom_range(0, 8);
    k_rx_pulse = $urandom_range(0, 1);
    k_back_loss = $urandom_range(0, 200);
    k_pr_ack_frames = $urandom_range(1, 16);
    k_pr_ack_time = $urandom_range(16, 200);
    cfg_llr_ack_frames = 8'($urandom_range(1, 32));
    cfg_llr_ack_time = 16'($urandom_range(16, 300));
    cfg_llr_refresh = 16'($urandom_range(300, 1200));
    cfg_cbf_deadline = 16'($urandom_range(8, 100));
  endtask

  task automatic lossy_knobs();
    k_ack_loss = 150;
    k_nack_early_loss = 300;
    k_nack_corr_loss = 300;
    k_nack_dup = 300;
    k_nack_stale = 200;
    k_nack_damage = 40;
    k_line_poison = 8;
    k_line_lost = 4;
    k_rx_poison = 8;
    k_rx_fcs = 4;
    k_rx_length = 2;
    k_rx_lost = 4;
    k_rx_pulse = 1;
    k_back_loss = 100;
  endtask

  // Short partner frames, built a beat at a time in place of the partner sender's beats
  int short_rewinds = 0;
  int short_skips = 0;
  bit [5:0] short_statuses = '0;
  int short_stamps = 0;
  int short_dups_beat_max = 0;

  function automatic void short_clear();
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
    short_stamps = 0;
  endfunction

  // Add a partner frame of len bytes with the FCS
  function automatic int short_frame(int len, bit err);
    frame_t f;
    int id = ps_next_id++;
    f.len = len;
    f.cls = $urandom_range(0, 7);
    f.err = err;
    f.ts = chance(300);
    f.tag = 0;
    frames[id] = f;
    ps_ids.push_back(id);
    pst.next_new = ps_ids.size();
    return id;
  endfunction

  // Place partner frame abs from segment s with the given end status, and return the segment after it
  function automatic int short_send(int abs, int s, int status);
    int id = ps_ids[abs];
    int n = nsegs(frames[id].len);
    int last = s + n - 1;
    if (!ps_rc.exists(abs)) ps_rc[abs] = 0;
    ps_rc[abs]++;
    ps_starts++;
    nx_in_sop[s] = 1;
    nx_in_seq[12*s+:12] = 12'(abs);
    nx_in_replay[2*s+:2] = 2'(ps_rc[abs] - 1);
    nx_in_class[3*s+:3] = 3'(frames[id].cls);
    if (frames[id].ts && short_stamps < 2) begin
      nx_in_ts_valid[short_stamps] = 1;
      nx_in_ts_seg[3*short_stamps+:3] = 3'(s);
      nx_in_ts_time[80*short_stamps+:80] = {$urandom, $urandom, 16'($urandom)};
      short_stamps++;
    end
    for (int k = 0; k < n; k++) nx_in_data[128*(s+k)+:128] = seg_data(id, k);
    nx_in_eop[last] = 1;
    nx_in_empty[4*last+:4] = 4'(16 * n - frames[id].len);
    nx_in_status[3*last+:3] = 3'(status);
    short_statuses[status] = 1;
    return last + 1;
  endfunction

  // One beat of whole frames of one to three segments, most of one, from the partner's pointer,
  // which a NACK or the partner's timeout also moves
  function automatic void short_beat(int max_starts);
    int s = 0;
    int starts = 0;
    int abs;
    int len;
    int r;
    int status;
    short_clear();
    while (s < 8 && starts < max_starts) begin
      if (chance(120)) begin
        s++;
        continue;
      end

      // Repeat or skip a few numbers now and then, inside the window
      r = $urandom_range(0, 999);
      if (r < 20 && ps_p > pst.acked) begin
        ps_p = ps_p - $urandom_range(1, (ps_p - pst.acked) < 4 ? ps_p - pst.acked : 4);
        short_rewinds++;
      end else if (r < 25) begin
        ps_p = ps_p + $urandom_range(1, 2);
        short_skips++;
      end
      if (ps_p - pst.acked >= k_ps_window) break;
      while (ps_p >= ps_ids.size()) begin
        r = $urandom_range(0, 99);
        len = r < 70 ? $urandom_range(1, 16) : r < 90 ? $urandom_range(17, 32) : $urandom_range(33, 48);
        void'(short_frame(len, chance(400)));
      end
      abs = ps_p;
      if (s + nsegs(frames[ps_ids[abs]].len) > 8) break;

      // Line status: poisoned, FCS, length, ended by ABORT, or the frame's own
      r = $urandom_range(0, 999);
      if (r < 10) status = LM_ST_POISON;
      else if (r < 15) status = LM_ST_FCS;
      else if (r < 20) status = LM_ST_LENGTH;
      else if (r < 25) status = LM_ST_RETRY;
      else status = frames[ps_ids[abs]].err ? LM_ST_ERROR : LM_ST_OK;
      s = short_send(abs, s, status);
      ps_p++;
      starts++;
    end
    nx_in_valid = (starts > 0) || chance(20);
  endfunction

  task automatic run_test(string name);
    int seed;
    int first_seqs[2] = '{5, 2048};
    int t0;
    case (name)
      "basic": begin
        watchdog = 60000;
        bring_up();
        traffic(30000);
        drain(8000);
      end

      // Lost ACKs and NACKs, NACK copies twice and out of order, early path ahead of ACKs
      "lossy": begin
        watchdog = 80000;
        lossy_knobs();
        bring_up();
        traffic(50000);
        drain(20000);
      end

      // Several wraps of the sequence numbers both ways, with losses
      "wrap": begin
        watchdog = 60000;
        k_size_mode = 3;
        k_rx_size_mode = 3;
        k_gap_pct = 2;
        k_line_poison = 2;
        k_rx_poison = 2;
        k_ack_loss = 50;
        bring_up();
        traffic(25000);
        drain(10000);
        check(tx_sess == 1 && sess_ids.size() > 3 * 4096, $sformatf("only %0d frames sent", sess_ids.size()));
        check(ps_ids.size() > 2 * 4096, $sformatf("only %0d frames received", ps_ids.size()));
      end

      // NACK at sequence wrap with the window and replay buffer full, then a timeout replay of the full window
      "wrap_full": begin
        watchdog = 60000;
        k_size_mode = 3;
        k_gap_pct = 0;
        k_client_pct = 100;
        cfg_llr_replay_timeout = 20'd12000;
        bring_up();
        cl_traffic = 1;
        while (sess_ids.size() < 3000) @(posedge clk);
        fill_window(8000);
        check(sess_ids.size() - txm.acked >= LM_WINDOW - 2 || buf_beats.size() >= LM_BUF_BEATS - 1,
              "window or buffer not filled");
        wait_cycles(300);
        t0 = (txm.acked + 4095) & ~LM_SEQ_MASK;
        if (t0 >= sess_ids.size()) t0 = txm.acked + 1000;
        $display("progress cycle %0d: NACK for seq %0d with %0d frames outstanding", cyc, t0 & LM_SEQ_MASK,
                 sess_ids.size() - txm.acked);
        partner_nack(t0 & LM_SEQ_MASK);
        wait_cycles(4000);
        release_acks();
        wait_cycles(3000);
        fill_window(8000);
        $display("progress cycle %0d: waiting for the timeout", cyc);
        t0 = n_timeouts_model;
        while (n_timeouts_model == t0 && cyc < watchdog - 20000) @(posedge clk);
        wait_cycles(3000);
        release_acks();
        drain(10000);
        check(n_timeouts_model > 0, "no timeout replay");
      end

      // NACK taken while jumbo frames hold the replay buffer full, far inside the window
      "nack_buffer_full": begin
        int taken_then;
        int partner_next;
        watchdog = 60000;
        k_gap_pct = 0;
        k_client_pct = 100;
        k_check_acked = 1;
        cfg_llr_replay_timeout = 20'd30000;
        bring_up();

        // Fill the buffer with ACKs held
        cl_force_len = 9212;
        traffic(2000);
        fill_window(8000);
        check(buf_beats.size() >= LM_BUF_BEATS - 1, $sformatf("replay buffer holds %0d beats", buf_beats.size()));
        check(sess_ids.size() - txm.acked < LM_WINDOW / 2, $sformatf("%0d frames outstanding",
                                                                     sess_ids.size() - txm.acked));
        check(tx_valid && !tx_ready, "client not held by the full buffer");

        // Hold it full
        wait_cycles(500);
        check(buf_beats.size() >= LM_BUF_BEATS - 1, "replay buffer drained with ACKs held");

        // Send a NACK with the partner E
        partner_next = prx.expected & LM_SEQ_MASK;
        check(lm_diff(partner_next, txm.acked & LM_SEQ_MASK) < sess_ids.size() - txm.acked,
              $sformatf("partner E %0d outside the window", partner_next));
        $display("progress cycle %0d: NACK for seq %0d with %0d frames in %0d beats outstanding", cyc, partner_next,
                 sess_ids.size() - txm.acked, buf_beats.size());
        taken_then = n_ev[1];
        n_full_nacks = 0;
        partner_nack(partner_next);
        t0 = cyc;
        while (n_ev[1] == taken_then && cyc - t0 < 1000) @(posedge clk);
        check(n_ev[1] > taken_then, "NACK not taken");
        check(n_full_nacks > 0, "NACK not taken with the replay buffer full");
        $display("progress cycle %0d: NACK taken, %0d of them with the buffer full", cyc, n_full_nacks);

        // Let the replay run full, then release the ACKs
        wait_cycles(1500);
        check(buf_beats.size() >= LM_BUF_BEATS - 1, "replay buffer drained before the ACKs");
        release_acks();
        traffic(3000);
        cl_force_len = 0;
        drain(10000);
        check(n_timeouts_model == 0, $sformatf("%0d timeout replays", n_timeouts_model));
        check(n_ev[2] > 0, "no replay");
      end

      // Window limit, including a frame open at the edge of the window (M8)
      "window", "m8": begin
        watchdog = 60000;
        k_gap_pct = 0;
        k_client_pct = 100;
        cfg_llr_replay_timeout = 20'd30000;
        bring_up();
        cl_force_len = 16;
        k_pr_ack_hold = 1;
        cl_traffic = 1;
        while (sess_ids.size() - txm.acked < 2040 && cyc < 20000) @(posedge clk);
        cl_force_len = 9212;
        fill_window(6000);
        check(sess_ids.size() - txm.acked >= 2040, "window not filled");
        check(cl_cur != 0, "no frame open at the edge of the window");
        wait_cycles(2000);
        release_acks();
        cl_force_len = 0;
        traffic(6000);
        drain(10000);
      end

      // Second NACK during a replay (jumbo frames, short resend at the partner)
      "nack2": begin
        watchdog = 80000;
        k_size_mode = 2;
        k_pr_resend = 150;
        k_line_poison = 30;
        k_nack_dup = 300;
        bring_up();
        traffic(40000);
        drain(15000);
        check(n_aborts > 0, "no ABORT seen");
      end

      // Replay timeout with every ACK lost, both directions
      "timeout": begin
        watchdog = 60000;
        cfg_llr_replay_timeout = 20'd1500;
        k_ps_timeout = 1500;
        bring_up();
        traffic(5000);
        k_ack_loss = 1000;
        $display("progress cycle %0d: every ACK lost", cyc);
        traffic(10000);
        k_ack_loss = 0;
        traffic(5000);
        drain(10000);
        check(n_timeouts_model >= 2, $sformatf("%0d timeouts", n_timeouts_model));
        check(n_ev[3] >= 2, $sformatf("%0d timeout events", n_ev[3]));
        check(ps_timeouts >= 1, "partner never timed out");
      end

      // INIT with a new epoch, link down and remote fault, each in mid-traffic
      "init": begin
        watchdog = 80000;
        bring_up();
        traffic(6000);
        $display("progress cycle %0d: partner INIT in mid-traffic", cyc);
        ps_drop(LM_ST_RETRY);
        ps_init_timer = k_ps_init_period;
        wait_up(6000);
        traffic(6000);
        $display("progress cycle %0d: link down", cyc);
        #(PERIOD / 4) link_up = 0;
        wait_cycles(300);
        link_up = 1;
        wait_up(6000);
        traffic(6000);
        $display("progress cycle %0d: remote fault", cyc);
        #(PERIOD / 4) remote_fault = 1;
        wait_cycles(200);
        remote_fault = 0;
        wait_up(6000);
        traffic(6000);
        drain(10000);
        check(n_drops_model == 3, $sformatf("%0d drops", n_drops_model));
      end

      // Link drop while the PCS holds off a NACK, an ACK_CREDIT and an INIT_ACK in turn. No offer is left over
      // once the drop is seen, and after the link returns nothing but INIT is offered until the receiver takes
      // the partner's INIT.
      "drop_offers": begin
        int kinds[3] = '{LM_KIND_NACK, LM_KIND_ACK, LM_KIND_INIT_ACK};
        int offers_down;
        int stale;
        bit rx_taken;
        watchdog = 60000;
        bring_up();
        traffic(3000);
        foreach (kinds[r]) begin
          $display("progress cycle %0d: PCS holds off every message, waiting for an offer of kind %0d", cyc, kinds[r]);
          k_pcs_ready_pct = 0;
          k_pcs_wait = 1 << 30;
          k_pcs_wait_urgent = 1 << 30;
          if (kinds[r] == LM_KIND_NACK) k_rx_pulse = 50;
          if (kinds[r] == LM_KIND_INIT_ACK) begin
            ps_drop(LM_ST_RETRY);
            ps_init_timer = k_ps_init_period;
          end
          t0 = cyc;
          while (!(msg_valid && int'(msg_data[3:0]) == kinds[r]) && cyc - t0 < 4000) @(posedge clk);
          check(msg_valid && int'(msg_data[3:0]) == kinds[r], $sformatf("no offer of kind %0d held", kinds[r]));
          k_rx_pulse = 0;
          $display("progress cycle %0d: link down with an offer of kind %0d held", cyc, int'(msg_data[3:0]));
          #(PERIOD / 4) link_up = 0;
          offers_down = 0;
          for (int i = 0; i < 300; i++) begin
            @(posedge clk);
            if (i >= 3 && msg_valid) offers_down++;
          end
          check(offers_down == 0, $sformatf("%0d cycles with an offer after the link drop", offers_down));
          k_pcs_ready_pct = 60;
          k_pcs_wait = 40;
          k_pcs_wait_urgent = 4;
          link_up = 1;
          stale = 0;
          rx_taken = 0;
          t0 = cyc;
          while (!rx_taken && cyc - t0 < 6000) begin
            @(posedge clk);
            if (rx_init) rx_taken = 1;
            else if (msg_valid && int'(msg_data[3:0]) != LM_KIND_INIT) stale++;
          end
          check(rx_taken, "receiver took no INIT after the link returned");
          check(stale == 0, $sformatf("%0d cycles with another offer before the receiver took an INIT", stale));
          wait_up(6000);
          traffic(3000);
        end
        drain(10000);
      end

      // Core reset in mid-traffic with a client TX frame open
      "reset_tx": begin
        k_fragment = 1;
        watchdog = 60000;
        k_size_mode = 2;
        bring_up();
        traffic(8000);
        while (cl_cur == 0) @(posedge clk);
        $display("progress cycle %0d: core reset with client frame %0d open", cyc, cl_cur);
        core_reset(5);
        wait_up(6000);
        traffic(8000);
        drain(10000);
      end

      // Core reset in the middle of a 9,216-byte frame on the client RX bus (M2)
      "reset_rx", "m2": begin
        k_fragment = 1;
        watchdog = 60000;
        k_rx_size_mode = 2;
        k_hold_cycles = 200;
        bring_up();
        traffic(8000);
        while (!crx_open) @(posedge clk);
        $display("progress cycle %0d: core reset with client RX frame %0d open", cyc, crx_abs);
        core_reset(5);
        wait_up(6000);
        traffic(8000);
        drain(10000);
        check(n_marks == 2, $sformatf("%0d reset end marks", n_marks));
      end

      // A START that was on the line ahead of the partner's new INIT is still in the MAC when the INIT
      // reaches the unit. It was sent while the receive session was down, so it is dropped and counted
      // as lost to the link drop, with no future frame and no NACK, and at sequence number 0 it is not
      // taken as the first frame of the new session.
      "init_behind_start": begin
        int lag_seqs[2] = '{509, 0};
        int futures0;
        int nacks0;
        int drops0;
        int starts0;
        watchdog = 60000;
        bring_up();
        traffic(3000);
        foreach (lag_seqs[i]) begin
          $display("progress cycle %0d: link drop, then START %0d held in the MAC ahead of the partner's INIT", cyc,
                   lag_seqs[i]);
          #(PERIOD / 4) link_up = 0;
          wait_cycles(200);
          link_up = 1;
          wait_cycles(10);
          futures0 = n_ev[5];
          nacks0 = n_msg_kind[LM_KIND_NACK];
          drops0 = n_ev_link_drop;
          starts0 = n_rx_starts;
          k_lag_seq = lag_seqs[i];
          t0 = cyc;
          while (k_lag_seq >= 0 && cyc - t0 < 4000) @(posedge clk);
          check(k_lag_seq < 0, "no INIT from the partner to place the START ahead of");
          wait_cycles(30);
          check(n_ev[5] == futures0, $sformatf("START %0d: %0d future frames", lag_seqs[i], n_ev[5] - futures0));
          check(n_msg_kind[LM_KIND_NACK] == nacks0, $sformatf("START %0d: %0d NACKs", lag_seqs[i],
                                                               n_msg_kind[LM_KIND_NACK] - nacks0));
          check(n_ev_link_drop == drops0 + 1, $sformatf("START %0d: %0d frames lost to the link drop, expected 1",
                                                         lag_seqs[i], n_ev_link_drop - drops0));
          check(n_rx_starts == starts0, $sformatf("START %0d: %0d starts delivered to the client", lag_seqs[i],
                                                  n_rx_starts - starts0));
          wait_up(6000);
          traffic(3000);
        end
        drain(10000);
      end

      // START in the first cycle after reset, future then duplicate number
      "first_cycle_start": begin
        watchdog = 20000;
        link_up = 1;
        remote_fault = 0;
        foreach (first_seqs[i]) begin
          $display("progress cycle %0d: core reset, START with seq %0d in the first cycle after it", cyc,
                   first_seqs[i]);
          k_first_seq = first_seqs[i];
          core_reset(6);
          k_first_seq = -1;
          wait_up(4000);

          // Wait for the INIT done pulse and late events
          wait_cycles(50);
          check(n_ev[4] == 0 && n_ev[5] == 0, $sformatf("seq %0d: %0d duplicate and %0d future events",
                                                         first_seqs[i], n_ev[4], n_ev[5]));
          check(rm.dups == 0 && rm.futures == 0, $sformatf("seq %0d: model counted the START", first_seqs[i]));
          check(n_rx_starts == 0, $sformatf("seq %0d: %0d starts delivered to the client", first_seqs[i],
                                            n_rx_starts));
        end
        check(n_marks == 2, $sformatf("%0d reset end marks", n_marks));
      end

      // Window of 2,048 frames at wrap: every replayed frame is a duplicate (M1)
      "m1": begin
        watchdog = 60000;
        k_rx_size_mode = 3;
        k_gap_pct = 0;
        k_rx_pct = 100;
        k_ps_window = 2048;
        k_ps_timeout = 1 << 30;
        bring_up();
        ps_traffic = 1;
        while (ps_ids.size() < 3000) @(posedge clk);
        k_back_ack_hold = 1;
        while (ps_ids.size() - pst.acked < 2048 && cyc < 30000) @(posedge clk);
        wait_cycles(500);
        t0 = rm.dups;
        $display("progress cycle %0d: partner replays %0d frames from seq %0d, E %0d", cyc,
                 ps_ids.size() - pst.acked, pst.acked & LM_SEQ_MASK, rm.expected);
        ps_redirect(pst.acked);
        wait_cycles(3000);
        check(rm.dups - t0 >= 2048, $sformatf("%0d duplicates", rm.dups - t0));
        k_back_ack_hold = 0;
        k_ps_timeout = 6000;
        drain(10000);
        // A START 2,047 ahead of E is a future frame and costs a NACK
        t0 = rm.futures;
        k_inject_seq = (rm.expected + LM_WINDOW) & LM_SEQ_MASK;
        wait_cycles(200);
        check(rm.futures == t0 + 1, "START 2,047 ahead of E not taken as a future frame");
        ps_traffic = 1;
        wait_cycles(500);
        drain(6000);
      end

      // PCS slow to take messages: ACK_CREDIT asks for a slot after the deadline
      "deadline": begin
        watchdog = 40000;
        cfg_cbf_deadline = 24;
        k_pcs_ready_pct = 3;
        k_pcs_wait = 300;
        bring_up();
        traffic(12000);
        k_pcs_ready_pct = 60;
        k_pcs_wait = 40;
        drain(8000);
        check(cov["ack_credit_urgent"] > 0, "no ACK_CREDIT asked for a slot");
        check(cov["late_count_small_buffer"] > 0, "no late count of a class with a small buffer was sent");
      end

      // Refresh rounds that cannot finish before the next one starts, because the PCS takes few messages
      "refresh_busy": begin
        int rounds;
        watchdog = 40000;
        cfg_llr_refresh = 100;
        k_pcs_ready_pct = 3;
        k_pcs_wait = 300;
        bring_up();
        rounds = n_refresh_rounds;
        traffic(12000);
        check(n_refresh_rounds - rounds >= 12000 / 101 - 1,
              $sformatf("%0d refresh rounds in 12,000 cycles of traffic at LLR_REFRESH 100", n_refresh_rounds - rounds));
        k_pcs_ready_pct = 60;
        k_pcs_wait = 40;
        drain(8000);
        check(cov["refresh_round_restarted"] > 0, "no refresh round started before the last one finished");
      end

      // INIT_ACK held after a core reset until the credit unit releases it (M3)
      "m3": begin
        watchdog = 40000;
        k_hold_cycles = 2500;
        bring_up();
        traffic(5000);
        drain(6000);
      end

      // Uncorrectable codeword in a 9,216-byte frame, NACK on both paths and a resend during the replay (M4)
      "m4": begin
        watchdog = 60000;
        k_size_mode = 2;
        k_rx_size_mode = 2;
        k_pr_resend = 100;
        cfg_llr_nack_resend = 100;
        bring_up();
        poison_plan.push_back(3 * 16);
        poison_plan.push_back(9 * 16);
        ps_fault_plan.push_back(4 * 16);
        ps_fault_kind.push_back(1);
        ps_fault_plan.push_back(12 * 16);
        ps_fault_kind.push_back(1);
        traffic(12000);
        drain(12000);
        check(n_aborts > 0, "no ABORT on the TX side");
        check(n_rx_retry > 0, "no RETRY delivery on the RX side");
      end

      // First ACK_CREDIT lost after bring-up: the refresh repairs it (M5)
      "m5": begin
        watchdog = 30000;
        k_ps_timeout = 1 << 30;
        cfg_llr_refresh = 600;
        bring_up();
        k_ack_loss = 1000;
        ps_traffic = 1;
        while (ps_ids.size() < 3) @(posedge clk);
        ps_traffic = 0;
        wait_cycles(300);
        k_ack_loss = 0;
        t0 = cyc;
        while (pst.acked != ps_ids.size() && cyc - t0 < 2000) @(posedge clk);
        check(pst.acked == ps_ids.size(), "refresh did not repair the lost ACK");
        $display("progress cycle %0d: partner acknowledged after %0d cycles", cyc, cyc - t0);
        drain(4000);
      end

      // NACK and an ACK covering the NACKed frame in one cycle, with a client beat (M6)
      "m6": begin
        watchdog = 40000;
        k_client_pct = 100;
        bring_up();
        for (int round = 0; round < 20; round++) begin
          k_pr_ack_hold = 1;
          cl_traffic = 1;
          wait_cycles(200);
          t0 = txm.acked + 2;
          if (t0 + 6 < pr_abs) begin
            unit_push(lm_nack(t0 & LM_SEQ_MASK, prx.next_event()), 3, 1);
            unit_push(lm_ack((t0 + 5) & LM_SEQ_MASK, 0, 0), 3, 0);
          end
          wait_cycles(100);
          release_acks();
          wait_cycles(300);
        end
        drain(10000);
        check(n_nack_acted >= 10, $sformatf("%0d NACKs acted on", n_nack_acted));
      end

      // Loss-event numbers: an older copy after a newer one never rewinds, a newer one always does (M9)
      "m9": begin
        watchdog = 40000;
        k_size_mode = 3;
        cfg_llr_replay_timeout = 20'd60000;
        bring_up();
        k_pr_ack_hold = 1;
        cl_traffic = 1;
        wait_cycles(150);
        cl_traffic = 0;
        while (cl_cur != 0 || tx_valid) @(posedge clk);
        wait_cycles(200);
        t0 = txm.acked;
        $display("progress cycle %0d: %0d frames outstanding from seq %0d", cyc, sess_ids.size() - t0,
                 t0 & LM_SEQ_MASK);
        check(sess_ids.size() - t0 >= 8, "fewer than 8 frames outstanding");
        nack_copies("first number of the session", t0 + 1, 200, -1, 0, 1);
        nack_copies("newer number", t0 + 2, 201, -1, 0, 1);
        nack_copies("corrected copy of the older number after the newer", -1, 0, t0 + 1, 200, 0);
        nack_copies("early newer and corrected older in one cycle", t0 + 4, 203, t0 + 3, 202, 1);
        nack_copies("corrected newer and early older in one cycle", t0 + 2, 204, t0 + 5, 205, 1);
        nack_copies("newer number with e = N", -1, 0, sess_ids.size(), 206, 0);
        nack_copies("same number as the one with e = N", t0 + 1, 206, -1, 0, 0);
        nack_copies("next number after e = N", t0 + 1, 207, -1, 0, 1);
        nack_copies("number 128 ahead", -1, 0, t0 + 1, 207 + 128, 0);
        nack_copies("number 127 ahead, across the wrap", -1, 0, t0 + 2, 207 + 127, 1);
        nack_copies("copy 129 behind", -1, 0, t0 + 1, 207, 0);
        nack_copies("next number after the wrap", t0 + 3, 207 + 128, -1, 0, 1);
        nack_copies("early copy 200 ahead, as from a damaged copy", t0 + 1, 207 + 128 + 200, -1, 0, 1);
        nack_copies("corrected copy 56 behind it", -1, 0, t0 + 2, 207 + 128 + 144, 0);
        nack_copies("early copy of the same number", t0 + 2, 207 + 128 + 144, -1, 0, 1);
        nack_copies("early copy of an older number", t0 + 3, 207 + 128 + 143, -1, 0, 1);
        release_acks();
        drain(10000);
      end

      // Idle client beats longer than the buffer with nothing outstanding (M7)
      "m7": begin
        watchdog = 30000;
        bring_up();
        k_idle_beats = 1;
        ready_low_max = 0;
        wait_cycles(3000);
        check(ready_low_max <= 2, $sformatf("tx_ready low for %0d cycles on idle beats", ready_low_max));
        check(n_tx_taken > 2048, $sformatf("only %0d idle beats taken", n_tx_taken));
        k_idle_beats = 0;
        traffic(4000);
        drain(6000);
      end

      // Replayed copy of a lost frame lost again: the second NACK replays at once (R3)
      "r3": begin
        watchdog = 40000;
        cfg_llr_replay_timeout = 20'd60000;
        k_ps_timeout = 1 << 30;
        bring_up();
        for (int f = 5; f < 200; f += 37) begin
          lose_plan.push_back(f * 16);
          lose_plan.push_back(f * 16 + 1);
          ps_fault_plan.push_back(f * 16);
          ps_fault_kind.push_back(4);
          ps_fault_plan.push_back(f * 16 + 1);
          ps_fault_kind.push_back(4);
        end
        traffic(10000);
        drain(8000);
        check(n_timeouts_model == 0, "timeout needed");
      end

      // Every NACK copy and every resend of one loss event lost, so that only the no-progress timeout recovers
      "nack_lost": begin
        watchdog = 40000;
        cfg_llr_replay_timeout = 20'd4000;
        k_pr_resend = 900;
        bring_up();
        lose_plan.push_back(60 * 16);
        k_nack_lose_all = 1;
        fork
          traffic(12000);
          begin
            while (n_timeouts_model == 0 && cyc < watchdog - 15000) @(posedge clk);
            k_nack_lose_all = 0;
            $display("progress cycle %0d: timeout replay due after %0d lost NACKs, %0d NACKs taken, %0d timeouts",
                     cyc, n_nacks_lost, n_ev[1], n_ev[3]);
            check(n_timeouts_model == 1, "one timeout replay due");
            check(n_nacks_lost >= 3, $sformatf("the first NACK and at least two resends lost (%0d lost)",
                                               n_nacks_lost));
            check(n_ev[1] == 0, $sformatf("no NACK taken before the timeout (%0d)", n_ev[1]));
          end
        join
        drain(10000);
        check(n_ev[3] >= 1, $sformatf("%0d timeout events", n_ev[3]));
        check(n_nacks_lost > 0 && pr_abs == sess_ids.size(), "every frame accepted once in order after the timeout");
      end

      // Time-stamped frames replayed twice keep their replay count with the stamp (R5)
      "r5": begin
        watchdog = 30000;
        cl_force_ts = 1;
        ps_force_ts = 1;
        bring_up();
        for (int f = 5; f < 100; f += 23) begin
          poison_plan.push_back(f * 16);
          poison_plan.push_back(f * 16 + 1);
          ps_fault_plan.push_back(f * 16);
          ps_fault_kind.push_back(1);
          ps_fault_plan.push_back(f * 16 + 1);
          ps_fault_kind.push_back(1);
        end
        traffic(8000);
        drain(8000);
        check(n_rx_ts_replayed > 0, "no stamp of a replayed copy delivered");
      end

      // 32 NACK copies, 31 of them late on the early path: one replay per NACK (R6)
      "r6": begin
        watchdog = 40000;
        k_nack_r6 = 1;
        k_line_poison = 20;
        bring_up();
        traffic(15000);
        drain(8000);
        check(n_nack_acted > 0, "no NACK acted on");
      end

      // The partner acknowledges only in START words, among which ACKs beyond N and behind A
      // arrive; those must change nothing
      "start_ack": begin
        watchdog = 80000;
        k_start_ack = 1000;
        k_start_junk = 30;
        k_check_acked = 1;
        bring_up();
        traffic(30000);
        drain(10000);
        check(n_start_acks_taken > 200, $sformatf("%0d START ACKs moved A", n_start_acks_taken));
        check(n_start_junk > 200, $sformatf("%0d START ACKs outside the window", n_start_junk));
        check(n_acked_checked > 20000, $sformatf("A compared in %0d cycles", n_acked_checked));
      end

      // Several ACKs in one cycle, in ACK_CREDIT words and a START word, some outside the window:
      // the sender takes the one furthest ahead of A among those that pass
      "ack_several": begin
        int offsets[5][$] = '{'{4, 5000}, '{20, 10}, '{-3, 5}, '{30, 2, 5000, 12}, '{40, 16, -8}};
        bit with_start[5] = '{0, 0, 0, 0, 1};
        int base;
        int span;
        int best;
        int value;
        string listed;
        watchdog = 40000;
        faults_off();
        k_check_acked = 1;
        cfg_llr_replay_timeout = 20'd30000;
        bring_up();

        // Hold the partner's ACKs until enough frames are outstanding
        k_pr_ack_hold = 1;
        cl_force_len = 64;
        cl_traffic = 1;
        while (sess_ids.size() - txm.acked < 300 && cyc < 20000) @(posedge clk);
        cl_traffic = 0;
        cl_force_len = 0;
        wait_cycles(200);
        check(sess_ids.size() - txm.acked >= 300, $sformatf("only %0d frames outstanding", sess_ids.size() - txm.acked));

        foreach (offsets[c]) begin
          while (to_unit.size() > 0 || to_start.size() > 0) @(posedge clk);
          base = txm.acked;
          span = sess_ids.size() - base;
          best = base;
          listed = "";

          // An offset past N stands for an ACK beyond the window. The last ACK of a START case goes in a START word.
          foreach (offsets[c][i]) begin
            value = offsets[c][i] >= span ? sess_ids.size() + 47 : base + offsets[c][i];
            if (offsets[c][i] > 0 && offsets[c][i] < span && value > best) best = value;
            listed = $sformatf("%s %0d", listed, value & LM_SEQ_MASK);
            if (with_start[c] && i == offsets[c].size() - 1) start_push(value);
            else unit_push(lm_ack(value & LM_SEQ_MASK, 0, 0), k_corr_delay, 0);
          end
          if (with_start[c]) listed = {listed, " (the last in a START word)"};
          $display("progress cycle %0d: ACKs%s in one cycle, A %0d, N %0d, %0d due", cyc, listed, base & LM_SEQ_MASK,
                   sess_ids.size() & LM_SEQ_MASK, best & LM_SEQ_MASK);
          wait_cycles(k_corr_delay + 6);
          check(txm.acked == best, $sformatf("case %0d: model A %0d, expected %0d", c, txm.acked, best));
          check(int'(dut.u_tx.seq_acked) == (best & LM_SEQ_MASK), $sformatf(
                "case %0d: sender A %0d, expected %0d", c, dut.u_tx.seq_acked, best & LM_SEQ_MASK));
        end

        release_acks();
        drain(10000);
      end

      // Half the ACKs in START words on a lossy link with NACKs, replays and link drops
      "start_ack_lossy": begin
        watchdog = 100000;
        lossy_knobs();
        k_start_ack = 500;
        k_start_junk = 20;
        k_check_acked = 1;
        bring_up();
        traffic(40000);
        drain(20000);
        check(n_start_acks_taken > 100, $sformatf("%0d START ACKs moved A", n_start_acks_taken));
        check(n_nack_acted > 0, "no NACK acted on");
      end

      // Retry off: both directions pass through
      "retry_off": begin
        watchdog = 30000;
        cfg_retry_en = 0;
        k_rx_poison = 20;
        k_rx_fcs = 10;
        bring_up();
        traffic(6000);

        // Drop the link and then raise remote fault, each in the middle of a 9,216-byte frame
        k_rx_size_mode = 2;
        wait_cycles(300);
        for (int i = 0; i < 3000 && !(crx_open && cyc - crx_start_cyc < 8); i++) @(posedge clk);
        $display("progress cycle %0d: link down with a client frame %0s", cyc, crx_open ? "open" : "closed");
        #(PERIOD / 4) link_up = 0;
        wait_cycles(300);
        link_up = 1;
        ps_up = 1;
        traffic(2000);
        for (int i = 0; i < 3000 && !(crx_open && cyc - crx_start_cyc < 8); i++) @(posedge clk);
        $display("progress cycle %0d: remote fault with a client frame %0s", cyc, crx_open ? "open" : "closed");
        #(PERIOD / 4) remote_fault = 1;
        wait_cycles(200);
        remote_fault = 0;
        ps_up = 1;
        k_rx_size_mode = 0;
        traffic(4000);
        drain(4000);
        $display("MEASURED retry_off: %0d of 2 frames open at a link drop ended with error status", n_cut_ended);
        check(n_cut_ended == 2, "a frame open on the client RX bus at a link drop was not checked");
        check(n_valid_checked > 10000, $sformatf("ACK valid bit checked in %0d cycles with retry off", n_valid_checked));
      end

      // Retry off: partner frames ended by ABORT reach the client with error status
      "retry_off_abort": begin
        watchdog = 30000;
        cfg_retry_en = 0;
        k_rx_abort = 40;
        bring_up();
        traffic(8000);
        drain(4000);
        $display("MEASURED retry_off_abort: %0d frames ended by ABORT, %0d delivered with RETRY status",
                 n_off_abort, n_off_retry);
        check(n_off_abort > 10, $sformatf("only %0d frames ended by ABORT with retry off", n_off_abort));
        check(n_off_retry == 0, $sformatf("%0d frames delivered with RETRY status with retry off", n_off_retry));
      end

      // One beat of four one-segment frames 0 to 3, each ended by ERROR, taken with E = 0
      "short_error_frames": begin
        watchdog = 30000;
        faults_off();
        bring_up();
        k_rx_pct = 0;
        wait_cycles(20);
        @(posedge clk);
        #(PERIOD / 8);
        short_clear();
        for (int i = 0; i < 4; i++) begin
          void'(short_frame(16 - i, 1));
          void'(short_send(i, i, LM_ST_ERROR));
        end
        ps_p = 4;
        nx_in_valid = 1;
        $display("progress cycle %0d: frames 0 to 3 of one segment each, ended by ERROR, in one beat", cyc);
        wait_cycles(3);
        check(rm.expected == 4, $sformatf("model E is %0d after the beat, not 4", rm.expected));
        check(dut.u_rx.expected == 12'd4, $sformatf("E is %0d after the beat, expected 4", dut.u_rx.expected));
        k_rx_pct = 92;
        drain(8000);
        check(ps_timeouts == 0, $sformatf("%0d partner replays after a timeout", ps_timeouts));
      end

      // Beats of frames of one to three segments with mixed status, lost, repeated and skipped
      // numbers: at most two starts a beat, or a start in any segment
      "short_mix", "short_flood": begin
        watchdog = 80000;
        faults_off();
        bring_up();
        k_rx_pct = 0;
        $display("progress cycle %0d: short frames, at most %0d starts a beat", cyc, name == "short_mix" ? 2 : 8);

        // Note the most duplicates the model finds in one beat
        fork
          forever begin
            @(posedge clk);
            #(PERIOD / 8);
            if (events_cycle == cyc && events_dups > short_dups_beat_max) short_dups_beat_max = events_dups;
          end
        join_none
        repeat (6000) begin
          @(posedge clk);
          #(PERIOD / 8);
          if (chance(700)) short_beat(name == "short_mix" ? 2 : 8);
        end
        $display("progress cycle %0d: %0d short frames, %0d starts, %0d rewinds, %0d skips, %0d replays by NACK or timeout",
                 cyc, ps_ids.size(), ps_starts, short_rewinds, short_skips, ps_redirects);
        k_rx_pct = 92;
        drain(30000);
        check(short_rewinds > 0 && short_skips > 0, "no repeated or skipped numbers sent");
        check(rm.dups > 0 && rm.futures > 0, "no duplicate or future start seen");
        check(short_statuses == 6'b111111, $sformatf("line statuses sent %06b, not all six", short_statuses));
        $display("progress cycle %0d: %0d duplicate events, %0d in the model, at most %0d in one beat", cyc, n_ev[4],
                 rm.dups, short_dups_beat_max);
        check(n_ev[4] == rm.dups, "duplicate events differ from the model's count");
        if (name == "short_flood") check(short_dups_beat_max > 3, "no beat with more than three duplicates");
      end

      // Link falls at random points under back-to-back short frames, as an RX reset of the port
      // does. Every end driven from the second edge after the fall until the link returns
      // carries error status, the frames that start in that time too.
      "rx_reset_short", "rx_reset_short_retry": begin
        bit beats_on = 0;
        bit link_before = 1;
        bit start_here;
        int ends_checked = 0;
        int starts_checked = 0;
        int starts_sent = 0;
        int bad_ends = 0;
        int rounds = 40;
        watchdog = 400000;
        cfg_retry_en = (name == "rx_reset_short_retry");
        faults_off();
        bring_up();
        k_rx_pct = 0;

        // Send a beat of whole short frames in most cycles
        fork
          forever begin
            @(posedge clk);
            #(PERIOD / 8);
            if (beats_on && chance(850)) short_beat(name == "rx_reset_short" ? 8 : 2);
          end
        join_none

        // Check the status of every end while the link is down, from the second edge on
        fork
          forever begin
            @(negedge clk);
            start_here = 0;
            if (cyc > link_down_at && !(link_ok && link_before) && rx_valid) begin
              for (int s = 0; s < 8; s++) begin
                if (rx_sop[s]) start_here = 1;
                if (!rx_eop[s]) continue;
                ends_checked++;
                if (start_here) starts_checked++;
                if (rx_status[3*s+:3] != 3'(LM_ST_ERROR)) begin
                  bad_ends++;
                  if (bad_ends <= 5)
                    $display("cycle %0d: end on segment %0d has status %0d, %0d edges after the link fell%s", cyc, s,
                             rx_status[3*s+:3], cyc - link_down_at + 1, start_here ? ", started there too" : "");
                end
                start_here = 0;
              end
            end
            link_before = link_ok;

            // Count the starts that reach the unit after it saw the link fall
            if (cyc >= link_down_at && !link_ok && in_valid) starts_sent += $countones(in_sop);
          end
        join_none

        repeat (rounds) begin
          beats_on = 1;
          wait_cycles($urandom_range(20, 300));
          #(PERIOD / 4) link_up = 0;
          $display("progress cycle %0d: link falls", cyc);
          wait_cycles($urandom_range(2, 24));
          beats_on = 0;
          wait_cycles(4);
          link_up = 1;
          if (!cfg_retry_en) ps_up = 1;
          wait_up(6000);
        end
        beats_on = 0;
        $display("progress cycle %0d: %0d link falls, %0d starts sent while down, %0d ends checked, %0d of them started there",
                 cyc, rounds, starts_sent, ends_checked, starts_checked);
        check(bad_ends == 0, $sformatf("%0d ends driven after the link fell carry a status other than error", bad_ends));
        check(starts_sent >= rounds, $sformatf("only %0d starts sent while the link was down", starts_sent));
        if (!cfg_retry_en)
          check(starts_checked >= rounds, $sformatf("only %0d frames started and ended while the link was down",
                                                   starts_checked));
        k_rx_pct = 92;
        drain(30000);
      end

      default: begin
        if ($sscanf(name, "rand%d", seed) == 1) begin
          watchdog = 120000;
          randomize_knobs();
          $display("progress: knobs size %0d/%0d mtx %0d%% pcs %0d%% delays %0d/%0d/%0d/%0d losses ack %0d nack %0d/%0d",
                   k_size_mode, k_rx_size_mode, k_mtx_ready_pct, k_pcs_ready_pct, k_line_delay, k_early_delay,
                   k_corr_delay, k_back_delay, k_ack_loss, k_nack_early_loss, k_nack_corr_loss);
          bring_up();
          traffic(20000);
          if (seed % 2 == 0) begin
            $display("progress cycle %0d: core reset", cyc);
            k_fragment = 1;
            core_reset(4);
            wait_up(8000);
          end
          traffic(20000);
          drain(30000);
        end else begin
          $display("FAIL llr %s: unknown test", name);
          $display("0 passed, 1 failed");
          $fatal(1);
        end
      end
    endcase
  endtask
