// Credit flow control constants

// Units of a maximum frame; a unit is 16 segments of 16 bytes
localparam [6:0] BD_CBF_FRAME_UNITS = 7'd36;
localparam integer BD_CBF_UNIT_SEGS_LOG2 = 4;
localparam [3:0] BD_CBF_FCS_BYTES = 4'd4;

// Credit a class needs at the partner to run at full rate: the gate level
// that keeps tx_credit_ok high plus the charges of the latest starts
localparam [15:0] BD_CBF_LOW_UNITS = 16'd288;

// Counter widths
localparam integer BD_CBF_SEGCNT_W = 10;
localparam integer BD_CBF_UNITS_W = 7;
localparam integer BD_CBF_HELD_W = 17;
localparam integer BD_CBF_SEG_INDEX_W = 4;
localparam integer BD_CBF_RELEASE_W = 8;

// Cycles after INIT whose frame ends still count in the old session
localparam integer BD_CBF_REBASE_LAG = 3;

// Cycles from a message on the receive path to the session decision of retry
localparam integer BD_CBF_MSG_LAG = 2;
