// fcor constants

// Chien search and Forney
localparam integer BD_FCOR_CHUNK = 136;
localparam integer BD_FCOR_CHUNKS = 4;
localparam integer BD_FCOR_CHUNK_W = BD_FCOR_CHUNK * BD_SYM_W;
localparam integer BD_FCOR_SLOTS = 15;
localparam integer BD_FCOR_BANKS = 2;
localparam integer BD_FCOR_MAT_W = 100;

// Cycles from bd_fkes_valid to the verdict outputs
localparam integer BD_FCOR_VERDICT_LAT = 7;

// Cycles from a line at the fcor input to its beat, and to the marker verdict
localparam integer BD_FCOR_BEAT_LAT = 2;
localparam integer BD_FCOR_MK_LAT = 3;

// Beat age bases, normal path from the buffer and bypass path from the raw tap
localparam integer BD_FCOR_AGE_BASE = BD_CWBUF_D + BD_FCOR_BEAT_LAT;
localparam integer BD_FCOR_AGE_BASE_BYP = 1 + BD_FCOR_BEAT_LAT;

// Offset added to symbol indices so a codeword head in a line stays positive
localparam integer BD_FCOR_BIAS = 128;
localparam integer BD_FCOR_IDX_W = 11;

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

// Build the matrices of every Chien term and position
function automatic [BD_FCOR_CHUNK*BD_RS_T*BD_FCOR_MAT_W-1:0] bd_fcor_pos_mats;
  input [10229:0] exp_table;
  integer p;
  integer t;
  begin
    for (p = 0; p < BD_FCOR_CHUNK; p = p + 1) begin
      for (t = 1; t <= BD_RS_T; t = t + 1) begin
        bd_fcor_pos_mats[(p*BD_RS_T+t-1)*BD_FCOR_MAT_W+:BD_FCOR_MAT_W] =
            bd_fcor_cmat_pow(exp_table, t * p);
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
