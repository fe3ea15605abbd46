// fcor error value banks and line error patterns

module bd_fcor_store #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fcor_fy_wr_en,
    bd_fcor_fy_wr_bank,
    bd_fcor_fy_wr_chunk,
    bd_fcor_fy_wr_data,
    bd_fcor_fy_done,
    bd_fcor_fy_done_bank,
    bd_fcor_fy_done_bad,
    bd_fsyn_dly_valid,
    bd_fsyn_dly_cw_start,
    bd_fsyn_dly_cw_off,
    bd_fcor_st_err,
    bd_fcor_st_bad
);

  // Shared constants, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_gf.vh"
  `include "bd_fcor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer POS = bd_fcor_positions(SYMS);
  localparam integer CHUNKS = BD_CW_SYMS / POS;
  localparam integer CHUNK_IDX_W = $clog2(CHUNKS);
  localparam integer CHUNK_W = POS * BD_SYM_W;
  localparam integer LINE_W = SYMS * BD_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire bd_fcor_fy_wr_en;
  input wire bd_fcor_fy_wr_bank;
  input wire [CHUNK_IDX_W-1:0] bd_fcor_fy_wr_chunk;
  input wire [CHUNK_W-1:0] bd_fcor_fy_wr_data;
  input wire bd_fcor_fy_done;
  input wire bd_fcor_fy_done_bank;
  input wire bd_fcor_fy_done_bad;
  input wire bd_fsyn_dly_valid;
  input wire bd_fsyn_dly_cw_start;
  input wire [BD_FCOR_OFF_W-1:0] bd_fsyn_dly_cw_off;
  output reg [LINE_W-1:0] bd_fcor_st_err;
  output wire bd_fcor_st_bad;

  localparam integer CW_W = BD_CW_SYMS * BD_SYM_W;
  localparam integer LINES = (BD_CW_SYMS + SYMS - 1) / SYMS;
  localparam integer PAD_W = LINES * LINE_W;
  localparam integer M_W = 5;
  localparam integer LAST_SYM_I = BD_CW_SYMS - 1;
  localparam [10:0] LAST_SYM = LAST_SYM_I[10:0];
  localparam integer STEPS = 5;
  localparam integer GROUP_W = 4 * BD_SYM_W;

  reg  [  BD_FCOR_BANKS*CW_W-1:0] bank_data;
  reg  [       BD_FCOR_BANKS-1:0] bank_valid;
  reg  [       BD_FCOR_BANKS-1:0] bank_bad;
  reg                             read_bank;
  reg  [       BD_FCOR_BANKS-1:0] eng_act;
  reg  [       BD_FCOR_BANKS-1:0] eng_fix;
  reg  [   BD_FCOR_BANKS*M_W-1:0] eng_line;
  reg  [     BD_FCOR_BANKS*7-1:0] eng_off;
  wire                            start;
  reg  [       BD_FCOR_BANKS-1:0] cur_act;
  reg  [       BD_FCOR_BANKS-1:0] cur_fix;
  reg  [   BD_FCOR_BANKS*M_W-1:0] cur_line;
  reg  [     BD_FCOR_BANKS*7-1:0] cur_off;
  reg  [    BD_FCOR_BANKS*11-1:0] cur_tail;
  reg  [BD_FCOR_BANKS*LINE_W-1:0] cur_data;
  reg  [BD_FCOR_BANKS*LINE_W-1:0] prev_data;

  assign start = bd_fsyn_dly_valid && bd_fsyn_dly_cw_start;
  assign bd_fcor_st_bad = !bank_valid[read_bank] || bank_bad[read_bank];

  // Write one chunk of error values
  // Two banks are enough because the codeword after next writes a chunk only after this
  // codeword's last line has been read from it. The bound checker watches this margin.
  always @(posedge clk) begin : l_write
    integer k;
    integer c;
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (bd_fcor_fy_wr_en && bd_fcor_fy_wr_bank == k[0] &&
            bd_fcor_fy_wr_chunk == c[CHUNK_IDX_W-1:0]) begin
          bank_data[CW_W*k+CHUNK_W*c+:CHUNK_W] <= bd_fcor_fy_wr_data;
        end
      end
    end
  end

  // Place a codeword starting in this line in its bank's engine
  always @(*) begin : l_engine
    integer k;
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin
      if (start && read_bank == k[0]) begin
        cur_act[k]           = 1'b1;
        cur_fix[k]           = bank_valid[k] && !bank_bad[k];
        cur_line[M_W*k+:M_W] = {M_W{1'b0}};
        cur_off[7*k+:7]      = bd_fsyn_dly_cw_off;
      end else begin
        cur_act[k]           = eng_act[k];
        cur_fix[k]           = eng_fix[k];
        cur_line[M_W*k+:M_W] = eng_line[M_W*k+:M_W];
        cur_off[7*k+:7]      = eng_off[7*k+:7];
      end
      cur_tail[11*k+:11] = {6'd0, cur_line[M_W*k+:M_W]} * SYMS[10:0] + SYMS[10:0] - 11'd1 -
          {4'd0, cur_off[7*k+:7]};
    end
  end

  // Build the line pattern from the banks in use
  // The older line of the pair is the one that the bank gave in the last valid cycle, so it
  // is taken from a register and only the current line is selected from the bank.
  always @(*) begin : l_pattern
    integer k;
    integer i;
    integer s;
    reg [M_W-1:0] line;
    reg [PAD_W-1:0] padded;
    reg [LINE_W-1:0] cur;
    reg [LINE_W-1:0] prev;
    reg [2*LINE_W-1:0] pair;
    reg [6:0] shift;
    bd_fcor_st_err = {LINE_W{1'b0}};
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin
      line   = cur_line[M_W*k+:M_W];
      padded = {{(PAD_W - CW_W) {1'b0}}, bank_data[CW_W*k+:CW_W]};
      cur    = {LINE_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        cur = cur | (padded[LINE_W*i+:LINE_W] & {LINE_W{line == i[M_W-1:0]}});
      end
      cur_data[LINE_W*k+:LINE_W] = cur;
      prev = line == {M_W{1'b0}} ? {LINE_W{1'b0}} : prev_data[LINE_W*k+:LINE_W];

      // Align the codeword to its offset in the line
      pair = {cur, prev};
      shift = SYMS[6:0] - cur_off[7*k+:7];
      for (s = 0; s < STEPS; s = s + 1) begin
        if (shift[s+2]) pair = pair >> (GROUP_W << s);
      end
      if (cur_act[k] && cur_fix[k]) bd_fcor_st_err = bd_fcor_st_err | pair[LINE_W-1:0];
    end
  end

  // Track the banks and the codewords in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid <= {BD_FCOR_BANKS{1'b0}};
      bank_bad   <= {BD_FCOR_BANKS{1'b0}};
      read_bank  <= 1'b0;
    end else begin
      if (start) begin
        read_bank             <= ~read_bank;
        bank_valid[read_bank] <= 1'b0;
      end
      if (bd_fcor_fy_done) begin
        bank_valid[bd_fcor_fy_done_bank] <= 1'b1;
        bank_bad[bd_fcor_fy_done_bank]   <= bd_fcor_fy_done_bad;
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < BD_FCOR_BANKS; k = k + 1) begin : g_engine
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_act[k]           <= 1'b0;
          eng_fix[k]           <= 1'b0;
          eng_line[M_W*k+:M_W] <= {M_W{1'b0}};
          eng_off[7*k+:7]      <= 7'd0;
        end else if (bd_fsyn_dly_valid) begin
          eng_fix[k]           <= cur_fix[k];
          eng_line[M_W*k+:M_W] <= cur_line[M_W*k+:M_W] + 1'b1;
          eng_off[7*k+:7]      <= cur_off[7*k+:7];
          eng_act[k]           <= cur_act[k] && cur_tail[11*k+:11] < LAST_SYM;
        end
      end

      always @(posedge clk) begin
        if (bd_fsyn_dly_valid) prev_data[LINE_W*k+:LINE_W] <= cur_data[LINE_W*k+:LINE_W];
      end
    end
  endgenerate

endmodule
