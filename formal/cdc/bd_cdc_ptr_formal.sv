// Pointer pair proof harness

module bd_cdc_ptr_formal #(
    parameter integer WR_HALF = 2,
    parameter integer RD_HALF = 3,
    parameter integer AW = 2
) (
    input wire wr_want,
    input wire rd_want
);

  localparam integer DEPTH = 1 << AW;

  // Clocks at a fixed rational ratio, free starting phase
  reg [3:0] wr_phase;
  reg [3:0] rd_phase;
  reg wr_clk;
  reg rd_clk;
  reg [4:0] rst_count = 5'd0;
  reg rst_n = 1'b0;
  reg checked = 1'b0;

  // Hold reset over a few edges of both clocks
  always @($global_clock) begin
    if (rst_count != 5'd16) rst_count <= rst_count + 5'd1;
    rst_n <= (rst_count == 5'd16);
    checked <= rst_n;
    wr_phase <= (wr_phase == WR_HALF - 1) ? 4'd0 : wr_phase + 4'd1;
    rd_phase <= (rd_phase == RD_HALF - 1) ? 4'd0 : rd_phase + 4'd1;
    if (wr_phase == WR_HALF - 1) wr_clk <= !wr_clk;
    if (rd_phase == RD_HALF - 1) rd_clk <= !rd_clk;
  end

  always @(*) begin
    assume (wr_phase < WR_HALF);
    assume (rd_phase < RD_HALF);
  end

  // Design under proof
  wire [AW-1:0] wr_addr;
  wire wr_full;
  wire [AW:0] wr_level;
  wire [AW-1:0] rd_addr;
  wire [AW:0] rd_fill;
  wire wr_inc = wr_want && !wr_full;
  wire rd_inc = rd_want && (rd_fill != 0);

  bd_cdc_ptr #(
      .AW(AW)
  ) u_ptr (
      .wr_clk  (wr_clk),
      .wr_rst_n(rst_n),
      .wr_clear(1'b0),
      .wr_inc  (wr_inc),
      .wr_addr (wr_addr),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rst_n),
      .rd_clear(1'b0),
      .rd_inc  (rd_inc),
      .rd_addr (rd_addr),
      .rd_fill (rd_fill)
  );

  // Shadow store of sequence numbers
  reg [AW:0] seq_mem[0:DEPTH-1];
  reg [DEPTH-1:0] held;
  reg [AW:0] wr_seq;
  reg [AW:0] rd_seq;

  always @(posedge wr_clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq <= 0;
    end else if (wr_inc) begin
      seq_mem[wr_addr] <= wr_seq;
      wr_seq <= wr_seq + 1'b1;
    end
  end

  always @(posedge rd_clk or negedge rst_n) begin
    if (!rst_n) rd_seq <= 0;
    else if (rd_inc) rd_seq <= rd_seq + 1'b1;
  end

  // Entries held between write and read
  always @($global_clock) begin
    if (!rst_n) held <= 0;
    else begin
      if (!$past(wr_clk) && wr_clk && $past(wr_inc)) held[$past(wr_addr)] <= 1'b1;
      if (!$past(rd_clk) && rd_clk && $past(rd_inc)) held[$past(rd_addr)] <= 1'b0;
    end
  end

  // True occupancy from the harness counters
  wire [AW:0] used = wr_seq - rd_seq;

  always @(*) begin
    if (checked) begin

      // Addresses follow the counters
      assert (wr_addr == wr_seq[AW-1:0]);
      assert (rd_addr == rd_seq[AW-1:0]);

      // No overwrite, no read past the writer, no early full
      assert (used <= DEPTH);
      assert (rd_fill <= used);
      assert (wr_level >= used);
      assert (wr_full == (wr_level == DEPTH));

      // The head is the next unread entry, in order
      if (rd_fill != 0) assert (held[rd_addr] && seq_mem[rd_addr] == rd_seq);

      // Reach full and a pointer wrap
      cover (wr_full);
      cover (rd_seq == DEPTH + 1);
    end
  end

endmodule
