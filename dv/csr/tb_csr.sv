// Register block testbench


module tb_csr;

  localparam int RXCNT = 39;
  localparam int STATS = 14;
  localparam int EVS = 23;
  localparam int IRQS = 10;
  localparam int EVENTS = 13;
  localparam int BYTES_OK = 13;
  localparam int DROP_LINK_DOWN = 12;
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
  logic [3:0] llr_drop = '0;
  logic st_llr_to = 1'b0;
  logic st_cbf_ovf = 1'b0;

  // Unit event inputs, in the order of the event counters, with their widths
  localparam int EV_WIDTH[EVS] = '{2, 5, 5, 1, 2, 5, 2, 4, 5, 1, 1, 1, 1, 1, 1, 4, 1, 1, 2, 1, 1, 2, 2};
  logic [4:0] unit_ev[EVS];
  initial for (int i = 0; i < EVS; i++) unit_ev[i] = '0;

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

  bd_csr dut (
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
      .bd_csr_tx_frame       (mtx_ev[23:0]),
      .bd_csr_tx_bytes       (mtx_bytes),
      .bd_mtx_ev_drop        (mtx_ev[25:24]),
      .bd_csr_rx_frame       (mrx_ev[23:0]),
      .bd_csr_rx_bytes       (mrx_bytes),
      .bd_csr_rx_retry       (unit_ev[6][1:0]),
      .bd_llr_ev_link_drop   (llr_drop),
      .bd_mtx_ev_abort       (unit_ev[0][1:0]),
      .bd_mtx_ev_debt_paid   (unit_ev[1][4:0]),
      .bd_mtx_ev_filler      (unit_ev[2][4:0]),
      .bd_mtx_ev_ts_lost     (unit_ev[3][0:0]),
      .bd_pcs_ev_msg_sent    (unit_ev[4][1:0]),
      .bd_lane_ev_inj_sym    (unit_ev[5][4:0]),
      .bd_mrx_ev_msg_drop    (unit_ev[7][3:0]),
      .bd_mrx_ev_empty_frame (unit_ev[8][4:0]),
      .bd_mrx_ev_verdict_bad (unit_ev[9][0:0]),
      .bd_mrx_ev_overflow    (unit_ev[10][0:0]),
      .bd_llr_ev_nack_sent   (unit_ev[11][0:0]),
      .bd_llr_ev_nack_taken  (unit_ev[12][0:0]),
      .bd_llr_ev_replay      (unit_ev[13][0:0]),
      .bd_llr_ev_timeout     (unit_ev[14][0:0]),
      .bd_llr_ev_dup         (unit_ev[15][3:0]),
      .bd_llr_ev_future      (unit_ev[16][0:0]),
      .bd_llr_ev_init        (unit_ev[17][0:0]),
      .bd_cbf_ev_drop        (unit_ev[18][1:0]),
      .bd_cbf_ev_overflow    (unit_ev[19][0:0]),
      .bd_cdc_ev_insert      (unit_ev[20][0:0]),
      .bd_mrx_ev_undersize   (unit_ev[21][1:0]),
      .bd_mrx_ev_oversize    (unit_ev[22][1:0]),
      .bd_llr_alarm_timeout  (st_llr_to),
      .bd_cbf_alarm_overflow (st_cbf_ovf),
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

  import "DPI-C" function int csr_header_index(input string name);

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
    def("VERSION", 'h004, RO, 0, 32'h0001_0002);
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
    def("IRQ_ENABLE", 'h144, RW, 32'h0000_03FF, 0);
    def("IRQ_PENDING", 'h148, RO, 0, 0);
    for (int i = 0; i < STATS; i++) begin
      def($sformatf("TX_STAT%0d_LO", i), 'h200 + 8 * i, RO, 0, 0);
      def($sformatf("TX_STAT%0d_HI", i), 'h204 + 8 * i, RO, 0, 0);
      def($sformatf("RX_STAT%0d_LO", i), 'h300 + 8 * i, RO, 0, 0);
      def($sformatf("RX_STAT%0d_HI", i), 'h304 + 8 * i, RO, 0, 0);
    end
    for (int i = 0; i < RXCNT; i++) def($sformatf("RX_CNT%0d", i), 'h400 + 4 * i, RO, 0, 0);
    for (int i = 0; i < EVS; i++) begin
      def($sformatf("EV_STAT%0d_LO", i), 'h500 + 8 * i, RO, 0, 0);
      def($sformatf("EV_STAT%0d_HI", i), 'h504 + 8 * i, RO, 0, 0);
    end
  endfunction

  // Model state
  logic [79:0] mtime;
  logic [79:0] mtime_next;
  logic [47:0] mtime_snap;
  logic [63:0] cum_tx[STATS][HIST];
  logic [63:0] cum_rx[STATS][HIST];
  logic [31:0] snap_tx[STATS];
  logic [31:0] snap_rx[STATS];
  logic [63:0] cum_ev[EVS][HIST];
  logic [31:0] snap_ev[EVS];
  logic [IRQS-1:0] mstatus;
  logic [IRQS-1:0] mstatus_next;
  logic [IRQS-1:0] mev;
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
    logic cbf_ovf;
    logic llr_to;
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
    for (int i = 0; i < EVS; i++) begin
      for (int h = 0; h < HIST; h++) cum_ev[i][h] = '0;
      snap_ev[i] = '0;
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
    s.cbf_ovf = st_cbf_ovf;
    s.llr_to = st_llr_to;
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
      llr_drop <= '0;
      for (int i = 0; i < EVS; i++) unit_ev[i] <= '0;
    end else begin
      logic [25:0] tev, rev;
      logic [15:0] tby, rby;
      logic [3:0] rdrop;
      if (time_now !== mtime) fail($sformatf("time_now %h, model %h", time_now, mtime));
      if (irq !== |(mstatus & mval['h144/4][IRQS-1:0]))
        fail($sformatf("irq %b, status %h enable %h", irq, mstatus, mval['h144/4]));
      if (time_incr !== mval['h0C0/4]) fail("time_incr differs from TIME_INCR");
      tev = '0;
      rev = '0;
      tby = '0;
      rby = '0;
      rdrop = '0;
      if (ev_const) begin
        tby = 16'hFFFF;
      end else if (ev_on) begin
        tev = 26'($urandom());
        rev = 26'($urandom() & 32'h00FF_FFFF);
        tby = 16'($urandom_range(ev_max_bytes));
        rby = 16'($urandom_range(ev_max_bytes));
        rdrop = 4'($urandom_range(8));
      end
      mtx_ev <= tev;
      for (int i = 0; i < EVS; i++) begin
        logic [4:0] v;
        v = '0;
        if (ev_on) v = 5'($urandom_range((1 << EV_WIDTH[i]) - 1));
        else if (ev_const) v = 5'((1 << EV_WIDTH[i]) - 1);
        unit_ev[i] <= v;
        cum_ev[i][k] = cum_ev[i][(k+HIST-1)%HIST] + 64'(v);
      end
      mrx_ev <= rev;
      mtx_bytes <= tby;
      mrx_bytes <= rby;
      llr_drop <= rdrop;
      for (int i = 0; i < STATS; i++) begin
        logic [63:0] ti, ri;
        ti = (i == BYTES_OK) ? 64'(tby) : 64'(tev[2*i+:2]);
        ri = (i == BYTES_OK) ? 64'(rby) : (i == DROP_LINK_DOWN) ? 64'(rdrop) : 64'(rev[2*i+:2]);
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
      mev[8] = st_s1.cbf_ovf;
      mev[9] = st_s1.llr_to;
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
      'h140:   return 32'(mstatus);
      'h148:   return 32'(mstatus & mval['h144/4][IRQS-1:0]);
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
    if (w * 4 >= 'h500 && w * 4 < 'h500 + 8 * EVS) begin
      i = (w * 4 - 'h500) / 8;
      if (w % 2 == 1) return snap_ev[i];
      snap_ev[i] = cum_ev[i][lo_k][63:32];
      return cum_ev[i][lo_k][31:0];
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
      mstatus_next = (mstatus & ~(data[IRQS-1:0] & m[IRQS-1:0])) | mev;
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

  // Idle level of each interrupt source, and a task that makes its event
  task automatic source_idle(input int b);
    case (b)
      0: st_lock = 8'hFF;
      1: ;
      2: st_lf = 1'b0;
      3: st_rf = 1'b0;
      4: st_deg = 1'b0;
      5: st_uncorr = 1'b0;
      6: st_cdc_err = 1'b0;
      7: st_skew_err = 1'b0;
      8: st_cbf_ovf = 1'b0;
      default: st_llr_to = 1'b0;
    endcase
  endtask

  // Pulse sources stay high up to the next rising edge, so the event is
  // present in exactly the cycle in which it is raised
  task automatic source_event(input int b);
    case (b)
      0: st_lock = 8'h00;
      1: st_align = ~st_align;
      2: st_lf = 1'b1;
      3: st_rf = 1'b1;
      4: st_deg = 1'b1;
      5: st_uncorr = 1'b1;
      6: st_cdc_err = 1'b1;
      7: st_skew_err = 1'b1;
      8: st_cbf_ovf = 1'b1;
      default: st_llr_to = 1'b1;
    endcase
    if (b == 5 || b == 8 || b == 9) begin
      fork
        begin
          @(posedge clk);
          #0.3;
          source_idle(b);
        end
      join_none
    end
  endtask

  // Place the low word of one unit event counter just below a carry. The bank
  // adds at most 31 a cycle, so a carry cannot be reached by counting alone.
  task automatic preload_event(input int i, input logic [31:0] value);
    case (i)
      0: dut.u_counters.u_evs.g_cnt[0].low_q = value;
      1: dut.u_counters.u_evs.g_cnt[1].low_q = value;
      2: dut.u_counters.u_evs.g_cnt[2].low_q = value;
      3: dut.u_counters.u_evs.g_cnt[3].low_q = value;
      4: dut.u_counters.u_evs.g_cnt[4].low_q = value;
      5: dut.u_counters.u_evs.g_cnt[5].low_q = value;
      6: dut.u_counters.u_evs.g_cnt[6].low_q = value;
      7: dut.u_counters.u_evs.g_cnt[7].low_q = value;
      8: dut.u_counters.u_evs.g_cnt[8].low_q = value;
      9: dut.u_counters.u_evs.g_cnt[9].low_q = value;
      10: dut.u_counters.u_evs.g_cnt[10].low_q = value;
      11: dut.u_counters.u_evs.g_cnt[11].low_q = value;
      12: dut.u_counters.u_evs.g_cnt[12].low_q = value;
      13: dut.u_counters.u_evs.g_cnt[13].low_q = value;
      14: dut.u_counters.u_evs.g_cnt[14].low_q = value;
      15: dut.u_counters.u_evs.g_cnt[15].low_q = value;
      16: dut.u_counters.u_evs.g_cnt[16].low_q = value;
      17: dut.u_counters.u_evs.g_cnt[17].low_q = value;
      18: dut.u_counters.u_evs.g_cnt[18].low_q = value;
      19: dut.u_counters.u_evs.g_cnt[19].low_q = value;
      20: dut.u_counters.u_evs.g_cnt[20].low_q = value;
      21: dut.u_counters.u_evs.g_cnt[21].low_q = value;
      22: dut.u_counters.u_evs.g_cnt[22].low_q = value;
      default: fail($sformatf("no event counter %0d", i));
    endcase
    for (int h = 0; h < HIST; h++) cum_ev[i][h][31:0] = value;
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
    begin
      string ev_names[EVS] = '{
          "TX_ABORT",
          "TX_DEBT_PAID",
          "TX_FILLER",
          "TX_TS_LOST",
          "TX_MSG_SENT",
          "TX_INJ_SYM",
          "RX_RETRY",
          "RX_MSG_DROP",
          "RX_EMPTY_FRAME",
          "RX_VERDICT_BAD",
          "RX_OVERFLOW",
          "LLR_NACK_SENT",
          "LLR_NACK_TAKEN",
          "LLR_REPLAY",
          "LLR_TIMEOUT",
          "LLR_DUP",
          "LLR_FUTURE",
          "LLR_INIT",
          "CBF_DROP",
          "CBF_OVERFLOW",
          "CDC_INSERT",
          "RX_UNDERSIZE",
          "RX_OVERSIZE"
      };
      string irq_names[IRQS] = '{
          "LOCK_LOST",
          "ALIGN_CHANGE",
          "LOCAL_FAULT",
          "REMOTE_FAULT",
          "DEG_ALARM",
          "UNCORR",
          "CDC_ERR",
          "SKEW_ERR",
          "CREDIT_OVERFLOW",
          "RETRY_TIMEOUT"
      };
      for (int i = 0; i < EVS; i++) begin
        if (csr_header_index({"BD_EVS_", ev_names[i]}) != i)
          fail($sformatf("BD_EVS_%s is not %0d in the header", ev_names[i], i));
      end
      for (int i = 0; i < IRQS; i++) begin
        if (csr_header_index({"BD_IRQ_STATUS_", irq_names[i], "_SHIFT"}) != i)
          fail($sformatf("IRQ bit %s is not %0d in the header", irq_names[i], i));
      end
      if (csr_header_index("BD_RXCNT_MSG_DROP") != 36 || csr_header_index("BD_RXCNT_MK_CW") != 37 ||
          csr_header_index("BD_RXCNT_CDC_DELETE") != 38)
        fail("RX counter indexes differ in the header");
      if (csr_header_index("BD_STAT_LEN_ERR") != 2 || csr_header_index("BD_STAT_BIN_64") != 4 ||
          csr_header_index("BD_STAT_BIN_1519_MAX") != 10)
        fail("statistics indexes differ in the header");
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
    wr('h144, 32'h3FF);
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
    st_llr_to = 1'b1;
    st_cbf_ovf = 1'b1;
    @(negedge clk);
    st_uncorr = 1'b0;
    st_llr_to = 1'b0;
    st_cbf_ovf = 1'b0;
    idle(4);
    rd('h140, d);
    if (d !== 32'h3FF) fail($sformatf("IRQ_STATUS %h after all sources", d));
    rd('h148, d);
    rd('h108, d);
    rd('h100, d);
    // Clear some bits, keep others
    wr('h140, 32'h0000_02A5);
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
    wr('h144, 32'h3FF);
    wr('h140, 32'h3FF);
    st_align = 1'b0;
    st_lock = 8'h00;
    st_lf = 1'b0;
    idle(3);
    rd('h140, d);
    if (d !== 32'h03) fail($sformatf("IRQ_STATUS %h after falling edges", d));
    wr('h140, 32'h3FF);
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
      st_llr_to = ($urandom_range(3) == 0);
      st_cbf_ovf = 1'($urandom());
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
    st_llr_to = 1'b0;
    st_cbf_ovf = 1'b0;
    idle(3);
    rd('h140, d);
    end_section("interrupts, write-one-to-clear and raise wins");

    section("write-one-to-clear meeting an event in one cycle");
    wr('h144, 32'h3FF);
    for (int b = 0; b < IRQS; b++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        // Quiet the source and clear every bit
        source_idle(b);
        idle(4);
        wr('h140, 32'h3FF);
        rd('h140, d);
        if (d[b] !== 1'b0) fail($sformatf("bit %0d not clear before the meeting", b));
        // An event present in the setup cycle meets the clear of the sample cycle
        if (offset < 0) begin
          @(negedge clk);
          #0.3;
          source_event(b);
        end
        fork
          wr('h140, 32'(1 << b));
          begin
            repeat (offset + 1) @(negedge clk);
            #0.3;
            if (offset >= 0) source_event(b);
          end
        join
        idle(3);
        rd('h140, d);
        if (d[b] !== (offset >= 0))
          fail($sformatf("bit %0d is %b with the event %0d cycles from the clear", b, d[b], offset));
        if (irq !== (offset >= 0) && d[IRQS-1:0] == 32'(1 << b))
          fail($sformatf("irq %b with bit %0d at %b", irq, b, d[b]));
      end
      source_idle(b);
    end
    st_align = 1'b0;
    st_lock = 8'h00;
    idle(4);
    wr('h140, 32'h3FF);
    wr('h144, 32'h0);
    rd('h140, d);
    end_section("write-one-to-clear meeting an event in one cycle");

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
      if (lo == 0) fail($sformatf("TX statistic %0d stayed at zero under traffic", i));
      rd(12'('h204 + 8 * i), hi);
      rd(12'('h300 + 8 * i), lo);
      if (lo == 0) fail($sformatf("RX statistic %0d stayed at zero under traffic", i));
      rd(12'('h304 + 8 * i), hi);
    end
    end_section("64-bit counters with snapshot");

    section("unit event counters");
    ev_on = 1;
    for (int n = 0; n < 600; n++) begin
      int i;
      i = $urandom_range(EVS - 1);
      rd(12'('h500 + 8 * i), lo);
      if ($urandom_range(3) == 0) rd(12'('h500 + 8 * $urandom_range(EVS - 1)), lo);
      rd(12'('h504 + 8 * i), hi);
      if (n % 200 == 0) $display("test: unit events, %0d reads at cycle %0d", 2 * n, cyc);
    end
    ev_on = 0;
    idle(4);
    for (int i = 0; i < EVS; i++) begin
      rd(12'('h500 + 8 * i), lo);
      rd(12'('h504 + 8 * i), hi);
      if (lo == 0) fail($sformatf("event counter %0d stayed at zero under traffic", i));
    end
    end_section("unit event counters");

    section("unit event counters carry into the high word");
    for (int i = 0; i < EVS; i++) begin
      logic [63:0] count_before;
      int step;
      step = (1 << EV_WIDTH[i]) - 1;
      // Quiet the inputs so that nothing is in flight, then count at the full rate
      ev_on = 0;
      ev_const = 0;
      idle(4);
      @(negedge clk);
      count_before = cum_ev[i][int'(cyc%HIST)];
      preload_event(i, 32'hFFFF_FFFF - 32'(step * $urandom_range(6, 30)) - 32'($urandom_range(step)));
      ev_const = 1;
      for (int n = 0; n < 24; n++) begin
        rd(12'('h500 + 8 * i), lo);
        idle($urandom_range(2));
        rd(12'('h504 + 8 * i), hi);
      end
      ev_const = 0;
      idle(4);
      rd(12'('h500 + 8 * i), lo);
      rd(12'('h504 + 8 * i), hi);
      if (hi != count_before[63:32] + 1)
        fail($sformatf("event counter %0d high word %0d, expected one carry above %0d", i, hi,
                       count_before[63:32]));
      if (i % 8 == 0) $display("test: unit event carry, counter %0d at cycle %0d", i, cyc);
    end
    end_section("unit event counters carry into the high word");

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

    section("core reset in mid-traffic");
    wr('h144, 32'h3FF);
    ev_on = 1;
    for (int n = 0; n < 12; n++) begin
      int i;
      repeat ($urandom_range(4, 40)) begin
        i = $urandom_range(EVS - 1);
        st_cbf_ovf = 1'($urandom());
        st_llr_to = ($urandom_range(3) == 0);
        st_lf = 1'($urandom());
        rd(12'('h500 + 8 * i), lo);
        rd(12'('h504 + 8 * i), hi);
        if ($urandom_range(1)) rd(12'('h200 + 8 * $urandom_range(STATS - 1)), lo);
        else rd('h140, d);
      end
      do_reset($urandom_range(1, 4));
      // Access in the first cycle after reset, then read every counter
      i = $urandom_range(EVS - 1);
      case (n % 3)
        0: rd(12'('h500 + 8 * i), lo);
        1: rd('h140, d);
        default: wr('h144, 32'h3FF);
      endcase
      rd(12'('h504 + 8 * i), hi);
      if (n % 4 == 0) $display("test: reset %0d in traffic at cycle %0d", n, cyc);
    end
    st_llr_to = 1'b0;
    st_cbf_ovf = 1'b0;
    st_lf = 1'b0;
    for (int i = 0; i < EVS; i++) begin
      rd(12'('h500 + 8 * i), lo);
      rd(12'('h504 + 8 * i), hi);
    end
    ev_on = 0;
    idle(4);
    read_all();
    end_section("core reset in mid-traffic");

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
