// fcor Chien search

module bd_fcor_chien #(
    parameter integer SYMS = 100
) (
    clk,
    rst_n,
    bd_fkes_valid,
    bd_fkes_lambda,
    bd_fkes_omega,
    bd_fkes_deg,
    bd_fkes_fail,
    bd_fcor_ch_skip,
    bd_fcor_ch_bank,
    bd_fcor_ch_valid_s1,
    bd_fcor_ch_chunk_s1,
    bd_fcor_ch_deg_s1,
    bd_fcor_ch_fail_s1,
    bd_fcor_ch_skip_s1,
    bd_fcor_ch_bank_s1,
    bd_fcor_ch_root_s1,
    bd_fcor_ch_lo_s1,
    bd_fcor_ch_wv_s1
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

  input wire clk;
  input wire rst_n;
  input wire bd_fkes_valid;
  input wire [BD_FCOR_LAMBDA_W-1:0] bd_fkes_lambda;
  input wire [BD_FCOR_OMEGA_W-1:0] bd_fkes_omega;
  input wire [BD_FCOR_DEG_W-1:0] bd_fkes_deg;
  input wire bd_fkes_fail;
  input wire bd_fcor_ch_skip;
  input wire bd_fcor_ch_bank;
  output reg bd_fcor_ch_valid_s1;
  output reg [CHUNK_IDX_W-1:0] bd_fcor_ch_chunk_s1;
  output reg [BD_FCOR_DEG_W-1:0] bd_fcor_ch_deg_s1;
  output reg bd_fcor_ch_fail_s1;
  output reg bd_fcor_ch_skip_s1;
  output reg bd_fcor_ch_bank_s1;
  output reg [POS-1:0] bd_fcor_ch_root_s1;
  output reg [CHUNK_W-1:0] bd_fcor_ch_lo_s1;
  output reg [CHUNK_W-1:0] bd_fcor_ch_wv_s1;

  localparam integer TERMS = BD_RS_T;
  localparam integer LAST_CHUNK_I = CHUNKS - 1;
  localparam [CHUNK_IDX_W-1:0] LAST_CHUNK = LAST_CHUNK_I[CHUNK_IDX_W-1:0];
  localparam integer GROUP = 8;
  localparam integer GROUPS = POS / GROUP;
  localparam integer COEF_W = BD_FCOR_OMEGA_W;

  reg                      run;
  reg  [  CHUNK_IDX_W-1:0] chunk;
  reg  [BD_FCOR_DEG_W-1:0] deg_hold;
  reg                      fail_hold;
  reg                      skip_hold;
  reg                      bank_hold;
  reg  [     BD_SYM_W-1:0] lam0;
  reg  [       COEF_W-1:0] lam_reg;
  reg  [       COEF_W-1:0] wv_reg;
  wire [       COEF_W-1:0] lam_load;
  wire [       COEF_W-1:0] wv_load;
  wire [       COEF_W-1:0] lam_step;
  wire [       COEF_W-1:0] wv_step;
  reg  [          POS-1:0] root_c;
  reg  [      CHUNK_W-1:0] lo_c;
  reg  [      CHUNK_W-1:0] wv_c;

  localparam [10229:0] EXP_TABLE = bd_fcor_exp_table(0);
  localparam [BD_FCOR_POS_MAX*TERMS*BD_FCOR_MAT_W-1:0] POS_MATS = bd_fcor_pos_mats(EXP_TABLE, POS);

  // Scale coefficients to the first position and the chunk step
  genvar k;
  generate
    for (k = 1; k <= TERMS; k = k + 1) begin : g_coef
      localparam [99:0] LOAD_M = bd_fcor_cmat_pow(EXP_TABLE, -(BD_CW_SYMS - 1) * k);
      localparam [99:0] STEP_M = bd_fcor_cmat_pow(EXP_TABLE, POS * k);
      assign lam_load[10*(k-1)+:10] = bd_fcor_cmul(bd_fkes_lambda[10*k+:10], LOAD_M);
      assign wv_load[10*(k-1)+:10]  = bd_fcor_cmul(bd_fkes_omega[10*(k-1)+:10], LOAD_M);
      assign lam_step[10*(k-1)+:10] = bd_fcor_cmul(lam_reg[10*(k-1)+:10], STEP_M);
      assign wv_step[10*(k-1)+:10]  = bd_fcor_cmul(wv_reg[10*(k-1)+:10], STEP_M);
    end
  endgenerate

  // Sequence the chunks of one codeword
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run       <= 1'b0;
      chunk     <= {CHUNK_IDX_W{1'b0}};
      deg_hold  <= {BD_FCOR_DEG_W{1'b0}};
      fail_hold <= 1'b0;
      skip_hold <= 1'b0;
      bank_hold <= 1'b0;
    end else if (bd_fkes_valid) begin
      run       <= 1'b1;
      chunk     <= {CHUNK_IDX_W{1'b0}};
      deg_hold  <= bd_fkes_deg;
      fail_hold <= bd_fkes_fail;
      skip_hold <= bd_fcor_ch_skip;
      bank_hold <= bd_fcor_ch_bank;
    end else if (run) begin
      chunk <= chunk + 1'b1;
      if (chunk == LAST_CHUNK) run <= 1'b0;
    end
  end

  // Hold the scaled coefficients
  // The Omega terms carry one extra power of the position so that the Forney value is their
  // sum divided by the odd part of Lambda, which equals X * Lambda'(X^-1) at a root.
  always @(posedge clk) begin
    if (bd_fkes_valid) begin
      lam0    <= bd_fkes_lambda[9:0];
      lam_reg <= lam_load;
      wv_reg  <= wv_load;
    end else if (run) begin
      lam_reg <= lam_step;
      wv_reg  <= wv_step;
    end
  end

  // Evaluate every position of the chunk, a group of positions to a block to keep the
  // procedural loops of each block short for synthesis front ends
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      always @(*) begin : l_eval
        integer p;
        integer t;
        reg [9:0] even;
        reg [9:0] odd;
        reg [9:0] wsum;
        reg [9:0] term;
        reg [BD_FCOR_MAT_W-1:0] mat;
        for (p = GROUP * g; p < GROUP * g + GROUP; p = p + 1) begin
          even = lam0;
          odd  = 10'd0;
          wsum = 10'd0;
          for (t = 1; t <= TERMS; t = t + 1) begin
            mat  = POS_MATS[(p*TERMS+t-1)*BD_FCOR_MAT_W+:BD_FCOR_MAT_W];
            term = bd_fcor_cmul(lam_reg[10*(t-1)+:10], mat);
            if (t % 2 == 1) odd = odd ^ term;
            else even = even ^ term;
            wsum = wsum ^ bd_fcor_cmul(wv_reg[10*(t-1)+:10], mat);
          end
          root_c[p]      = (even ^ odd) == 10'd0;
          lo_c[10*p+:10] = odd;
          wv_c[10*p+:10] = wsum;
        end
      end
    end
  endgenerate

  // Register the chunk results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_fcor_ch_valid_s1 <= 1'b0;
      bd_fcor_ch_chunk_s1 <= {CHUNK_IDX_W{1'b0}};
      bd_fcor_ch_deg_s1   <= {BD_FCOR_DEG_W{1'b0}};
      bd_fcor_ch_fail_s1  <= 1'b0;
      bd_fcor_ch_skip_s1  <= 1'b0;
      bd_fcor_ch_bank_s1  <= 1'b0;
    end else begin
      bd_fcor_ch_valid_s1 <= run;
      bd_fcor_ch_chunk_s1 <= chunk;
      bd_fcor_ch_deg_s1   <= deg_hold;
      bd_fcor_ch_fail_s1  <= fail_hold;
      bd_fcor_ch_skip_s1  <= skip_hold;
      bd_fcor_ch_bank_s1  <= bank_hold;
    end
  end

  always @(posedge clk) begin
    if (run) begin
      bd_fcor_ch_root_s1 <= root_c;
      bd_fcor_ch_lo_s1   <= lo_c;
      bd_fcor_ch_wv_s1   <= wv_c;
    end
  end

endmodule
