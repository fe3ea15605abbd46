// Link-level retry constants

// Client and line bus shape
localparam integer BD_LLR_SEGS = 8;
localparam integer BD_LLR_EMPTY_BUS_W = 32;
localparam integer BD_LLR_CLASS_BUS_W = 24;
localparam integer BD_LLR_TAG_BUS_W = 128;
localparam integer BD_LLR_SEQ_BUS_W = 96;
localparam integer BD_LLR_REPLAY_BUS_W = 16;
localparam integer BD_LLR_STATUS_BUS_W = 24;

// RX time stamps, two a beat
localparam integer BD_LLR_STAMPS = 2;
localparam integer BD_LLR_TS_SEG_BUS_W = 6;
localparam integer BD_LLR_TS_TIME_BUS_W = 160;
localparam integer BD_LLR_TS_REPLAY_BUS_W = 4;

// Messages from the corrected stream, one a block
localparam integer BD_LLR_MSGS = 4;
localparam integer BD_LLR_MSG_BUS_W = 192;

// Configuration field widths
localparam integer BD_LLR_ACK_FRAMES_W = 8;
localparam integer BD_LLR_TIMER_W = 16;
localparam integer BD_LLR_TIMEOUT_W = 20;

`ifndef BD_LLR_PROOF_SIZE
// Replay buffer: beat pointers carry one wrap bit
localparam integer BD_LLR_BUF_DEPTH = 1024;
localparam integer BD_LLR_BUF_AW = 10;
localparam integer BD_LLR_PTR_W = 11;
`else
// Proof size: four beats, eight table entries, a window of seven frames
localparam integer BD_LLR_BUF_DEPTH = 4;
localparam integer BD_LLR_BUF_AW = 2;
localparam integer BD_LLR_PTR_W = 3;
`endif

// Replay buffer side band: flags, class, stamp request and tag, first sequence number
localparam integer BD_LLR_SIDE_W = 228;
localparam integer BD_LLR_RAM_W = 1252;

// Sequence table: two banks on the low sequence bit, entry {beat pointer, segment}
localparam integer BD_LLR_SEG_W = 3;
`ifndef BD_LLR_PROOF_SIZE
localparam integer BD_LLR_TAB_DEPTH = 1024;
localparam integer BD_LLR_TAB_AW = 10;
`else
localparam integer BD_LLR_TAB_DEPTH = 4;
localparam integer BD_LLR_TAB_AW = 2;
`endif
localparam integer BD_LLR_TAB_W = BD_LLR_PTR_W + BD_LLR_SEG_W;

// Replay counts by sequence number modulo the window size
`ifndef BD_LLR_PROOF_SIZE
localparam integer BD_LLR_CNT_DEPTH = 2048;
localparam integer BD_LLR_CNT_AW = 11;
`else
localparam integer BD_LLR_CNT_DEPTH = 8;
localparam integer BD_LLR_CNT_AW = 3;
`endif

// Window: at most 2,047 frames outstanding, so tx_ready needs room for two starts
`ifndef BD_LLR_PROOF_SIZE
localparam [11:0] BD_LLR_WINDOW_MAX = 12'd2047;
localparam [11:0] BD_LLR_WINDOW_READY = 12'd2045;
`else
localparam [11:0] BD_LLR_WINDOW_MAX = 12'd7;
localparam [11:0] BD_LLR_WINDOW_READY = 12'd5;
`endif
localparam [11:0] BD_LLR_DUP_FIRST = 12'd2048;

// ACK_CREDIT messages of one refresh, one per class
localparam [3:0] BD_LLR_REFRESH_MSGS = 4'd8;

// Output queue toward the MAC
localparam integer BD_LLR_QUEUE_DEPTH = 3;
localparam integer BD_LLR_QCNT_W = 2;

// Frame starts of one beat, at most two, and their count
localparam integer BD_LLR_STARTS = 2;
localparam integer BD_LLR_START_CNT_W = 2;

// Frame starts that the MAC receive path holds behind delineation
localparam integer BD_LLR_HELD_W = 7;

// Per-segment fields of the client bus
localparam integer BD_LLR_EMPTY_W = 4;
localparam integer BD_LLR_STATUS_W = 3;

// Sender session states
localparam [1:0] BD_LLR_TX_DOWN = 2'd0;
localparam [1:0] BD_LLR_TX_WAIT = 2'd1;
localparam [1:0] BD_LLR_TX_UP = 2'd2;

// Message payload fields, as bit offsets in the 48-bit payload (word bits 55:8)
localparam integer BD_LLR_PL_KIND = 0;
localparam integer BD_LLR_PL_SEQ = 4;
localparam integer BD_LLR_PL_CLASS = 16;
localparam integer BD_LLR_PL_COUNT = 19;
localparam integer BD_LLR_PL_EVENT = 16;
localparam integer BD_LLR_PL_EPOCH = 4;

// Loss-event numbers, as wide as the message field
localparam integer BD_LLR_EVENT_W = BD_MSG_EVENT_W;

// Segments of a beat that belong to a frame, given the frame state before it
function automatic [BD_LLR_SEGS-1:0] bd_llr_frame_segs;
  input open_in;
  input [BD_LLR_SEGS-1:0] sop;
  input [BD_LLR_SEGS-1:0] eop;
  reg open;
  integer s;
  begin
    open = open_in;
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (sop[s]) open = 1'b1;
      bd_llr_frame_segs[s] = open;
      if (eop[s]) open = 1'b0;
    end
  end
endfunction

// Frame state after a beat
function automatic bd_llr_open_after;
  input open_in;
  input [BD_LLR_SEGS-1:0] sop;
  input [BD_LLR_SEGS-1:0] eop;
  integer s;
  begin
    bd_llr_open_after = open_in;
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (sop[s]) bd_llr_open_after = 1'b1;
      if (eop[s]) bd_llr_open_after = 1'b0;
    end
  end
endfunction

// Loss-event number newer than another: 1 to 127 ahead, mod 256
function automatic bd_llr_event_newer;
  input [BD_LLR_EVENT_W-1:0] ahead;
  begin
    bd_llr_event_newer = (ahead != {BD_LLR_EVENT_W{1'b0}}) && !ahead[BD_LLR_EVENT_W-1];
  end
endfunction

// Sequence numbers of the starts of a beat: the first start takes base and the
// second base + 1, since a beat holds at most two starts
function automatic [BD_LLR_SEQ_BUS_W-1:0] bd_llr_seq_expand;
  input [BD_LLR_SEGS-1:0] sop;
  input [BD_SEQ_W-1:0] base;
  reg [BD_SEQ_W-1:0] base_next;
  reg second;
  integer s;
  begin
    base_next = base + 1'b1;
    second = 1'b0;
    bd_llr_seq_expand = {BD_LLR_SEQ_BUS_W{1'b0}};
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (sop[s]) begin
        bd_llr_seq_expand[BD_SEQ_W*s+:BD_SEQ_W] = second ? base_next : base;
        second = 1'b1;
      end
    end
  end
endfunction
