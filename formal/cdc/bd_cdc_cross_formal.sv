// Crossing reset proof harness

module bd_cdc_cross_formal #(
    parameter integer WR_HALF = 2,
    parameter integer RD_HALF = 3,
    parameter integer AW = 2
) (
    input wire wr_want,
    input wire rd_want,
    input wire rx_reset_req,
    input wire core_reset_req
);

  localparam integer DEPTH = 1 << AW;
  localparam integer SEQ_W = AW + 2;

  // Clocks at a fixed rational ratio, free starting phase
  reg [3:0] wr_phase;
  reg [3:0] rd_phase;
  reg wr_clk;
  reg rd_clk;

  always @($global_clock) begin
    wr_phase <= (wr_phase == WR_HALF - 1) ? 4'd0 : wr_phase + 4'd1;
    rd_phase <= (rd_phase == RD_HALF - 1) ? 4'd0 : rd_phase + 4'd1;
    if (wr_phase == WR_HALF - 1) wr_clk <= !wr_clk;
    if (rd_phase == RD_HALF - 1) rd_clk <= !rd_clk;
  end

  always @(*) begin
    assume (wr_phase < WR_HALF);
    assume (rd_phase < RD_HALF);
  end

  // Domain resets: both held from the start, then asserted at any step and released
  // on a falling edge of their own clock, as the port's reset synchronizers do
  reg rst_rx_n = 1'b0;
  reg rst_core_n = 1'b0;
  wire wr_fall = (wr_phase == WR_HALF - 1) && wr_clk;
  wire rd_fall = (rd_phase == RD_HALF - 1) && rd_clk;

  always @($global_clock) begin
    if (rx_reset_req) rst_rx_n <= 1'b0;
    else if (wr_fall) rst_rx_n <= 1'b1;
    if (core_reset_req) rst_core_n <= 1'b0;
    else if (rd_fall) rst_core_n <= 1'b1;
  end

  // Design under proof
  wire rst_core_cross_n;
  wire rst_rx_cross_n;
  wire wr_run;
  wire rd_run;
  wire [AW-1:0] wr_addr;
  wire wr_full;
  wire [AW:0] wr_level;
  wire [AW-1:0] rd_addr;
  wire [AW:0] rd_fill;
  wire wr_inc = wr_run && wr_want && !wr_full;
  wire rd_inc = rd_run && rd_want && (rd_fill != 0);

  bd_cdc_link u_link (
      .clk_core        (rd_clk),
      .rst_core_n      (rst_core_n),
      .clk_rx          (wr_clk),
      .rst_rx_n        (rst_rx_n),
      .rst_core_cross_n(rst_core_cross_n),
      .rst_rx_cross_n  (rst_rx_cross_n),
      .wr_run          (wr_run),
      .rd_run          (rd_run)
  );

  bd_cdc_ptr #(
      .AW(AW)
  ) u_ptr (
      .wr_clk  (wr_clk),
      .wr_rst_n(rst_rx_cross_n),
      .wr_inc  (wr_inc),
      .wr_addr (wr_addr),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rst_core_cross_n),
      .rd_inc  (rd_inc),
      .rd_addr (rd_addr),
      .rd_fill (rd_fill)
  );

  // Count writes and reads since the last reset of either domain
  wire any_rst_n = rst_rx_n && rst_core_n;
  reg [SEQ_W-1:0] wr_count;
  reg [SEQ_W-1:0] rd_count;

  always @(posedge wr_clk or negedge any_rst_n) begin
    if (!any_rst_n) wr_count <= {SEQ_W{1'b0}};
    else if (wr_inc) wr_count <= wr_count + 1'b1;
  end

  always @(posedge rd_clk or negedge any_rst_n) begin
    if (!any_rst_n) rd_count <= {SEQ_W{1'b0}};
    else if (rd_inc) rd_count <= rd_count + 1'b1;
  end

  wire [SEQ_W-1:0] used = wr_count - rd_count;

  // Remember a reset of each domain that came with entries in flight
  reg rx_reset_mid = 1'b0;
  reg core_reset_mid = 1'b0;

  always @($global_clock) begin
    if (rx_reset_req && any_rst_n && used != 0) rx_reset_mid <= 1'b1;
    if (core_reset_req && any_rst_n && used != 0) core_reset_mid <= 1'b1;
  end

  always @(*) begin

    // A reset of either domain stops both sides at once
    if (!rst_rx_n) assert (!wr_run && !rd_run && !rd_inc);
    if (!rst_core_n) assert (!rd_run && !wr_run && !wr_inc);

    // Stopped writes leave both pointers at zero
    if (rst_rx_n && !wr_run) assert (wr_addr == 0 && wr_level == 0);

    // Both pointers follow the counts since the last reset of either domain
    if (rst_rx_n) assert (wr_addr == wr_count[AW-1:0]);
    if (rst_core_n) assert (rd_addr == rd_count[AW-1:0]);

    // Read only an entry written since that reset, and never write over one not yet read,
    // so every entry is read once and in order
    if (rst_core_n && rd_inc) assert (used != 0);
    if (rst_rx_n && wr_inc) assert (used < DEPTH);

    // Both views of the fill stay conservative
    if (any_rst_n) begin
      assert (used <= DEPTH);
      assert (rd_fill <= used);
      assert (wr_level >= used);
      assert (wr_full == (wr_level == DEPTH));
    end

    // Reach full, a pointer wrap, and reads after a reset of each domain in traffic
    cover (wr_full);
    cover (rd_count == DEPTH + 1);
    cover (rx_reset_mid && rd_inc && rd_count == 1);
    cover (core_reset_mid && rd_inc && rd_count == 1);
  end

endmodule
