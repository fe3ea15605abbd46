// Key-equation solver constants, for a unit with parameter SYMS

// Iterations and the fewest cycles between codewords
localparam integer BD_FKES_ITERS = 30;
localparam integer BD_FKES_GAP = BD_CW_SYMS / SYMS;

// Chain two iterations a cycle unless one engine has time for all of them at one a cycle,
// and add engines until each is free again when its turn comes round
localparam integer BD_FKES_STEPS = (BD_FKES_GAP >= BD_FKES_ITERS) ? 1 : 2;
localparam integer BD_FKES_PASSES = BD_FKES_ITERS / BD_FKES_STEPS;
localparam integer BD_FKES_ENGINES = (BD_FKES_PASSES + BD_FKES_GAP - 1) / BD_FKES_GAP;
localparam integer BD_FKES_ENGINE_W = (BD_FKES_ENGINES > 1) ? $clog2(BD_FKES_ENGINES) : 1;
localparam integer BD_FKES_PASS_W = $clog2(BD_FKES_PASSES + 1);

// Codeword in to result out: 16 cycles at 100 and at 20 symbols a cycle
localparam integer BD_FKES_LAT = BD_FKES_PASSES + 1;

// Reformulated Berlekamp-Massey array of 3t + 1 cells
localparam integer BD_FKES_CELLS = 46;
localparam integer BD_FKES_ARRAY_W = 460;
localparam integer BD_FKES_LAMBDA_FIRST = 15;
localparam integer BD_FKES_K_W = 6;

// Port widths
localparam integer BD_FKES_SYN_W = 300;
localparam integer BD_FKES_SYNS = 30;
localparam integer BD_FKES_LAMBDA_W = 160;
localparam integer BD_FKES_LAMBDAS = 16;
localparam integer BD_FKES_OMEGA_W = 150;
localparam integer BD_FKES_OMEGAS = 15;
localparam integer BD_FKES_DEG_W = 5;
localparam integer BD_FKES_T = 15;
