// fcor constants

// Port widths
localparam integer BD_FCOR_LAMBDA_W = (BD_RS_T + 1) * BD_SYM_W;
localparam integer BD_FCOR_OMEGA_W = BD_RS_T * BD_SYM_W;
localparam integer BD_FCOR_DEG_W = 5;
localparam integer BD_FCOR_OFF_W = 7;
localparam integer BD_FCOR_LINE_IDX_W = 5;
localparam integer BD_FCOR_STAMP_W = 9;
localparam integer BD_FCOR_AGE_W = 12;
localparam integer BD_FCOR_CORR_W = 5;
localparam integer BD_FCOR_LANE_CNT_W = 5;
localparam integer BD_FCOR_LANE_SYM_W = BD_LANES * BD_FCOR_LANE_CNT_W;
localparam integer BD_FCOR_WINDOW_W = 32;
localparam integer BD_FCOR_LEVEL_W = 16;

// Chien search and Forney
localparam integer BD_FCOR_POS_MAX = 136;
localparam integer BD_FCOR_SLOTS = 15;
localparam integer BD_FCOR_RANK_W = 4;
localparam integer BD_FCOR_BANKS = 2;
localparam integer BD_FCOR_MAT_W = 100;

// Forney slots in groups of five, one module each, so that no module of the unit is past
// the layout size at 20 symbols a cycle
localparam integer BD_FCOR_GROUPS = 3;
localparam integer BD_FCOR_GROUP_SLOTS = BD_FCOR_SLOTS / BD_FCOR_GROUPS;

// Cycles from bd_fkes_valid to the verdict outputs, and to the last error values in the
// store, beyond the chunks of the search
localparam integer BD_FCOR_VERDICT_EXTRA = 3;
localparam integer BD_FCOR_PASS1_EXTRA = 4;

// Cycles from a line at the fcor input to its beat, and to the marker verdict
localparam integer BD_FCOR_BEAT_LAT = 2;
localparam integer BD_FCOR_MK_LAT = 3;

// Beat age bases, normal path from the buffer and bypass path from the raw tap
// Both are one cycle short of the beat latency, because a lane whose skew is rounded up is
// stamped up to a cycle after the raw words of its line, and an age cannot be negative.
localparam integer BD_FCOR_AGE_BASE = BD_CWBUF_D + BD_FCOR_BEAT_LAT - 1;
localparam integer BD_FCOR_AGE_BASE_BYP = BD_FCOR_BEAT_LAT;

// Beat window of the assembly, and the bit shift that cuts a beat out of it
localparam integer BD_FCOR_CUT_SHIFT_W = 12;
localparam integer BD_FCOR_CUT_STEPS = 11;

// Offset added to symbol indices so a codeword head in a line stays positive
localparam integer BD_FCOR_BIAS = 128;
localparam integer BD_FCOR_IDX_W = 11;

// Give the Chien positions a cycle at a symbol width
// The fewest positions are taken that cut the codeword into whole chunks of lanes and still
// finish it within the shortest codeword interval: 136 at 100 symbols a cycle, 32 at 20.
function automatic integer bd_fcor_positions;
  input integer syms;
  integer p;
  begin
    bd_fcor_positions = BD_CW_SYMS;
    for (p = BD_CW_SYMS; p >= BD_LANES; p = p - BD_LANES) begin
      if (BD_CW_SYMS % p == 0 && BD_CW_SYMS / p <= BD_CW_SYMS / syms) bd_fcor_positions = p;
    end
  end
endfunction

// Give the lines a beat can reach back over, at a symbol width
function automatic integer bd_fcor_back_lines;
  input integer syms;
  begin
    bd_fcor_back_lines = (BD_BEAT_W / BD_SYM_W + syms) / syms;
  end
endfunction

// Build the powers of alpha, ten bits each
function automatic [10229:0] bd_fcor_exp_table;
  input integer unused;
  reg [9:0] x;
  integer i;
  begin
    x = 10'd1;
    bd_fcor_exp_table = 10230'd0;
    for (i = 0; i < 1023; i = i + 1) begin
      bd_fcor_exp_table[10*i+:10] = x;
      x = {x[8:0], 1'b0} ^ (x[9] ? BD_GF_POLY[9:0] : 10'h000);
    end
    if (unused < 0) bd_fcor_exp_table = 10230'd0;
  end
endfunction

// Build the column matrix of multiplication by alpha^e
function automatic [99:0] bd_fcor_cmat_pow;
  input [10229:0] exp_table;
  input integer e;
  integer j;
  integer base;
  begin
    base = e % 1023;
    if (base < 0) base = base + 1023;
    for (j = 0; j < 10; j = j + 1) bd_fcor_cmat_pow[10*j+:10] = exp_table[10*((base+j)%1023)+:10];
  end
endfunction

// Build the matrices of every Chien term and position, unused positions left zero
function automatic [BD_FCOR_POS_MAX*BD_RS_T*BD_FCOR_MAT_W-1:0] bd_fcor_pos_mats;
  input [10229:0] exp_table;
  input integer positions;
  integer p;
  integer t;
  begin
    for (p = 0; p < BD_FCOR_POS_MAX; p = p + 1) begin
      for (t = 1; t <= BD_RS_T; t = t + 1) begin
        bd_fcor_pos_mats[(p*BD_RS_T+t-1)*BD_FCOR_MAT_W+:BD_FCOR_MAT_W] =
            p < positions ? bd_fcor_cmat_pow(exp_table, t * p) : 100'd0;
      end
    end
  end
endfunction

// Multiply by a constant given as its column matrix
function automatic [9:0] bd_fcor_cmul;
  input [9:0] x;
  input [99:0] m;
  integer j;
  begin
    bd_fcor_cmul = 10'd0;
    for (j = 0; j < 10; j = j + 1) bd_fcor_cmul = bd_fcor_cmul ^ ({10{x[j]}} & m[10*j+:10]);
  end
endfunction
