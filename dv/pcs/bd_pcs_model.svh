// Reference model of the block code

// Cycles of slot notice before a NACK's slot request, from the line format specification
localparam int NACK_NOTICE = 12;

localparam int MDL_MK_PERIOD = 4;
localparam bit [63:0] MDL_POISON_WORD = 64'h103;

// Check field, bit-serial
function automatic bit [7:0] mdl_check(bit [47:0] data);
  bit [7:0] crc = 8'hFF;
  for (int i = 0; i < 48; i++) begin
    bit fb = crc[7] ^ data[i];
    crc = {crc[6:0], 1'b0};
    if (fb) crc = crc ^ 8'h07;
  end
  return crc;
endfunction

function automatic bit [63:0] mdl_ctrl_word(bit [3:0] kind, bit [55:0] payload);
  return {payload, 4'h0, kind};
endfunction

function automatic bit [63:0] mdl_msg(bit [47:0] data);
  return {mdl_check(data), data, 8'h05};
endfunction

// Step the scrambler over one block payload
function automatic bit [255:0] mdl_keystream(ref bit [57:0] s);
  bit [255:0] ks;
  for (int j = 0; j < 256; j++) begin
    bit o = s[57] ^ s[18];
    ks[j] = o;
    s = {s[56:0], o};
  end
  return ks;
endfunction

// Encode one block
function automatic bit [256:0] mdl_encode(bit [63:0] w[4], bit c[4]);
  bit [256:0] b = '0;
  int pos;
  bit first_done = 0;
  if (!c[0] && !c[1] && !c[2] && !c[3]) begin
    b[0] = 1;
    for (int k = 0; k < 4; k++) b[1+64*k+:64] = w[k];
    return b;
  end
  b[0] = 0;
  for (int k = 0; k < 4; k++) b[1+k] = c[k];
  pos = 5;
  for (int k = 0; k < 4; k++) begin
    if (c[k] && !first_done) begin
      b[pos+:4] = w[k][3:0];
      b[pos+4+:56] = w[k][63:8];
      pos += 60;
      first_done = 1;
    end else begin
      b[pos+:64] = w[k];
      pos += 64;
    end
  end
  return b;
endfunction

// Decode one block with the receiver's rules
typedef struct {
  bit [63:0] w[4];
  bit c[4];
  bit invalid;
  int bad;
  int drop;
  bit fault;
} mdl_dec_t;

function automatic bit mdl_word_ok(bit [63:0] x);
  bit [3:0] t = x[3:0];
  bit [55:0] p = x[63:8];
  if (x[7:4] != 0) return 0;
  case (t)
    4'h0, 4'h7: return 0;
    4'h1, 4'h3, 4'h4: return p == 0;
    4'h2: return x[55:38] == 0 && mdl_check(x[55:8]) == x[63:56];
    4'h5: return 1;
    4'h6: return x[63:16] == 0 && (x[15:8] == 8'h01 || x[15:8] == 8'h02);
    default: begin
      int n = t - 8;
      for (int k = n; k < 7; k++) if (p[8*k+:8] != 0) return 0;
      return 1;
    end
  endcase
endfunction

function automatic mdl_dec_t mdl_decode(bit [256:0] b);
  mdl_dec_t d;
  int pos;
  bit first_done = 0;
  d.invalid = 0;
  d.bad = 0;
  d.drop = 0;
  d.fault = 0;
  if (b[0]) begin
    for (int k = 0; k < 4; k++) begin
      d.w[k] = b[1+64*k+:64];
      d.c[k] = 0;
    end
    return d;
  end
  if (b[4:1] == 0) begin
    for (int k = 0; k < 4; k++) begin
      d.w[k] = 64'h3;
      d.c[k] = 1;
    end
    d.invalid = 1;
    return d;
  end
  pos = 5;
  for (int k = 0; k < 4; k++) begin
    d.c[k] = b[1+k];
    if (d.c[k] && !first_done) begin
      d.w[k] = {b[pos+4+:56], 4'h0, b[pos+:4]};
      pos += 60;
      first_done = 1;
    end else begin
      d.w[k] = b[pos+:64];
      pos += 64;
    end
    if (d.c[k]) begin
      if (!mdl_word_ok(d.w[k])) begin
        d.w[k] = MDL_POISON_WORD;
        d.bad++;
      end else if (d.w[k][3:0] == 4'h5 && mdl_check(d.w[k][55:8]) != d.w[k][63:56]) begin
        d.w[k] = 64'h1;
        d.drop++;
      end else if (d.w[k][3:0] == 4'h6 && d.w[k][15:8] == 8'h02) begin
        d.fault = 1;
      end
    end
  end
  return d;
endfunction
