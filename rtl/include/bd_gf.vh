// GF(2^10) arithmetic

// Multiply two field elements
function automatic [9:0] bd_gf_mul;
  input [9:0] a;
  input [9:0] b;
  reg [18:0] prod;
  integer i;
  begin
    prod = 19'd0;
    // Mask instead of branching, so elaboration sees no decision tree per multiply
    for (i = 0; i < 10; i = i + 1) begin
      prod = prod ^ ({19{b[i]}} & ({9'd0, a} << i));
    end
    for (i = 18; i >= 10; i = i - 1) begin
      prod = prod ^ ({19{prod[i]}} & ({8'd0, 11'h46F} << (i - 10)));
    end
    bd_gf_mul = prod[9:0];
  end
endfunction

// Power of alpha, for constants only
function automatic [9:0] bd_gf_alpha_pow;
  input integer k;
  reg [9:0] x;
  integer i;
  integer e;
  begin
    e = k % 1023;
    if (e < 0) e = e + 1023;
    x = 10'd1;
    for (i = 0; i < e; i = i + 1) begin
      x = {x[8:0], 1'b0} ^ (x[9] ? 10'h06F : 10'h000);
    end
    bd_gf_alpha_pow = x;
  end
endfunction

// Generator polynomial of the RS code, g_0 to g_29 without the monic top term, for constants only
function automatic [299:0] bd_gf_gen_poly;
  input integer roots;
  input integer first_root;
  reg [309:0] g;
  reg [9:0] root;
  integer i;
  integer k;
  begin
    g = {300'd0, 10'd1};
    for (i = first_root; i < first_root + roots; i = i + 1) begin
      root = bd_gf_alpha_pow(i);
      for (k = roots; k >= 1; k = k - 1) begin
        g[10*k+:10] = g[10*(k-1)+:10] ^ bd_gf_mul(g[10*k+:10], root);
      end
      g[9:0] = bd_gf_mul(g[9:0], root);
    end
    bd_gf_gen_poly = g[299:0];
  end
endfunction
