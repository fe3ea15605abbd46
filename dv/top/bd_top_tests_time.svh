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
