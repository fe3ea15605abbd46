// Link-drop tests of the frames held in the MAC

  localparam int HELD_DROPS = 8;
  localparam int INIT_DROPS = 12;
  localparam int MSG_KIND_INIT = 3;
  localparam int STAT_RX_DOWN_DROPS = 232;

  // START words that A's PCS places after an INIT of its own and before its sender takes the INIT_ACK. Frames of the
  // new session start only once the sender is up, so every such START belongs to the session before.
  bit a_init_placed = 0;
  int a_starts_after_init = 0;
  int a_inits_placed = 0;

  // Leave the watch out of a gate-level build with a pcs netlist, which has no RTL names inside pcs
`ifndef BD_GATE_PCS
  always @(posedge clk_a) begin
    logic [63:0] word;
    if (u_port_a.bd_llr_tx_session_up === 1'b1) a_init_placed = 0;
    if (u_port_a.u_pcs.u_tx.valid_s1 === 1'b1) begin
      for (int w = 0; w < BD_WORDS_PER_BEAT; w++) begin
        word = u_port_a.u_pcs.u_tx.words_s1[64*w+:64];
        if (u_port_a.u_pcs.u_tx.ctrl_s1[w] !== 1'b1) continue;
        if (word[3:0] == BD_T_MSG && int'(word[11:8]) == MSG_KIND_INIT) begin
          if (!a_init_placed) a_inits_placed++;
          a_init_placed = 1;
        end
        if (word[3:0] == BD_T_START && a_init_placed) begin
          a_starts_after_init++;
          $display("[%0d] A places a START with sequence number %0d after its INIT and before its INIT_ACK", cycle,
                   int'(word[19:8]));
        end
      end
    end
  end
`endif

  // Short frames fill A's MAC whenever B's receive domain is reset, so A receives remote fault with frames held.
  // Every client frame must reach A's line whole, or be cut there by IDLE words, or be dropped whole, and each cut or
  // dropped frame is counted once. The model's skip count is only reported, because it takes the first frame of a
  // gap for a cut frame.
  task automatic test_drop_held();
    bit up;
    int took;
    int held = 0;
    longint drop0;
    longint drop1;
    longint skipped0;
    longint skipped;
    longint client0;
    longint line0;
    longint cut0;
    longint client;
    longint line;
    longint cut;
    watchdog_limit = 400000;
    start_short(up);
    if (!up) return;
    stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, drop0);
    skipped0 = bd_model_stat(0, STAT_CLIENT_SKIPPED);
    client0 = bd_model_stat(0, STAT_CLIENT_FRAMES);
    line0 = bd_model_stat(0, STAT_LINE_FRAMES);
    cut0 = bd_model_stat(0, STAT_CLIENT_CUT);
    load(driver_a, "min64.pcap", 8);
    load(driver_b, "mixed.pcap", 1);
    cycles_a(300);

    for (int d = 0; d < HELD_DROPS; d++) begin
      bit fault_seen = 0;
      longint drop_before;
      longint skipped_before = bd_model_stat(0, STAT_CLIENT_SKIPPED);
      longint cut_before = bd_model_stat(0, STAT_CLIENT_CUT);
      stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, drop_before);
      if (driver_a.pending() < 1000) load(driver_a, "min64.pcap", 4);
      cycles_a(23 * d);

      // Reset B's receive domain for 40 cycles
      garble(0, 1);
      garble(1, 1);
      #(period_a / 4.0);
      b_rx_n = 1'b0;
      cycles_a(40);
      @(posedge clk_b);
      #(period_a / 4.0);
      b_rx_n = 1'b1;

      // Note whether A's MAC holds words as remote fault reaches it
      for (int i = 0; i < 3000 && !fault_seen; i++) begin
        @(posedge clk_a);
        if (u_port_a.bd_cdc_remote_fault === 1'b1) begin
          fault_seen = 1;
`ifndef BD_GATE_MTX
          if (u_port_a.u_mtx.bd_mtx_fifo_fill != 0) held++;
`endif
        end
      end
      check(fault_seen, $sformatf("drop %0d: A receives remote fault", d));
`ifndef BD_GATE_MTX
      $display("[%0d] drop %0d: A receives remote fault, A's client has handed over %0d frames, %0d words in A's MAC",
               cycle, d, driver_a.frames_sent, u_port_a.u_mtx.bd_mtx_fifo_fill);
`endif
      wait_link(30000, up, took);
      check(up, $sformatf("drop %0d: link back up", d));
      if (!up) return;
      cycles_a(400);
      garble(0, 0);
      garble(1, 0);
      stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, drop1);
      $display("[%0d] drop %0d: %0d client frames missing from A's line, %0d cut there, A TX DROP_LINK_DOWN up by %0d",
               cycle, d, bd_model_stat(0, STAT_CLIENT_SKIPPED) - skipped_before,
               bd_model_stat(0, STAT_CLIENT_CUT) - cut_before, drop1 - drop_before);
    end
    run_traffic(200000);

    stat_read(regs_a, 0, STAT_DROP_LINK_DOWN, drop1);
    skipped = bd_model_stat(0, STAT_CLIENT_SKIPPED) - skipped0;
    client = bd_model_stat(0, STAT_CLIENT_FRAMES) - client0;
    line = bd_model_stat(0, STAT_LINE_FRAMES) - line0;
    cut = bd_model_stat(0, STAT_CLIENT_CUT) - cut0;
    $display("[%0d] %0d drops, %0d with words in A's MAC; A's client handed over %0d frames, %0d reached A's line, %0d of them cut there, A TX DROP_LINK_DOWN %0d, model skipped %0d",
             cycle, HELD_DROPS, held, client, line, cut, drop1 - drop0, skipped);
    // A gate-level build with an mtx netlist has no RTL names inside mtx
`ifdef BD_GATE_MTX
    $display("[%0d] not checked in a build with the mtx netlist: A's MAC held words as remote fault reached it", cycle);
`else
    check(held > 0, "A's MAC held words as remote fault reached it");
`endif
    check(client == line - cut + drop1 - drop0,
          $sformatf("every client frame reaches A's line whole or is counted once in A TX DROP_LINK_DOWN (%0d handed over, %0d whole on the line, %0d counted)",
                    client, line - cut, drop1 - drop0));
    check(drop1 - drop0 >= cut, $sformatf("A TX DROP_LINK_DOWN %0d counts the %0d frames cut on A's line", drop1 - drop0,
                                          cut));
    finish_both(1, 1);
  endtask

  // B switches retry off and on, so that its INIT with a new epoch drops A's sessions while A's client sends short
  // frames back to back. Nothing of A's session before may follow A's new INIT on its line. B's receive session is
  // down from the switch until A's new INIT, so B drops every frame that starts in that time and counts it in RX
  // DROP_LINK_DOWN.
  task automatic test_drop_init();
    bit up;
    int buffers[8];
    longint inits0;
    longint errors0;
    longint down0;
    longint down1;
    longint model_down0;
    longint future0;
    longint future1;
    longint nacks0;
    longint nacks1;
    longint model_future0;
    watchdog_limit = 400000;
    void'(equal_buffers(128, buffers));
    start_link(1, 0, 2, buffers, up);
    if (!up) return;
    wait_session(5000, up);
    if (!up) return;
    errors0 = bd_model_stat(0, STAT_TX_ERRORS);
    stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, down0);
    event_read(regs_b, BD_EVS_LLR_FUTURE, future0);
    event_read(regs_b, BD_EVS_LLR_NACK_SENT, nacks0);
    model_down0 = bd_model_stat(0, STAT_RX_DOWN_DROPS);
    model_future0 = bd_model_stat(0, STAT_LINE_FUTURE);
    load(driver_a, "min64.pcap", 8);
    cycles_a(300);

    for (int d = 0; d < INIT_DROPS; d++) begin
      longint model_down = bd_model_stat(0, STAT_RX_DOWN_DROPS);
      longint down_before;
      longint down_after;
      longint future_before;
      longint future_after;
      longint nacks_before;
      longint nacks_after;
      if (driver_a.pending() < 1000) load(driver_a, "min64.pcap", 4);
      cycles_a(19 * d);

      // Let A's line fall quiet, so that B's receiver sees no frame while its retry is off, then fill A's MAC again
      // before B's new INIT arrives
      driver_a.idle_percent = 100;
      cycles_a(400);
      stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, down_before);
      event_read(regs_b, BD_EVS_LLR_FUTURE, future_before);
      event_read(regs_b, BD_EVS_LLR_NACK_SENT, nacks_before);
      inits0 = bd_model_stat(0, STAT_TX_INITS);
      $display("[%0d] drop %0d: B switches retry off and on, A's client has handed over %0d frames", cycle, d,
               driver_a.frames_sent);
      regs_b.ctrl_bit(BD_CTRL_RETRY_EN_LSB, 0);
      bd_model_rx_retry(0, 0);
      regs_b.ctrl_bit(BD_CTRL_RETRY_EN_LSB, 1);
      bd_model_rx_retry(0, 1);
      driver_a.idle_percent = 0;
      for (int i = 0; i < 100 && bd_model_stat(0, STAT_TX_INITS) == inits0; i++) cycles_a(50);
      check(bd_model_stat(0, STAT_TX_INITS) > inits0, $sformatf("drop %0d: A sends an INIT with a new epoch", d));
      cycles_a(3000);
      stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, down_after);
      event_read(regs_b, BD_EVS_LLR_FUTURE, future_after);
      event_read(regs_b, BD_EVS_LLR_NACK_SENT, nacks_after);
      $display("[%0d] drop %0d: B's receive session was down for %0d of A's frames, B RX DROP_LINK_DOWN up by %0d, LLR_FUTURE by %0d, LLR_NACK_SENT by %0d",
               cycle, d, bd_model_stat(0, STAT_RX_DOWN_DROPS) - model_down, down_after - down_before,
               future_after - future_before, nacks_after - nacks_before);
    end
    run_traffic(200000);
    settle(3 * RETRY_TIMEOUT);
    stat_read(regs_b, 1, STAT_DROP_LINK_DOWN, down1);
    event_read(regs_b, BD_EVS_LLR_FUTURE, future1);
    event_read(regs_b, BD_EVS_LLR_NACK_SENT, nacks1);

    $display("[%0d] %0d drops: A placed %0d new INITs, %0d STARTs between its INIT and its INIT_ACK, %0d line errors on A's line",
             cycle, INIT_DROPS, a_inits_placed, a_starts_after_init, bd_model_stat(0, STAT_TX_ERRORS) - errors0);
    check(a_inits_placed > INIT_DROPS, "A placed an INIT after every drop");
    check(a_starts_after_init == 0,
          $sformatf("no frame of the old session follows A's new INIT (%0d STARTs did)", a_starts_after_init));
    check(bd_model_stat(0, STAT_TX_ERRORS) == errors0,
          $sformatf("A to B: line frames and format match the client frames (%0d errors)",
                    bd_model_stat(0, STAT_TX_ERRORS) - errors0));
    check(bd_model_stat(0, STAT_WINDOW_ERRORS) == 0, "A to B: every replayed START inside the window");

    // Judge B's receiver across the switches
    $display("[%0d] B RX DROP_LINK_DOWN up by %0d, model %0d frames started while B's receive session was down", cycle,
             down1 - down0, bd_model_stat(0, STAT_RX_DOWN_DROPS) - model_down0);
    check(bd_model_stat(0, STAT_RX_DOWN_DROPS) > model_down0, "A's frames reached B while its receive session was down");
    check(down1 - down0 == bd_model_stat(0, STAT_RX_DOWN_DROPS) - model_down0,
          $sformatf("B RX DROP_LINK_DOWN %0d, model %0d", down1 - down0,
                    bd_model_stat(0, STAT_RX_DOWN_DROPS) - model_down0));
    check((future1 - future0 > 0) == (bd_model_stat(0, STAT_LINE_FUTURE) - model_future0 > 0),
          $sformatf("B LLR_FUTURE %0d beats, model %0d future frames", future1 - future0,
                    bd_model_stat(0, STAT_LINE_FUTURE) - model_future0));

    // No damage is injected, so only a future frame can start a loss event at B
    check((nacks1 - nacks0 > 0) == (bd_model_stat(0, STAT_LINE_FUTURE) - model_future0 > 0),
          $sformatf("B LLR_NACK_SENT %0d, model %0d future frames", nacks1 - nacks0,
                    bd_model_stat(0, STAT_LINE_FUTURE) - model_future0));
    check(bd_model_stat(0, STAT_ORDER_ERRORS) == 0,
          $sformatf("A to B: each client frame delivered at most once and in order (%0d out of order or repeated)",
                    bd_model_stat(0, STAT_ORDER_ERRORS)));
    check_direction(0, 1);
  endtask

  // Link-drop tests by name; returns 0 for a name it does not know
  function automatic bit drop_test_known(input string name);
    case (name)
      "drop_held", "drop_init": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic run_drop_test(input string name);
    case (name)
      "drop_held": test_drop_held();
      "drop_init": test_drop_init();
      default: check(0, {"known test name ", name});
    endcase
  endtask
