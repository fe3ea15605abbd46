// Baudette-PCS shared definitions

// RS(544,514) over GF(2^10)
localparam integer BD_SYM_W = 10;
localparam integer BD_CW_SYMS = 544;
localparam integer BD_MSG_SYMS = 514;
localparam integer BD_PAR_SYMS = 30;
localparam integer BD_RS_T = 15;
localparam [10:0] BD_GF_POLY = 11'h46F;
localparam integer BD_RS_FCR = 1;

// Line bus and beats
localparam integer BD_LINE_SYMS = 100;
localparam integer BD_LINE_W = 1000;
localparam integer BD_LANES = 8;
localparam integer BD_LANE_W = 125;
localparam integer BD_BLOCK_W = 257;
localparam integer BD_BLOCKS_PER_BEAT = 4;
localparam integer BD_BEAT_W = 1028;
localparam integer BD_BEATS_PER_CW = 5;
localparam integer BD_WORD_W = 64;
localparam integer BD_WORDS_PER_BEAT = 16;
localparam integer BD_WORDS_W = 1024;
localparam integer BD_SCHED_CYCLES = 136;
localparam integer BD_SCHED_CWS = 25;

// Stuck-line mask on symbols 96..543 of every codeword
localparam integer BD_MASK_FIRST = 96;
localparam [9:0] BD_LINE_MASK = 10'h2D5;

// Alignment markers
localparam integer BD_MK_SYMS = 96;
localparam integer BD_MK_LANE_BITS = 120;
localparam [63:0] BD_MK_FIXED = 64'hA5F0_3C96_E14B_7D28;
localparam [31:0] BD_MK_FIXED2 = 32'h5A0F_C369;
localparam integer BD_MK_TOL = 4;
localparam [3:0] BD_MK_PERIOD_LOG2_RESET = 4'd13;
localparam [3:0] BD_MK_PERIOD_LOG2_MIN = 4'd2;
localparam integer BD_MAX_SKEW = 32;
localparam [3:0] BD_LOCK_GOOD_RESET = 4'd2;
localparam [3:0] BD_LOCK_BAD_RESET = 4'd4;

// Scrambler x^58 + x^19 + 1
localparam integer BD_SCR_W = 58;
localparam integer BD_SCR_TAP = 18;
localparam [57:0] BD_SCR_SEED = 58'h2AA_5555_0F0F_33CC;

// Control word types
localparam [3:0] BD_T_INVALID = 4'h0;
localparam [3:0] BD_T_IDLE = 4'h1;
localparam [3:0] BD_T_START = 4'h2;
localparam [3:0] BD_T_ERROR = 4'h3;
localparam [3:0] BD_T_ABORT = 4'h4;
localparam [3:0] BD_T_MSG = 4'h5;
localparam [3:0] BD_T_FAULT = 4'h6;
localparam [3:0] BD_T_SLOT = 4'h7;
localparam [3:0] BD_T_TERM0 = 4'h8;

// The receiver marks the ERROR words it makes for words it cannot accept with
// this payload bit, and the MAC takes them as poisoned. No line word carries
// it, because the decoder rejects an ERROR word with a nonzero payload.
localparam integer BD_ERROR_POISON_BIT = 8;

// Start word fields
localparam integer BD_ST_SEQ_LSB = 8;
localparam integer BD_SEQ_W = 12;
localparam integer BD_ST_CLASS_LSB = 20;
localparam integer BD_CLASS_W = 3;
localparam integer BD_CLASSES = 8;
localparam integer BD_ST_REPLAY_LSB = 23;
localparam integer BD_REPLAY_W = 2;
localparam integer BD_ST_ACK_LSB = 25;
localparam integer BD_ST_ACK_VALID = 37;
localparam integer BD_ST_ZERO_LSB = 38;
localparam integer BD_CHECK_LSB = 56;
localparam integer BD_CHECK_W = 8;

// Message kinds
localparam [3:0] BD_MSG_ACK_CREDIT = 4'h1;
localparam [3:0] BD_MSG_NACK = 4'h2;
localparam [3:0] BD_MSG_INIT = 4'h3;
localparam [3:0] BD_MSG_INIT_ACK = 4'h4;
localparam integer BD_MSG_W = 48;

// Fault codes
localparam [7:0] BD_FAULT_LOCAL = 8'h01;
localparam [7:0] BD_FAULT_REMOTE = 8'h02;

// Check field CRC-8
localparam [7:0] BD_CHECK_POLY = 8'h07;
localparam [7:0] BD_CHECK_INIT = 8'hFF;

// Frames
localparam integer BD_FRAME_MIN = 64;
localparam integer BD_FRAME_MAX = 9216;
localparam integer BD_CLIENT_MAX = 9212;
localparam integer BD_DIC_BASE = 4;
localparam integer BD_MK_DEBT_WORDS = 16;
localparam integer BD_NACK_COPIES = 32;

// RX status codes
localparam [2:0] BD_ST_OK = 3'd0;
localparam [2:0] BD_ST_FCS = 3'd1;
localparam [2:0] BD_ST_LENGTH = 3'd2;
localparam [2:0] BD_ST_POISON = 3'd3;
localparam [2:0] BD_ST_RETRY = 3'd4;
localparam [2:0] BD_ST_ERROR = 3'd5;

// TX fixed latencies
localparam integer BD_MTX_REQ_LAT = 2;
localparam integer BD_PCS_TX_LAT = 2;
localparam integer BD_TX_REQ_LOOP = 7;

// RX fixed latencies at 100 symbols a cycle
localparam integer BD_FSYN_SYN_LAT = 2;
localparam integer BD_FCOR_P1_DONE = 26;
localparam integer BD_CWBUF_D = 32;

// Time
localparam integer BD_TIME_W = 80;

// Message fields
localparam integer BD_MSG_KIND_LSB = 8;
localparam integer BD_MSG_ACK_LSB = 12;
localparam integer BD_MSG_CLASS_LSB = 24;
localparam integer BD_MSG_COUNT_LSB = 27;
localparam integer BD_MSG_COUNT_W = 16;
localparam integer BD_MSG_NACK_SEQ_LSB = 12;
localparam integer BD_MSG_EVENT_LSB = 24;
localparam integer BD_MSG_EVENT_W = 8;
localparam integer BD_MSG_EPOCH_LSB = 12;
localparam integer BD_MSG_EPOCH_W = 8;
