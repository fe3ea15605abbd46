// Register block APB4 slave

module bd_csr_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    bd_csr_req_s1,
    bd_csr_write_s1,
    bd_csr_addr,
    bd_csr_wdata_s1,
    bd_csr_wmask,
    bd_csr_err,
    bd_csr_rd_en,
    bd_csr_rd_data
);

  // Include the map constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = BD_APB_DATA_W;
  localparam integer ADDR_W = BD_APB_ADDR_W;
  localparam integer BYTE_W = $clog2(BD_APB_STRB_W);
  localparam integer WADDR_W = ADDR_W - BYTE_W;

  input wire clk;
  input wire rst_n;

  // APB4 slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [ADDR_W-1:0] paddr;
  input wire [WORD_W-1:0] pwdata;
  input wire [BD_APB_STRB_W-1:0] pstrb;
  input wire [BD_APB_PROT_W-1:0] pprot;
  output wire [WORD_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Access in decode
  output reg bd_csr_req_s1;
  output reg bd_csr_write_s1;
  output wire [ADDR_W-1:0] bd_csr_addr;
  output reg [WORD_W-1:0] bd_csr_wdata_s1;
  output reg [WORD_W-1:0] bd_csr_wmask;

  // Outcome of the decode
  input wire bd_csr_err;
  input wire bd_csr_rd_en;
  input wire [WORD_W-1:0] bd_csr_rd_data;

  // Ignore the byte offset and the protection level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       BYTE_W-1:0] unused_addr = paddr[BYTE_W-1:0];
  wire [BD_APB_PROT_W-1:0] unused_prot = pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture the setup phase
  reg  [      WADDR_W-1:0] bd_csr_waddr_s1;
  reg  [BD_APB_STRB_W-1:0] bd_csr_strb_s1;
  wire                     bd_csr_setup;

  assign bd_csr_setup = psel & ~penable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_csr_req_s1   <= 1'b0;
      bd_csr_write_s1 <= 1'b0;
      bd_csr_waddr_s1 <= {WADDR_W{1'b0}};
      bd_csr_wdata_s1 <= {WORD_W{1'b0}};
      bd_csr_strb_s1  <= {BD_APB_STRB_W{1'b0}};
    end else begin
      bd_csr_req_s1 <= bd_csr_setup;
      if (bd_csr_setup) begin
        bd_csr_write_s1 <= pwrite;
        bd_csr_waddr_s1 <= paddr[ADDR_W-1:BYTE_W];
        bd_csr_wdata_s1 <= pwdata;
        bd_csr_strb_s1  <= pstrb;
      end
    end
  end

  integer b;

  assign bd_csr_addr = {bd_csr_waddr_s1, {BYTE_W{1'b0}}};

  always @(*) begin
    for (b = 0; b < BD_APB_STRB_W; b = b + 1) begin
      bd_csr_wmask[8*b+:8] = {8{bd_csr_strb_s1[b]}};
    end
  end

  // Answer one cycle after the decode. Reset drives pready and pslverr high,
  // so an access that overlaps reset ends at once with an error.
  reg              bd_csr_ready_q;
  reg              bd_csr_slverr_q;
  reg [WORD_W-1:0] bd_csr_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_csr_ready_q  <= 1'b1;
      bd_csr_slverr_q <= 1'b1;
      bd_csr_rdata_q  <= {WORD_W{1'b0}};
    end else begin
      bd_csr_ready_q <= bd_csr_req_s1;
      if (bd_csr_req_s1) begin
        bd_csr_slverr_q <= bd_csr_err;
        bd_csr_rdata_q  <= bd_csr_rd_en ? bd_csr_rd_data : {WORD_W{1'b0}};
      end
    end
  end

  assign pready  = bd_csr_ready_q;
  assign pslverr = bd_csr_slverr_q;
  assign prdata  = bd_csr_rdata_q;

endmodule
