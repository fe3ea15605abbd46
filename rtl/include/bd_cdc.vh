// Clock crossing constants

// FIFO geometry and fill window
localparam integer BD_CDC_AW = 3;
localparam integer BD_CDC_DEPTH = 8;
localparam integer BD_CDC_TARGET = 1;
localparam integer BD_CDC_HIGH = 6;

// An open frame is closed after a stall longer than the gap of about one codeword buffer
// delay that a switch back from bypass leaves inside it
localparam integer BD_CDC_STALL_LIMIT = 48;
localparam integer BD_CDC_STALL_W = 6;

// Receive counter width on the core side
localparam integer BD_CDC_CNT_W = 32;

// Snapshot settle time in cycles
localparam integer BD_CDC_SETTLE = 8;

// Published latency, pcs receive beat to core beat, nominal and within one cycle
localparam integer BD_CDC_LAT = 4;
