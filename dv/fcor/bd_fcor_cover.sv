// fcor verdict cover points

module bd_fcor_cover #(
    parameter integer POS = 136,
    parameter integer CHUNK_IDX_W = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   bd_fcor_ch_valid_s1,
    input logic [CHUNK_IDX_W-1:0] bd_fcor_ch_chunk_s1,
    input logic [        POS-1:0] bd_fcor_ch_root_s1,
    input logic                   bd_fcor_ev_corr_cw,
    input logic                   bd_fcor_ev_uncorr_cw,
    input logic [            4:0] bd_fcor_ev_corr_sym,
    input logic [           39:0] bd_fcor_ev_lane_sym
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Search position p of chunk c is symbol c * POS + p, and symbols from 514 on are parity
  localparam integer DATA_SYMS = 514;
  localparam integer LAST_CHUNK = BD_CW_SYMS / POS - 1;

  // Count the roots in data symbols, one codeword at a time
  function automatic int data_roots(input logic [CHUNK_IDX_W-1:0] chunk,
                                    input logic [POS-1:0] roots);
    data_roots = 0;
    for (int p = 0; p < POS; p++) begin
      if (roots[p] && int'(chunk) * POS + p < DATA_SYMS) data_roots++;
    end
  endfunction

  int data_count;
  int data_total;
  int data_total_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count   <= 0;
      data_total   <= 0;
      data_total_q <= 0;
    end else begin
      if (bd_fcor_ch_valid_s1) begin
        data_count <= (bd_fcor_ch_chunk_s1 == '0 ? 0 : data_count) + data_roots(
            bd_fcor_ch_chunk_s1, bd_fcor_ch_root_s1
        );
        if (bd_fcor_ch_chunk_s1 == CHUNK_IDX_W'(LAST_CHUNK)) begin
          data_total <= data_count + data_roots(bd_fcor_ch_chunk_s1, bd_fcor_ch_root_s1);
        end
      end
      data_total_q <= data_total;
    end
  end

  function automatic bit one_lane(input logic [39:0] lanes, input logic [4:0] total);
    one_lane = 0;
    for (int l = 0; l < BD_LANES; l++) if (lanes[5*l+:5] == total) one_lane = 1;
  endfunction

  // Corrected symbols of each codeword
  // Covergroup expansion leaves members unused, so UNUSEDSIGNAL is off
  // for the rest of the file
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_corrected;
    coverpoint bd_fcor_ev_corr_sym {bins symbols[] = {[1 : 15]};}
  endgroup
  cg_corrected cg_corrected_i = new;
  always @(posedge clk) if (rst_n && bd_fcor_ev_corr_cw) cg_corrected_i.sample();

  cp_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) bd_fcor_ev_uncorr_cw);

  // Fifteen errors, all in parity symbols
  cp_parity_only_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bd_fcor_ev_corr_cw && bd_fcor_ev_corr_sym == 5'd15 && data_total_q == 0);

  // Fifteen errors, all on one lane
  cp_one_lane_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      bd_fcor_ev_corr_cw && bd_fcor_ev_corr_sym == 5'd15
      && one_lane(
      bd_fcor_ev_lane_sym, bd_fcor_ev_corr_sym
  ));

endmodule

bind bd_fcor_forney bd_fcor_cover #(
    .POS(POS),
    .CHUNK_IDX_W(CHUNK_IDX_W)
) u_fcor_cover (.*);
