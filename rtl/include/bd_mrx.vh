// MAC receive constants

// Segment entry fields
localparam integer BD_MRX_SEGS = 8;
localparam integer BD_MRX_SEG_W = 128;
localparam integer BD_MRX_SE_SOP = 128;
localparam integer BD_MRX_SE_EOP = 129;
localparam integer BD_MRX_SE_EMPTY = 130;
localparam integer BD_MRX_SE_STATUS = 134;
localparam integer BD_MRX_SE_CLASS = 137;
localparam integer BD_MRX_SE_SEQ = 140;
localparam integer BD_MRX_SE_REPLAY = 152;
localparam integer BD_MRX_SE_TS = 154;
localparam integer BD_MRX_SE_W = 155;

// Port fields
localparam integer BD_MRX_SEG_IDX_W = 3;
localparam integer BD_MRX_EMPTY_W = 4;
localparam integer BD_MRX_STATUS_W = 3;
localparam integer BD_MRX_STAMPS = 2;
localparam integer BD_MRX_AGE_W = 3;
localparam integer BD_MRX_COUNT_W = 4;
localparam integer BD_MRX_INCR_W = 32;
localparam integer BD_MRX_EV_W = 2;
localparam integer BD_MRX_EV_BYTES_W = 15;
localparam integer BD_MRX_EV_BINS_W = 14;
localparam integer BD_MRX_BIN_W = 3;

// A beat can drop three message words in each block and end an empty frame at every word
localparam integer BD_MRX_EV_MSG_W = 4;
localparam integer BD_MRX_EV_EMPTY_W = 5;

// Word classes and half counts of one beat
localparam integer BD_MRX_TYPE_W = 4;
localparam integer BD_MRX_TERM_BYTES_W = 3;
localparam integer BD_MRX_WORD_BYTES = 8;
localparam integer BD_MRX_BYTES_W = 4;
localparam integer BD_MRX_BEAT_HALVES_W = 5;
localparam integer BD_MRX_SLOT_W = 5;
localparam integer BD_MRX_VERDICT_FILL_W = 3;
localparam integer BD_MRX_BYTE_W = 8;
localparam integer BD_MRX_RANK_W = 2;

// Segments one beat can complete, and the segment buffer
localparam integer BD_MRX_BEAT_SEGS = 9;
localparam integer BD_MRX_FIFO_DEPTH = 64;
localparam integer BD_MRX_FIFO_AW = 6;

// Frame starts that the receive path can hold behind delineation: the buffer, the half
// segment and two starts in each of the three beat registers after the buffer
localparam integer BD_MRX_HELD_W = 7;

// Length error of a frame cut at the maximum length, kept apart up to the client bus
localparam [2:0] BD_MRX_ST_OVER = 3'd6;

// Halves in a frame of the maximum length
localparam integer BD_MRX_MAX_HALVES = 1152;
localparam [10:0] BD_MRX_MIN_HALVES = 11'd8;
localparam integer BD_MRX_HALF_CNT_W = 11;
localparam integer BD_MRX_LEN_W = 14;

// Verdicts waiting for their codeword, and the bypass beat delay that lets them arrive first
localparam integer BD_MRX_VERDICT_DEPTH = 4;
localparam integer BD_MRX_BYP_DELAY = 3;
localparam integer BD_MRX_HOLD_W = 1058;

// Time stamp queue, and the stamped starts the segment buffer may hold. Stamps read from the
// buffer stay queued for three more cycles, two a cycle, so the limit leaves six entries.
localparam integer BD_MRX_TS_DEPTH = 16;
localparam integer BD_MRX_TS_AW = 4;
localparam integer BD_MRX_TS_LIMIT = 10;

// Stamp delay products and the halves of the time they are taken from
localparam integer BD_MRX_LAT_W = 6;
localparam integer BD_MRX_AGES = 8;
localparam integer BD_MRX_DELAY_W = BD_MRX_INCR_W + BD_MRX_LAT_W;
localparam integer BD_MRX_AGE_PROD_W = BD_MRX_INCR_W + BD_MRX_AGE_W;
localparam integer BD_MRX_TS_HALF_W = 40;

// CRC-32 residue of a good frame, zero initial state and first word inverted
localparam integer BD_MRX_CRC_W = 32;
localparam [31:0] BD_MRX_RESIDUE = 32'hDEBB_20E3;
