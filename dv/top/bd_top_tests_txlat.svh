// TX latency at full rate

  // Use case 3: both clients at full rate with 64-byte frames and then mixed ones, marker period 16 unless +period
  // is given. Every START then waits behind a full MAC word buffer, and some wait through a marker beat as well.
  task automatic test_txlat_full();
    bit up;
    int buffers[8];
    int period_log2 = 4;
    void'($value$plusargs("period=%d", period_log2));
    void'(equal_buffers(2000, buffers));
    $display("[%0d] marker period %0d codewords, retry and credits off", cycle, 1 << period_log2);
    start_link(0, 0, period_log2, buffers, up);
    if (!up) return;

    // Queue about 6,000 cycles of 64-byte frames, then mixed frames
    load(driver_a, "min64.pcap", 16);
    load(driver_b, "min64.pcap", 16);
    load(driver_a, "mixed.pcap", 2);
    load(driver_b, "mixed.pcap", 2);
    run_traffic(60000);
    finish_both(1, 1);

    // Check the latency of every frame on both lines
    check(bd_model_stat(0, STAT_TX_LAT_COUNT) > 8000 && bd_model_stat(1, STAT_TX_LAT_COUNT) > 8000,
          "TX latency measured on both lines");
    measured("TX latency A at full rate, client beat to first frame byte on lanes",
             real'(bd_model_stat(0, STAT_TX_LAT_MAX)), 24.0, 1, "cycles");
    measured("TX latency B at full rate, client beat to first frame byte on lanes",
             real'(bd_model_stat(1, STAT_TX_LAT_MAX)), 24.0, 1, "cycles");
  endtask

  function automatic bit txlat_test_known(input string name);
    return name == "txlat_full";
  endfunction

  task automatic run_txlat_test(input string name);
    case (name)
      "txlat_full": test_txlat_full();
      default: check(0, {"known test name ", name});
    endcase
  endtask
