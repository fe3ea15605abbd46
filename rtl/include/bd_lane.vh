// Lane unit constants

// Fixed latencies
localparam integer BD_LANE_TX_LAT = 3;
localparam integer BD_LANE_RX_LAT = 3;

// Request to pcs beat return, counted from bd_lane_req
localparam integer BD_LANE_BEAT_DLY = 5;

// Lane bit stream
localparam integer BD_LANE_CW_BITS = 680;
localparam integer BD_LANE_HALF_W = 5;
localparam integer BD_LANE_SLOTS = 12;
localparam integer BD_LANE_DIST_W = 23;
localparam integer BD_LANE_PRBS_W = 31;

// Port fields
localparam integer BD_LANE_ID_W = 3;
localparam integer BD_LANE_OFF_W = 7;
localparam integer BD_LANE_CW_OFF_W = 7;
localparam integer BD_LANE_CW_SYM_W = 10;
localparam integer BD_LANE_SKEW_W = 6;
localparam integer BD_LANE_STAMP_W = 9;
localparam integer BD_LANE_BIP_W = 8;
localparam integer BD_LANE_PRBS_EV_W = 8;
localparam integer BD_LANE_PERIOD_LOG2_W = 4;
localparam integer BD_LANE_LOCK_CNT_W = 4;
localparam integer BD_LANE_INJ_COUNT_W = 5;
localparam integer BD_LANE_INJ_EV_W = 5;
localparam integer BD_LANE_INJ_MODE_W = 2;
localparam integer BD_LANE_INJ_PERIOD_W = 16;
localparam integer BD_LANE_INJ_SEED_W = 16;

// Marker fields by marker bit
localparam integer BD_MK_LANE_LSB = 64;
localparam integer BD_MK_NLANE_LSB = 68;
localparam integer BD_MK_BIP_LSB = 72;
localparam integer BD_MK_NBIP_LSB = 80;
localparam integer BD_MK_FIXED2_LSB = 88;

// Deskew
localparam integer BD_LANE_FIFO_DEPTH = 32;
localparam integer BD_LANE_AGE_W = 6;
localparam [5:0] BD_LANE_SKEW_WIN_P4 = 6'd9;
localparam [5:0] BD_LANE_SKEW_WIN_P8 = 6'd20;
localparam [5:0] BD_LANE_SKEW_WIN_MAX = 6'd32;
localparam [1:0] BD_LANE_GATHER_TRIES = 2'd3;

// Lock states and candidate list
localparam [1:0] BD_LOCK_SEARCH = 2'd0;
localparam [1:0] BD_LOCK_LOCKED = 2'd2;
localparam integer BD_LANE_TRACKS = 64;
localparam integer BD_LANE_TRACK_W = 6;
localparam integer BD_LANE_WORD_CNT_W = 16;

// Deskew states
localparam [1:0] BD_DSK_WAIT = 2'd0;
localparam [1:0] BD_DSK_GATHER = 2'd1;
localparam [1:0] BD_DSK_ALIGNED = 2'd2;

// PRBS31 checker
localparam [2:0] BD_PRBS_LOCK_WORDS = 3'd4;
localparam [2:0] BD_PRBS_LOSS_WORDS = 3'd4;
localparam [7:0] BD_PRBS_BAD_BITS = 8'd32;

// Error injection modes
localparam [1:0] BD_INJ_RANDOM = 2'd0;
localparam [1:0] BD_INJ_LANE = 2'd1;
localparam [1:0] BD_INJ_PARITY = 2'd2;
localparam [1:0] BD_INJ_BURST = 2'd3;
