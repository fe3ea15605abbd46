// MAC transmit constants

// Client bus shape
localparam integer BD_MTX_SEGS = 8;
localparam integer BD_MTX_SEG_BYTES = 16;
localparam integer BD_MTX_SEG_W = 128;
localparam integer BD_MTX_BEAT_W = 1352;
localparam integer BD_MTX_PAD_LEN = 60;
localparam integer BD_MTX_FCS_BYTES = 4;
localparam integer BD_MTX_SEG_CNT_W = 10;
localparam integer BD_MTX_LEN_W = 14;
localparam integer BD_MTX_DATA_W = 1024;
localparam integer BD_MTX_EMPTY_W = 32;
localparam integer BD_MTX_CLASSES_W = 24;
localparam integer BD_MTX_TAG_W = 16;
localparam integer BD_MTX_TAGS_W = 128;
localparam integer BD_MTX_SEQS_W = 96;
localparam integer BD_MTX_REPLAYS_W = 16;
localparam integer BD_MTX_TIME_W = 80;
localparam integer BD_MTX_LENS_W = 112;

// Segment fields inside the unit
localparam integer BD_MTX_BYTES_W = 5;
localparam integer BD_MTX_K_W = 2;
localparam integer BD_MTX_KIND_W = 2;
localparam integer BD_MTX_CNT_W = 4;
localparam integer BD_MTX_OFF_W = 6;
localparam integer BD_MTX_START_W = 25;
localparam integer BD_MTX_TYPE_W = 4;
localparam integer BD_MTX_IDLE_W = 2;
localparam integer BD_MTX_SEG_IDX_W = 3;
localparam integer BD_MTX_SEG_WORDS = 2;
localparam integer BD_MTX_WORD_BYTES = 8;
localparam integer BD_MTX_WORD_BYTE_W = 3;

// Block words and the slot word of each block in a slot beat
localparam integer BD_MTX_BLOCK_WORDS = 4;
localparam integer BD_MTX_BLOCK_WORDS_LOG2 = 2;
localparam integer BD_MTX_SLOT_WORD = 1;

// Words of a short frame from its last segment through the pad
localparam integer BD_MTX_SHORT_WORDS = 8;

// Deficit idle count and its sum over one frame end
localparam integer BD_MTX_DIC_W = 3;
localparam integer BD_MTX_DIC_SUM_W = 5;

// Segment and byte of the pad length and of the longest client frame
localparam [9:0] BD_MTX_SHORT_SEGS = 10'd3;
localparam [4:0] BD_MTX_SHORT_BYTES = 5'd12;
localparam [9:0] BD_MTX_MAX_SEGS = 10'd575;
localparam [4:0] BD_MTX_MAX_BYTES = 5'd12;

// Internal word: data, control flag, type, time stamp request
localparam integer BD_MTX_IW = 70;
localparam integer BD_MTX_IW_CTRL = 64;
localparam integer BD_MTX_IW_TYPE = 65;
localparam integer BD_MTX_IW_TS = 69;

// Word lists and buffers
localparam integer BD_MTX_GROUP_MAX = 12;
localparam integer BD_MTX_LIST_MAX = 36;
localparam integer BD_MTX_FIFO_DEPTH = 128;
localparam integer BD_MTX_FIFO_AW = 7;
localparam integer BD_MTX_INBUF_DEPTH = 2;

// FCS fix-ups, at most two frame ends a beat
localparam integer BD_MTX_FIXES = 2;
localparam integer BD_MTX_FIX_SEL_W = 5;
localparam integer BD_MTX_FIX_BYTE_W = 3;
localparam integer BD_MTX_FCS_W = 32;

// Statistics events
localparam integer BD_MTX_EV_W = 2;
localparam integer BD_MTX_EV_BYTES_W = 15;
localparam integer BD_MTX_BINS = 7;
localparam integer BD_MTX_EV_BINS_W = 14;
localparam integer BD_MTX_PAID_W = 5;
localparam integer BD_MTX_FILLER_W = 5;

// Frame end kinds
localparam [1:0] BD_MTX_END_TERM = 2'd0;
localparam [1:0] BD_MTX_END_ERROR = 2'd1;
localparam [1:0] BD_MTX_END_ABORT = 2'd2;

// Debt of marker and slot words, saturating
localparam integer BD_MTX_DEBT_W = 8;
localparam [7:0] BD_MTX_DEBT_MAX = 8'd255;
localparam [7:0] BD_MTX_DEBT_STEP = 8'd16;
localparam [7:0] BD_MTX_DEBT_SLOT = 8'd4;

// Above this debt, one IDLE word in two pays it while a message waits, else one
// in four
localparam [7:0] BD_MTX_DEBT_SHARE = 8'd16;
localparam integer BD_MTX_SHARE_W = 2;

// From this slot debt on, a credit count no longer forces a slot beat
localparam [7:0] BD_MTX_SLOT_OWED = 8'd16;

// SLOT words held back from admission: added in each cycle of a NACK notice,
// and the most held at any time
localparam integer BD_MTX_SLOT_RAMP = 4;
localparam integer BD_MTX_SLOT_CAP = 24;

// Start word payload from word bit 8: sequence, class, replay count, check
localparam integer BD_MTX_START_BITS_W = 48;
localparam integer BD_MTX_START_USED_W = 17;
localparam integer BD_MTX_START_ZERO_W = 31;

// Padded length with FCS, size bin edges and FCS positions
localparam [13:0] BD_MTX_LEN_PAD = 14'd60;
localparam [13:0] BD_MTX_LEN_FCS = 14'd4;
localparam [13:0] BD_MTX_BIN_64 = 14'd64;
localparam [13:0] BD_MTX_BIN_128 = 14'd128;
localparam [13:0] BD_MTX_BIN_256 = 14'd256;
localparam [13:0] BD_MTX_BIN_512 = 14'd512;
localparam [13:0] BD_MTX_BIN_1024 = 14'd1024;
localparam [13:0] BD_MTX_BIN_1519 = 14'd1519;
localparam integer BD_MTX_FPOS_W = 6;
localparam [5:0] BD_MTX_FPOS_PAD = 6'd60;
localparam [4:0] BD_MTX_SEL_SEG = 5'd16;
localparam [4:0] BD_MTX_SEL_PAD_LAST = 5'd4;

// Time stamp queues
localparam integer BD_MTX_TAG_DEPTH = 64;
localparam integer BD_MTX_TAG_AW = 6;
localparam integer BD_MTX_TXTS_DEPTH = 16;
localparam integer BD_MTX_TXTS_AW = 4;
localparam integer BD_MTX_TAG_ENTRY_W = 18;
localparam integer BD_MTX_FIRE_W = 2;

// Client to beat latency at the best request phase
localparam integer BD_MTX_LAT = 5;

// Check field CRC-8 over word bits 8..55
function automatic [7:0] bd_mtx_check;
  input [47:0] bits;
  reg [7:0] crc;
  reg fb;
  integer i;
  begin
    crc = 8'hFF;
    for (i = 0; i < 48; i = i + 1) begin
      fb  = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    bd_mtx_check = crc;
  end
endfunction
