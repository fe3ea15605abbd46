// Client and APB bus of one port
`timescale 1ps / 1fs

interface bd_top_if (
    input logic clk
);
  logic          rst_n;
  logic          tx_valid;
  logic          tx_ready;
  logic [1023:0] tx_data;
  logic [   7:0] tx_sop;
  logic [   7:0] tx_eop;
  logic [   7:0] tx_err;
  logic [  31:0] tx_empty;
  logic [  23:0] tx_class;
  logic [   7:0] tx_ts_req;
  logic [ 127:0] tx_ts_tag;
  logic [   7:0] tx_credit_ok;

  logic          rx_valid;
  logic [1023:0] rx_data;
  logic [   7:0] rx_sop;
  logic [   7:0] rx_eop;
  logic [  31:0] rx_empty;
  logic [  23:0] rx_class;
  logic [  23:0] rx_status;
  logic [   1:0] rx_ts_valid;
  logic [   5:0] rx_ts_seg;
  logic [ 159:0] rx_ts_time;
  logic [   3:0] rx_ts_replay;

  logic          txts_valid;
  logic [  15:0] txts_tag;
  logic [  79:0] txts_time;
  logic [   1:0] txts_replay;

  logic          cr_release_valid;
  logic [   2:0] cr_release_class;
  logic [   7:0] cr_release_units;
  logic [   7:0] cr_drained;

  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic [  31:0] prdata;
  logic          pready;
  logic          pslverr;
  logic          irq;
endinterface
