// Key-equation solver constants

// Engines and iterations
localparam integer BD_FKES_ENGINES = 3;
localparam integer BD_FKES_ENGINE_W = 2;
localparam integer BD_FKES_ITERS = 30;
localparam integer BD_FKES_STEPS = 2;
localparam integer BD_FKES_PASSES = 15;
localparam integer BD_FKES_PASS_W = 4;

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
