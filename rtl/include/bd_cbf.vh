// Credit flow control constants

// Units of a maximum frame and of the line overhead
localparam integer BD_CBF_FRAME_UNITS = 36;
localparam integer BD_CBF_UNIT_SHIFT = 8;
localparam integer BD_CBF_PAD_BYTES = 60;
localparam integer BD_CBF_FCS_BYTES = 4;

// Frame length counters
localparam integer BD_CBF_LEN_W = 14;
localparam integer BD_CBF_UNITS_W = 7;
localparam integer BD_CBF_SEGCNT_W = 10;

// Held credit is kept one bit wider than the counts, signed
localparam integer BD_CBF_HELD_W = 17;
