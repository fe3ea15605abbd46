// Encoder constants

// Beat on the input to its first symbol on the output, in cycles
localparam integer BD_FENC_LAT = 3;

// Request to the output of the line holding the first symbol of the beat
localparam integer BD_FENC_REQ_LEAD = BD_TX_REQ_LOOP + BD_FENC_LAT;

// Parity engine works on codeword-aligned chunks of 103 symbols, one per beat
localparam integer BD_FENC_CHUNK_SYMS = 103;
localparam integer BD_FENC_CHUNK_W = BD_FENC_CHUNK_SYMS * BD_SYM_W;
localparam integer BD_FENC_PAR_W = BD_PAR_SYMS * BD_SYM_W;

// First symbol of each beat of a codeword
localparam [9:0] BD_FENC_BEAT1_SYM = 10'd102;
localparam [9:0] BD_FENC_BEAT2_SYM = 10'd205;
localparam [9:0] BD_FENC_BEAT3_SYM = 10'd308;
localparam [9:0] BD_FENC_BEAT4_SYM = 10'd411;
