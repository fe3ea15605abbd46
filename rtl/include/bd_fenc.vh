// Encoder constants

// Beat on the input to its first symbol on the output, in cycles
localparam integer BD_FENC_LAT = 3;

// Request to the output of the line holding the first symbol of the beat
localparam integer BD_FENC_REQ_LEAD = BD_TX_REQ_LOOP + BD_FENC_LAT;

// Parity engine works on codeword-aligned chunks of 103 symbols, one per beat
localparam integer BD_FENC_CHUNK_SYMS = 103;
localparam integer BD_FENC_CHUNK_W = BD_FENC_CHUNK_SYMS * BD_SYM_W;
localparam integer BD_FENC_PAR_W = BD_PAR_SYMS * BD_SYM_W;

// Port fields
localparam integer BD_FENC_INDEX_W = 3;
localparam integer BD_FENC_TAIL_W = 8;
localparam integer BD_FENC_OFF_W = 7;
localparam integer BD_FENC_FIRE_W = 2;

// Line description fields
localparam integer BD_FENC_POS_W = 10;
localparam integer BD_FENC_END_W = BD_FENC_POS_W + 1;
localparam integer BD_FENC_CNT_W = 7;
localparam integer BD_FENC_BIT_W = 13;
localparam integer BD_FENC_FIRES_W = 3;

// First symbol of each beat of a codeword
localparam [BD_FENC_POS_W-1:0] BD_FENC_BEAT1_SYM = 10'd102;
localparam [BD_FENC_POS_W-1:0] BD_FENC_BEAT2_SYM = 10'd205;
localparam [BD_FENC_POS_W-1:0] BD_FENC_BEAT3_SYM = 10'd308;
localparam [BD_FENC_POS_W-1:0] BD_FENC_BEAT4_SYM = 10'd411;

// Powers x^30 .. x^(29+n) mod g(x) of the monic generator g, lowest power first
function automatic [BD_FENC_CHUNK_SYMS*BD_FENC_PAR_W-1:0] bd_fenc_rem_powers;
  input [BD_FENC_PAR_W-1:0] g;
  input integer count;
  reg [BD_FENC_PAR_W-1:0] v;
  reg [BD_SYM_W-1:0] top;
  integer e;
  integer i;
  begin
    bd_fenc_rem_powers = 0;
    v = g;
    for (e = 0; e < count; e = e + 1) begin
      bd_fenc_rem_powers[BD_FENC_PAR_W*e+:BD_FENC_PAR_W] = v;
      top = v[BD_FENC_PAR_W-1-:BD_SYM_W];
      v = {v[BD_FENC_PAR_W-BD_SYM_W-1:0], {BD_SYM_W{1'b0}}};
      for (i = 0; i < BD_PAR_SYMS; i = i + 1) begin
        v[BD_SYM_W*i+:BD_SYM_W] = v[BD_SYM_W*i+:BD_SYM_W] ^ bd_gf_mul(top, g[BD_SYM_W*i+:BD_SYM_W]);
      end
    end
  end
endfunction

// Input bits that feed bit u of a product sum, for a column of constant multipliers
function automatic [BD_FENC_CHUNK_W-1:0] bd_fenc_mask;
  input [BD_FENC_CHUNK_W-1:0] column;
  input integer syms;
  input [3:0] u;
  reg [BD_SYM_W-1:0] c;
  integer k;
  integer t;
  begin
    bd_fenc_mask = {BD_FENC_CHUNK_W{1'b0}};
    for (k = 0; k < syms; k = k + 1) begin
      c = column[BD_SYM_W*k+:BD_SYM_W];
      for (t = 0; t < BD_SYM_W; t = t + 1) begin
        bd_fenc_mask[BD_SYM_W*k+t] = c[u];
        c = {c[BD_SYM_W-2:0], 1'b0} ^ (c[BD_SYM_W-1] ? BD_GF_POLY[BD_SYM_W-1:0] : {BD_SYM_W{1'b0}});
      end
    end
  end
endfunction

// Align a beat to the codeword, carrying the tail of the previous beat
function automatic [BD_FENC_CHUNK_W-1:0] bd_fenc_align;
  input [BD_FENC_INDEX_W-1:0] index;
  input [BD_BEAT_W-1:0] beat;
  input [BD_FENC_TAIL_W-1:0] tail;
  begin
    case (index)
      3'd0: bd_fenc_align = {beat[1019:0], 10'd0};
      3'd1: bd_fenc_align = {beat[1021:0], tail[7:0]};
      3'd2: bd_fenc_align = {beat[1023:0], tail[7:2]};
      3'd3: bd_fenc_align = {beat[1025:0], tail[7:4]};
      default: bd_fenc_align = {beat[1027:0], tail[7:6]};
    endcase
  end
endfunction
