// Syndrome unit and codeword buffer constants, for a unit with parameter SYMS

// Port widths
localparam integer BD_FSYN_SYN_W = BD_PAR_SYMS * BD_SYM_W;
localparam integer BD_FSYN_OFF_W = 7;

// Syndromes are accumulated over codeword-aligned chunks, one per line at most
localparam integer BD_FSYN_LINES_MIN = BD_CW_SYMS / SYMS;
localparam integer BD_FSYN_CHUNK_SYMS = (BD_CW_SYMS + BD_FSYN_LINES_MIN - 1) / BD_FSYN_LINES_MIN;
localparam integer BD_FSYN_CHUNKS = (BD_CW_SYMS + BD_FSYN_CHUNK_SYMS - 1) / BD_FSYN_CHUNK_SYMS;
localparam integer BD_FSYN_PAD = BD_FSYN_CHUNKS * BD_FSYN_CHUNK_SYMS - BD_CW_SYMS;

// Last line of a codeword in, syndromes out
localparam integer BD_FSYN_LAT = 2;

// Lines a codeword can touch, and the pass-1 time of a Chien search over them
localparam integer BD_FSYN_CW_LINES = (BD_CW_SYMS + SYMS - 1) / SYMS;
localparam integer BD_FSYN_PASS1 = BD_FSYN_CW_LINES + 2;

// Codeword buffer delay: 32 at 100 symbols a cycle, 76 at 20
localparam integer BD_FSYN_CWBUF_D = BD_FSYN_CW_LINES + BD_FSYN_LAT + BD_FKES_LAT + BD_FSYN_PASS1;
