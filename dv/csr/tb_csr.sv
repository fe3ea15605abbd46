// Register block testbench


module tb_csr;

  localparam int RXCNT = 37;
  localparam int STATS = 14;
  localparam int EVENTS = 13;
  localparam int BYTES_OK = 13;
  localparam int MAX_CYCLES = 1_500_000;
  localparam int HIST = 16;

  // Access types of the reference map
  typedef enum int {
    NONE,
    RO,
    RW,
    W1C,
    WO
  } access_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // Stimulus
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [7:0] st_lock = '0;
  logic st_align = 1'b0;
  logic [5:0] st_skew = '0;
  logic st_skew_err = 1'b0;
  logic [23:0] st_map = '0;
  logic [7:0] st_prbs = '0;
  logic st_lf = 1'b0;
  logic st_rf = 1'b0;
  logic st_deg = 1'b0;
  logic st_uncorr = 1'b0;
  logic st_cdc_err = 1'b0;
  logic [RXCNT*32-1:0] rx_counters = '0;
  logic [25:0] mtx_ev = '0;
  logic [25:0] mrx_ev = '0;
  logic [15:0] mtx_bytes = '0;
  logic [15:0] mrx_bytes = '0;

  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [79:0] time_now;
  wire [31:0] time_incr;
  wire cfg_bypass, cfg_fault_en, cfg_prbs_tx_en, cfg_prbs_rx_en, cfg_retry_en, cfg_credit_en;
  wire [3:0] cfg_mk_period_log2, cfg_lock_good, cfg_lock_bad;
  wire cfg_inj_en;
  wire [4:0] cfg_inj_count;
  wire [1:0] cfg_inj_mode;
  wire [2:0] cfg_inj_lane;
  wire [15:0] cfg_inj_period, cfg_inj_seed;
  wire [31:0] cfg_deg_window;
  wire [15:0] cfg_deg_set, cfg_deg_clr;
  wire [ 7:0] cfg_llr_ack_frames;
  wire [15:0] cfg_llr_ack_time;
  wire [19:0] cfg_llr_replay_timeout;
  wire [15:0] cfg_llr_nack_resend, cfg_llr_refresh, cfg_cbf_deadline;
  wire [119:0] cfg_cbf_tx_buf, cfg_cbf_rx_buf;

  bd_csr #(
      .RXCNT_NUM(RXCNT)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .irq                   (irq),
      .bd_cdc_rx_lock        (st_lock),
      .bd_cdc_rx_align       (st_align),
      .bd_cdc_rx_skew        (st_skew),
      .bd_cdc_rx_skew_err    (st_skew_err),
      .bd_cdc_rx_map         (st_map),
      .bd_cdc_prbs_lock      (st_prbs),
      .bd_cdc_local_fault    (st_lf),
      .bd_cdc_remote_fault   (st_rf),
      .bd_cdc_deg_alarm      (st_deg),
      .bd_cdc_uncorr         (st_uncorr),
      .bd_cdc_err            (st_cdc_err),
      .bd_cdc_rx_counters    (rx_counters),
      .bd_mtx_ev_frame       (mtx_ev),
      .bd_mtx_ev_bytes       (mtx_bytes),
      .bd_mrx_ev_frame       (mrx_ev),
      .bd_mrx_ev_bytes       (mrx_bytes),
      .cfg_bypass            (cfg_bypass),
      .cfg_fault_en          (cfg_fault_en),
      .cfg_prbs_tx_en        (cfg_prbs_tx_en),
      .cfg_prbs_rx_en        (cfg_prbs_rx_en),
      .cfg_retry_en          (cfg_retry_en),
      .cfg_credit_en         (cfg_credit_en),
      .cfg_mk_period_log2    (cfg_mk_period_log2),
      .cfg_lock_good         (cfg_lock_good),
      .cfg_lock_bad          (cfg_lock_bad),
      .cfg_inj_en            (cfg_inj_en),
      .cfg_inj_count         (cfg_inj_count),
      .cfg_inj_mode          (cfg_inj_mode),
      .cfg_inj_lane          (cfg_inj_lane),
      .cfg_inj_period        (cfg_inj_period),
      .cfg_inj_seed          (cfg_inj_seed),
      .cfg_deg_window        (cfg_deg_window),
      .cfg_deg_set           (cfg_deg_set),
      .cfg_deg_clr           (cfg_deg_clr),
      .cfg_llr_ack_frames    (cfg_llr_ack_frames),
      .cfg_llr_ack_time      (cfg_llr_ack_time),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .cfg_llr_nack_resend   (cfg_llr_nack_resend),
      .cfg_llr_refresh       (cfg_llr_refresh),
      .cfg_cbf_deadline      (cfg_cbf_deadline),
      .cfg_cbf_tx_buf        (cfg_cbf_tx_buf),
      .cfg_cbf_rx_buf        (cfg_cbf_rx_buf),
      .time_now              (time_now),
      .time_incr             (time_incr)
  );

  import "DPI-C" function int csr_header_lookup(
    input string name,
    output int offset,
    output int reset,
    output int fields
  );

  // Reference register map, typed from the interface description
  access_t acc[1024];
  logic [31:0] wmask[1024];
  logic [31:0] rstv[1024];
  logic [31:0] mval[1024];
  string rname[1024];

  function automatic void def(string name, int offset, access_t a, logic [31:0] mask,
                              logic [31:0] value);
    acc[offset/4]   = a;
    wmask[offset/4] = mask;
    rstv[offset/4]  = value;
    rname[offset/4] = name;
  endfunction

  function automatic void map_init();
    for (int i = 0; i < 1024; i++) begin
      acc[i]   = NONE;
      wmask[i] = '0;
      rstv[i]  = '0;
      rname[i] = "";
    end
    def("ID", 'h000, RO, 0, 32'h4244_5043);
    def("VERSION", 'h004, RO, 0, 32'h0001_0000);
    def("SCRATCH", 'h008, RW, 32'hFFFF_FFFF, 0);
    def("CTRL", 'h040, RW, 32'h0000_003F, 32'h0000_0002);
    def("LANE_CFG", 'h044, RW, 32'h0000_FF0F, 32'h0000_420D);
    def("INJ_CTRL", 'h048, RW, 32'h0073_1F01, 0);
    def("INJ_PERIOD", 'h04C, RW, 32'h0000_FFFF, 0);
    def("INJ_SEED", 'h050, RW, 32'h0000_FFFF, 32'h0000_ACE1);
    def("DEG_WINDOW", 'h054, RW, 32'hFFFF_FFFF, 32'd425000);
    def("DEG_THRESH", 'h058, RW, 32'hFFFF_FFFF, {16'd2000, 16'd20000});
    def("LLR_ACK", 'h060, RW, 32'hFFFF_00FF, {16'd128, 16'd16});
    def("LLR_REPLAY", 'h064, RW, 32'h000F_FFFF, 32'd4096);
    def("LLR_NACK", 'h068, RW, 32'h0000_FFFF, 32'd2048);
    def("LLR_REFRESH", 'h06C, RW, 32'h0000_FFFF, 32'd1024);
    def("CBF_DEADLINE", 'h070, RW, 32'h0000_FFFF, 32'd64);
    for (int c = 0; c < 8; c++) begin
      def($sformatf("CBF_TX_BUF%0d", c), 'h080 + 4 * c, RW, 32'h0000_7FFF, 32'd128);
      def($sformatf("CBF_RX_BUF%0d", c), 'h0A0 + 4 * c, RW, 32'h0000_7FFF, 32'd128);
    end
    def("TIME_INCR", 'h0C0, RW, 32'hFFFF_FFFF, 32'h0002_5A5A);
    def("TIME_LOAD0", 'h0C4, RW, 32'hFFFF_FFFF, 0);
    def("TIME_LOAD1", 'h0C8, RW, 32'hFFFF_FFFF, 0);
    def("TIME_LOAD2", 'h0CC, RW, 32'h0000_FFFF, 0);
    def("TIME_CMD", 'h0D0, WO, 0, 0);
    def("TIME_NOW0", 'h0D4, RO, 0, 0);
    def("TIME_NOW1", 'h0D8, RO, 0, 0);
    def("TIME_NOW2", 'h0DC, RO, 0, 0);
    def("LANE_STATUS", 'h100, RO, 0, 0);
    def("LANE_MAP", 'h104, RO, 0, 0);
    def("LINK_STATUS", 'h108, RO, 0, 0);
    def("IRQ_STATUS", 'h140, W1C, 0, 0);
    def("IRQ_ENABLE", 'h144, RW, 32'h0000_00FF, 0);
    def("IRQ_PENDING", 'h148, RO, 0, 0);
    for (int i = 0; i < STATS; i++) begin
      def($sformatf("TX_STAT%0d_LO", i), 'h200 + 8 * i, RO, 0, 0);
      def($sformatf("TX_STAT%0d_HI", i), 'h204 + 8 * i, RO, 0, 0);
      def($sformatf("RX_STAT%0d_LO", i), 'h300 + 8 * i, RO, 0, 0);
      def($sformatf("RX_STAT%0d_HI", i), 'h304 + 8 * i, RO, 0, 0);
    end
    for (int i = 0; i < RXCNT; i++) def($sformatf("RX_CNT%0d", i), 'h400 + 4 * i, RO, 0, 0);
  endfunction

  // Model state
  logic [79:0] mtime;
  logic [79:0] mtime_next;
  logic [47:0] mtime_snap;
  logic [63:0] cum_tx[STATS][HIST];
  logic [63:0] cum_rx[STATS][HIST];
  logic [31:0] snap_tx[STATS];
  logic [31:0] snap_rx[STATS];
  logic [7:0] mstatus;
  logic [7:0] mstatus_next;
  logic [7:0] mev;
  bit ev_on = 0;
  bit ev_const = 0;
  int ev_max_bytes = 16'hFFFF;

  // Status input pipeline as seen by the block: registered once, then compared
  typedef struct packed {
    logic [7:0] lock;
    logic align;
    logic lf;
    logic rf;
    logic deg;
    logic uncorr;
    logic cdc_err;
    logic skew_err;
  } st_t;
  st_t st_s1;
  st_t st_s2;

  int  errors = 0;
  int  section_errors = 0;
  int  passed = 0;
  int  failed = 0;

  function automatic void fail(string msg);
    errors++;
    section_errors++;
    if (section_errors <= 10) $display("  ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < 1024; i++) mval[i] = rstv[i];
    mtime = '0;
    mtime_next = '0;
    mtime_snap = '0;
    for (int i = 0; i < STATS; i++) begin
      for (int h = 0; h < HIST; h++) begin
        cum_tx[i][h] = '0;
        cum_rx[i][h] = '0;
      end
      snap_tx[i] = '0;
      snap_rx[i] = '0;
    end
    mstatus = '0;
    mstatus_next = '0;
    mev = '0;
    st_s1 = '0;
    st_s2 = '0;
  endfunction

  function automatic st_t st_now();
    st_t s;
    s.lock = st_lock;
    s.align = st_align;
    s.lf = st_lf;
    s.rf = st_rf;
    s.deg = st_deg;
    s.uncorr = st_uncorr;
    s.cdc_err = st_cdc_err;
    s.skew_err = st_skew_err;
    return s;
  endfunction

  // Cycle engine: checks the free-running outputs and drives events
  always @(negedge clk) begin
    int k;
    k = int'(cyc % HIST);
    if (!rst_n) begin
      model_reset();
      mtx_ev <= '0;
      mrx_ev <= '0;
      mtx_bytes <= '0;
      mrx_bytes <= '0;
    end else begin
      logic [25:0] tev, rev;
      logic [15:0] tby, rby;
      if (time_now !== mtime) fail($sformatf("time_now %h, model %h", time_now, mtime));
      if (irq !== |(mstatus & mval['h144/4][7:0]))
        fail($sformatf("irq %b, status %h enable %h", irq, mstatus, mval['h144/4]));
      if (time_incr !== mval['h0C0/4]) fail("time_incr differs from TIME_INCR");
      tev = '0;
      rev = '0;
      tby = '0;
      rby = '0;
      if (ev_const) begin
        tby = 16'hFFFF;
      end else if (ev_on) begin
        tev = 26'($urandom());
        rev = 26'($urandom());
        tby = 16'($urandom_range(ev_max_bytes));
        rby = 16'($urandom_range(ev_max_bytes));
      end
      mtx_ev <= tev;
      mrx_ev <= rev;
      mtx_bytes <= tby;
      mrx_bytes <= rby;
      for (int i = 0; i < STATS; i++) begin
        logic [63:0] ti, ri;
        ti = (i == BYTES_OK) ? 64'(tby) : 64'(tev[2*i+:2]);
        ri = (i == BYTES_OK) ? 64'(rby) : 64'(rev[2*i+:2]);
        cum_tx[i][k] = cum_tx[i][(k+HIST-1)%HIST] + ti;
        cum_rx[i][k] = cum_rx[i][(k+HIST-1)%HIST] + ri;
      end
      mtime_next = mtime + 80'(mval['h0C0/4]);
      mev[0] = |(st_s2.lock & ~st_s1.lock);
      mev[1] = st_s2.align ^ st_s1.align;
      mev[2] = st_s1.lf & ~st_s2.lf;
      mev[3] = st_s1.rf & ~st_s2.rf;
      mev[4] = st_s1.deg & ~st_s2.deg;
      mev[5] = st_s1.uncorr;
      mev[6] = st_s1.cdc_err & ~st_s2.cdc_err;
      mev[7] = st_s1.skew_err & ~st_s2.skew_err;
      mstatus_next = mstatus | mev;
    end
  end

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (rst_n) begin
      mtime   <= mtime_next;
      mstatus <= mstatus_next;
      st_s2   <= st_s1;
      st_s1   <= st_now();
    end
  end

  // Expected read value in the first access cycle
  function automatic logic [31:0] model_read(int w, longint unsigned a1);
    int lo_k;
    int i;
    lo_k = int'((a1 - 2) % HIST);
    case (w * 4)
      'h0D4: begin
        mtime_snap = mtime[79:32];
        return mtime[31:0];
      end
      'h0D8:   return mtime_snap[31:0];
      'h0DC:   return {16'd0, mtime_snap[47:32]};
      'h0D0:   return 0;
      'h100:   return {2'd0, st_skew, 6'd0, st_skew_err, st_align, st_prbs, st_lock};
      'h104:   return {8'd0, st_map};
      'h108:   return {28'd0, st_cdc_err, st_deg, st_rf, st_lf};
      'h140:   return {24'd0, mstatus};
      'h148:   return {24'd0, mstatus & mval['h144/4][7:0]};
      default: ;
    endcase
    if (w * 4 >= 'h200 && w * 4 < 'h200 + 8 * STATS) begin
      i = (w * 4 - 'h200) / 8;
      if (w % 2 == 1) return snap_tx[i];
      snap_tx[i] = cum_tx[i][lo_k][63:32];
      return cum_tx[i][lo_k][31:0];
    end
    if (w * 4 >= 'h300 && w * 4 < 'h300 + 8 * STATS) begin
      i = (w * 4 - 'h300) / 8;
      if (w % 2 == 1) return snap_rx[i];
      snap_rx[i] = cum_rx[i][lo_k][63:32];
      return cum_rx[i][lo_k][31:0];
    end
    if (w * 4 >= 'h400 && w * 4 < 'h400 + 4 * RXCNT) return rx_counters[(w-'h100)*32+:32];
    return mval[w];
  endfunction

  // Apply a write at the end of the first access cycle
  function automatic void model_write(int w, logic [31:0] data, logic [3:0] strb);
    logic [31:0] m;
    logic [31:0] v;
    m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (acc[w] == RW) begin
      v = ((mval[w] & ~m) | (data & m)) & wmask[w];
      if (w == 'h044 / 4) begin
        if (v[3:0] < 2) v[3:0] = 2;
        if (v[3:0] > 13) v[3:0] = 13;
        if (v[11:8] == 0) v[11:8] = 1;
        if (v[15:12] == 0) v[15:12] = 1;
      end
      mval[w] = v;
    end else if (acc[w] == W1C) begin
      mstatus_next = (mstatus & ~(data[7:0] & m[7:0])) | mev;
    end else if (acc[w] == WO) begin
      if (strb[0] && data[0]) mtime_next = {mval['h0CC/4][15:0], mval['h0C8/4], mval['h0C4/4]};
    end
  endfunction

  // APB master: one transfer, checked against the model
  bit reset_seen;
  always @(negedge rst_n) reset_seen = 1;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     input bit check = 1);
    int w;
    int waits;
    logic [31:0] expect_data;
    bit expect_err;
    bit done;
    w = int'(addr[11:2]);
    @(negedge clk);
    #0.25;
    reset_seen = !rst_n;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    pprot = 3'($urandom());
    expect_err = (acc[w] == NONE) || (write && acc[w] == RO);
    expect_data = '0;
    @(negedge clk);
    #0.25;
    penable = 1'b1;
    // First access cycle: the block decodes and commits here
    if (rst_n && !reset_seen) begin
      if (!write && !expect_err) expect_data = model_read(w, cyc);
      if (write && !expect_err) model_write(w, data, strb);
    end
    waits = 0;
    done  = 0;
    while (!done) begin
      if (pready === 1'b1) begin
        done  = 1;
        rdata = prdata;
        err   = pslverr;
      end else begin
        if (pready !== 1'b0) fail("pready unknown");
        waits++;
        if (waits > 4) begin
          fail("pready watchdog");
          done = 1;
          err  = 1;
        end
        @(negedge clk);
        #0.25;
      end
    end
    if (check) begin
      if (reset_seen || !rst_n) begin
        if (err !== 1'b1 || rdata !== 32'd0)
          fail($sformatf("access across reset at %h: err %b data %h", addr, err, rdata));
      end else begin
        if (waits != 1) fail($sformatf("%0d wait states at %h", waits, addr));
        if (err !== expect_err)
          fail($sformatf(
               "%s %h (%s): pslverr %b, expected %b",
               write ? "write" : "read",
               addr,
               rname[w],
               err,
               expect_err
               ));
        if (rdata !== expect_data)
          fail($sformatf(
               "%s %h (%s): prdata %h, expected %h",
               write ? "write" : "read",
               addr,
               rname[w],
               rdata,
               expect_data
               ));
      end
    end
    @(posedge clk);
    #0.1;
    if ($urandom_range(1) == 1) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(0, addr, 0, 0, data, err);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1, addr, data, strb, unused, err);
  endtask

  task automatic idle(input int n);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // Reset: assert after a falling edge, release after a rising edge
  task automatic do_reset(input int cycles);
    @(negedge clk);
    #0.5;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  task automatic section(input string name);
    section_errors = 0;
    $display("test: %s", name);
  endtask

  task automatic end_section(input string name);
    if (section_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, section_errors);
    end
  endtask

  // Compare every register with the model
  task automatic read_all();
    logic [31:0] d;
    for (int w = 0; w < 1024; w++) if (acc[w] != NONE) rd(12'(w * 4), d);
  endtask

  // Check the configuration outputs against the model
  task automatic check_cfg();
    logic [31:0] exp_word;
    exp_word = {
      26'd0, cfg_credit_en, cfg_retry_en, cfg_prbs_rx_en, cfg_prbs_tx_en, cfg_fault_en, cfg_bypass
    };
    if (exp_word !== mval['h040/4]) fail("cfg outputs differ from CTRL");
    if ({cfg_lock_bad, cfg_lock_good, 4'd0, cfg_mk_period_log2} !== mval['h044/4][15:0])
      fail("cfg outputs differ from LANE_CFG");
    if ({9'd0, cfg_inj_lane, 2'd0, cfg_inj_mode, 3'd0, cfg_inj_count, 7'd0, cfg_inj_en} !==
        mval['h048/4])
      fail("cfg outputs differ from INJ_CTRL");
    if (cfg_inj_period !== mval['h04C/4][15:0] || cfg_inj_seed !== mval['h050/4][15:0])
      fail("injection period or seed differs");
    if (cfg_deg_window !== mval['h054/4] || {cfg_deg_clr, cfg_deg_set} !== mval['h058/4])
      fail("degraded alarm cfg differs");
    if ({cfg_llr_ack_time, 8'd0, cfg_llr_ack_frames} !== mval['h060/4] ||
        cfg_llr_replay_timeout !== mval['h064/4][19:0] ||
        cfg_llr_nack_resend !== mval['h068/4][15:0] || cfg_llr_refresh !== mval['h06C/4][15:0])
      fail("retry cfg differs");
    if (cfg_cbf_deadline !== mval['h070/4][15:0]) fail("credit deadline differs");
    for (int c = 0; c < 8; c++) begin
      if (cfg_cbf_tx_buf[15*c+:15] !== mval['h080/4+c][14:0]) fail("cbf tx buffer differs");
      if (cfg_cbf_rx_buf[15*c+:15] !== mval['h0A0/4+c][14:0]) fail("cbf rx buffer differs");
    end
  endtask

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("FAIL watchdog after %0d cycles", MAX_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // Tests
  initial begin
    logic [31:0] d;
    logic [31:0] lo;
    logic [31:0] hi;
    bit err;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test: csr seed %0d", seed);
    map_init();
    model_reset();
    for (int i = 0; i < RXCNT; i++) rx_counters[i*32+:32] = $urandom();
    st_map  = 24'($urandom());
    st_skew = 6'($urandom());
    st_prbs = 8'($urandom());
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;

    section("reset values and access types");
    read_all();
    check_cfg();
    for (int w = 0; w < 1024; w++) begin
      if (acc[w] == RO) begin
        apb(1, 12'(w * 4), 32'hFFFF_FFFF, 4'hF, d, err);
      end
    end
    read_all();
    end_section("reset values and access types");

    section("C register header");
    for (int w = 0; w < 1024; w++) begin
      int offset, reset, fields;
      if (acc[w] == NONE) continue;
      if (csr_header_lookup(rname[w], offset, reset, fields) == 0) begin
        fail($sformatf("%s missing from the header", rname[w]));
        continue;
      end
      if (offset != w * 4) fail($sformatf("%s offset %h in the header", rname[w], offset));
      if (reset != rstv[w]) fail($sformatf("%s reset %h in the header", rname[w], reset));
      if (acc[w] == RW && fields != wmask[w])
        fail($sformatf("%s fields %h in the header, expected %h", rname[w], fields, wmask[w]));
    end
    end_section("C register header");

    section("write and read back");
    for (int w = 0; w < 1024; w++) begin
      if (acc[w] == RW) begin
        wr(12'(w * 4), 32'hFFFF_FFFF);
        rd(12'(w * 4), d);
        wr(12'(w * 4), 32'h0000_0000);
        rd(12'(w * 4), d);
        wr(12'(w * 4), $urandom());
        rd(12'(w * 4), d);
      end
    end
    for (int n = 0; n < 16; n++) begin
      wr('h044, $urandom());
      rd('h044, d);
    end
    check_cfg();
    end_section("write and read back");

    section("byte strobes");
    for (int n = 0; n < 400; n++) begin
      int w;
      do w = $urandom_range(1023); while (acc[w] != RW);
      wr(12'(w * 4), $urandom(), 4'($urandom()));
      if ($urandom_range(3) == 0) rd(12'(w * 4), d);
    end
    read_all();
    check_cfg();
    end_section("byte strobes");

    section("unmapped addresses");
    for (int w = 0; w < 1024; w++) begin
      if (acc[w] == NONE) begin
        apb(0, 12'(w * 4), 0, 0, d, err);
        apb(1, 12'(w * 4 + $urandom_range(3)), $urandom(), 4'hF, d, err);
      end
    end
    read_all();
    end_section("unmapped addresses");

    section("interrupts, write-one-to-clear and raise wins");
    wr('h144, 32'hFF);
    // Raise every source by an edge
    st_lock  = 8'hFF;
    st_align = 1'b1;
    idle(4);
    rd('h140, d);
    st_lock = 8'hF7;
    st_lf = 1'b1;
    st_rf = 1'b1;
    st_deg = 1'b1;
    st_cdc_err = 1'b1;
    st_skew_err = 1'b1;
    @(negedge clk);
    st_uncorr = 1'b1;
    @(negedge clk);
    st_uncorr = 1'b0;
    idle(4);
    rd('h140, d);
    if (d !== 32'hFF) fail($sformatf("IRQ_STATUS %h after all sources", d));
    rd('h148, d);
    rd('h108, d);
    rd('h100, d);
    // Clear some bits, keep others
    wr('h140, 32'h0000_00A5);
    rd('h140, d);
    wr('h144, 32'h0000_0000);
    rd('h148, d);
    wr('h140, 32'hFFFF_FFFF, 4'h2);
    rd('h140, d);
    wr('h140, 32'hFFFF_FFFF);
    rd('h140, d);
    if (d !== 32'h0) fail("IRQ_STATUS not cleared");
    // Raise in the cycle of the clear: the uncorrectable pulse is given in the
    // setup cycle, so it reaches the status register in the first access cycle
    wr('h144, 32'h20);
    wr('h140, 32'h0);
    fork
      wr('h140, 32'h20);
      begin
        @(negedge clk);
        #0.3;
        st_uncorr = 1'b1;
        @(posedge clk);
        #0.3;
        st_uncorr = 1'b0;
      end
    join
    idle(3);
    rd('h140, d);
    if (d[5] !== 1'b1) fail("raise did not win over clear");
    if (irq !== 1'b1) fail("irq not asserted");
    wr('h140, 32'h20);
    idle(2);
    rd('h140, d);
    if (d[5] !== 1'b0) fail("clear after raise failed");
    if (irq !== 1'b0) fail("irq still asserted");
    // Falling edges: lock lost and align change
    wr('h144, 32'hFF);
    wr('h140, 32'hFF);
    st_align = 1'b0;
    st_lock = 8'h00;
    st_lf = 1'b0;
    idle(3);
    rd('h140, d);
    if (d !== 32'h03) fail($sformatf("IRQ_STATUS %h after falling edges", d));
    wr('h140, 32'hFF);
    // Random source activity with random clears
    for (int n = 0; n < 200; n++) begin
      st_lock = 8'($urandom());
      st_align = 1'($urandom());
      st_lf = 1'($urandom());
      st_rf = 1'($urandom());
      st_deg = 1'($urandom());
      st_uncorr = 1'($urandom());
      st_cdc_err = 1'($urandom());
      st_skew_err = 1'($urandom());
      case ($urandom_range(
          3
      ))
        0: wr('h140, $urandom(), 4'($urandom()));
        1: wr('h144, $urandom());
        2: rd('h140, d);
        default: rd('h148, d);
      endcase
    end
    st_uncorr = 1'b0;
    idle(3);
    rd('h140, d);
    end_section("interrupts, write-one-to-clear and raise wins");

    section("64-bit counters with snapshot");
    ev_on = 1;
    for (int n = 0; n < 300; n++) begin
      int i;
      i = $urandom_range(STATS - 1);
      rd(12'('h200 + 8 * i), lo);
      rd(12'('h204 + 8 * i), hi);
      i = $urandom_range(STATS - 1);
      rd(12'('h300 + 8 * i), lo);
      if ($urandom_range(3) == 0) rd(12'('h300 + 8 * $urandom_range(STATS - 1)), lo);
      rd(12'('h304 + 8 * i), hi);
    end
    // Drive the byte counters across several 2^32 boundaries while reading
    ev_max_bytes = 16'hFFFF;
    for (int n = 0; n < 4_000; n++) begin
      rd(12'('h200 + 8 * BYTES_OK), lo);
      rd(12'('h204 + 8 * BYTES_OK), hi);
      rd(12'('h300 + 8 * BYTES_OK), lo);
      rd(12'('h304 + 8 * BYTES_OK), hi);
      if (n % 1000 == 0) $display("test: counters, %0d reads at cycle %0d", 4 * n, cyc);
    end
    // Place a low-word read at each cycle around a carry into the high word
    ev_on = 0;
    ev_const = 1;
    for (int delta = -2; delta <= 2; delta++) begin
      longint unsigned now;
      longint unsigned wrap_cycle;
      longint unsigned steps;
      longint target;
      logic [63:0] count;
      idle(2);
      #0.3;
      now   = cyc;
      count = cum_tx[BYTES_OK][int'(now%HIST)];
      steps = ((count | 64'hFFFF_FFFF) + 1 - count + 64'hFFFE) / 64'hFFFF;
      if (steps < 16) steps += 65537;
      // The event of wrap_cycle carries; the high word takes it two cycles later
      wrap_cycle = now + steps;
      $display("test: counters, carry expected in cycle %0d, now %0d", wrap_cycle, now);
      target = longint'(wrap_cycle) + 2 + longint'(delta);
      while (longint'(cyc) + 2 < target) @(negedge clk);
      #0.3;
      rd(12'('h200 + 8 * BYTES_OK), lo);
      rd(12'('h204 + 8 * BYTES_OK), hi);
      $display("test: counters, read at carry offset %0d, high word %0d", delta, hi);
    end
    ev_const = 0;
    if (cum_tx[BYTES_OK][int'((cyc-1)%HIST)][63:32] < 5)
      fail("byte counter made fewer than five carries");
    ev_on = 0;
    idle(4);
    for (int i = 0; i < STATS; i++) begin
      rd(12'('h200 + 8 * i), lo);
      rd(12'('h204 + 8 * i), hi);
      rd(12'('h300 + 8 * i), lo);
      rd(12'('h304 + 8 * i), hi);
    end
    end_section("64-bit counters with snapshot");

    section("RX counter snapshot vector");
    for (int n = 0; n < 4; n++) begin
      for (int i = 0; i < RXCNT; i++) rx_counters[i*32+:32] = $urandom();
      for (int i = 0; i < RXCNT; i++) rd(12'('h400 + 4 * i), d);
    end
    end_section("RX counter snapshot vector");

    section("time counter increment and load");
    for (int n = 0; n < 20; n++) begin
      rd('h0D4, lo);
      idle($urandom_range(3));
      rd('h0D8, d);
      rd('h0DC, d);
    end
    wr('h0C0, 32'hFFFF_FFFF);
    wr('h0C4, 32'hFFFF_0000);
    wr('h0C8, 32'hFFFF_FFFF);
    wr('h0CC, 32'h0000_FFFF);
    wr('h0D0, 32'h1);
    for (int n = 0; n < 200; n++) begin
      rd('h0D4, lo);
      rd('h0D8, d);
      rd('h0DC, d);
    end
    for (int n = 0; n < 200; n++) begin
      case ($urandom_range(
          6
      ))
        0: wr('h0C0, $urandom());
        1: wr(12'('h0C4 + 4 * $urandom_range(2)), $urandom(), 4'($urandom()));
        2: wr('h0D0, $urandom(), 4'($urandom()));
        3: rd('h0D4, d);
        4: rd('h0D8, d);
        5: rd('h0DC, d);
        default: idle($urandom_range(5));
      endcase
    end
    wr('h0D0, 32'h0, 4'h0);
    rd('h0D0, d);
    end_section("time counter increment and load");

    section("access in the first cycle after reset");
    ev_on = 1;
    for (int n = 0; n < 20; n++) begin
      do_reset($urandom_range(1, 4));
      if (n % 2 == 0) begin
        wr('h008, $urandom());
        rd('h008, d);
      end else begin
        rd(12'('h200 + 8 * BYTES_OK), d);
        rd(12'('h204 + 8 * BYTES_OK), d);
        rd('h0D4, d);
      end
      idle($urandom_range(3));
      rd('h044, d);
    end
    ev_on = 0;
    read_all();
    check_cfg();
    end_section("access in the first cycle after reset");

    section("reset in mid-access");
    for (int n = 0; n < 40; n++) begin
      int w;
      int when;
      do w = $urandom_range(1023); while (acc[w] != RW);
      wr(12'(w * 4), $urandom());
      when = $urandom_range(3);
      fork
        apb(1, 12'(w * 4), $urandom(), 4'hF, d, err);
        begin
          // Assert reset in the setup cycle, the access cycle or the last cycle
          repeat (when) @(negedge clk);
          #0.5;
          rst_n = 1'b0;
        end
      join
      repeat ($urandom_range(1, 3)) @(posedge clk);
      // Transfers while held in reset complete at once with an error
      apb(0, 12'(w * 4), 0, 0, d, err);
      if (err !== 1'b1) fail("read in reset without pslverr");
      // Release between the setup and the access phase
      fork
        apb(1, 12'(w * 4), $urandom(), 4'hF, d, err);
        begin
          @(posedge clk);
          #0.2;
          rst_n = 1'b1;
        end
      join
      rd(12'(w * 4), d);
    end
    read_all();
    check_cfg();
    end_section("reset in mid-access");

    idle(4);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr test failed");
    $finish;
  end

endmodule
