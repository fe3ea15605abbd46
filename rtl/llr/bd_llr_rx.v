// Retry receive path

module bd_llr_rx (
    clk,
    rst_n,
    rst_first,
    retry_on,
    link_ok,
    session_up,
    session_start,
    session_drop,
    bd_mrx_rx_valid,
    bd_mrx_rx_data,
    bd_mrx_rx_sop,
    bd_mrx_rx_eop,
    bd_mrx_rx_empty,
    bd_mrx_rx_class,
    bd_mrx_rx_status,
    bd_mrx_rx_seq,
    bd_mrx_rx_replay,
    bd_mrx_ts_valid,
    bd_mrx_ts_seg,
    bd_mrx_ts_time,
    rx_valid,
    rx_data,
    rx_sop,
    rx_eop,
    rx_empty,
    rx_class,
    rx_status,
    rx_ts_valid,
    rx_ts_seg,
    rx_ts_time,
    rx_ts_replay,
    reset_mark,
    expected,
    advance,
    ev_dup,
    ev_future,
    ev_corrupt,
    ev_link_drop
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SEG_W = BD_WORDS_W / BD_LLR_SEGS;

  input wire clk;
  input wire rst_n;
  input wire rst_first;
  input wire retry_on;
  input wire link_ok;
  input wire session_up;
  input wire session_start;
  input wire session_drop;
  input wire bd_mrx_rx_valid;
  input wire [BD_WORDS_W-1:0] bd_mrx_rx_data;
  input wire [BD_LLR_SEGS-1:0] bd_mrx_rx_sop;
  input wire [BD_LLR_SEGS-1:0] bd_mrx_rx_eop;
  input wire [BD_LLR_EMPTY_BUS_W-1:0] bd_mrx_rx_empty;
  input wire [BD_LLR_CLASS_BUS_W-1:0] bd_mrx_rx_class;
  input wire [BD_LLR_STATUS_BUS_W-1:0] bd_mrx_rx_status;
  input wire [BD_LLR_SEQ_BUS_W-1:0] bd_mrx_rx_seq;
  input wire [BD_LLR_REPLAY_BUS_W-1:0] bd_mrx_rx_replay;
  input wire [BD_LLR_STAMPS-1:0] bd_mrx_ts_valid;
  input wire [BD_LLR_TS_SEG_BUS_W-1:0] bd_mrx_ts_seg;
  input wire [BD_LLR_TS_TIME_BUS_W-1:0] bd_mrx_ts_time;
  output wire rx_valid;
  output reg [BD_WORDS_W-1:0] rx_data;
  output reg [BD_LLR_SEGS-1:0] rx_sop;
  output wire [BD_LLR_SEGS-1:0] rx_eop;
  output reg [BD_LLR_EMPTY_BUS_W-1:0] rx_empty;
  output reg [BD_LLR_CLASS_BUS_W-1:0] rx_class;
  output wire [BD_LLR_STATUS_BUS_W-1:0] rx_status;
  output reg [BD_LLR_STAMPS-1:0] rx_ts_valid;
  output reg [BD_LLR_TS_SEG_BUS_W-1:0] rx_ts_seg;
  output reg [BD_LLR_TS_TIME_BUS_W-1:0] rx_ts_time;
  output reg [BD_LLR_TS_REPLAY_BUS_W-1:0] rx_ts_replay;
  output wire reset_mark;
  output reg [BD_SEQ_W-1:0] expected;
  output reg [BD_LLR_START_CNT_W-1:0] advance;
  output reg [BD_LLR_SEG_W:0] ev_dup;
  output reg ev_future;
  output reg ev_corrupt;
  output reg [BD_LLR_SEG_W:0] ev_link_drop;

  // Frame state of the input stream
  reg open;
  reg keep;
  reg cut;
  reg lost;
  reg link_seen;
  reg mark_pending;

  // Compare every start with E + v for each count v of ends accepted before it in the beat. A
  // beat of one-segment frames can accept eight, so the walk below only selects among these flags.
  localparam integer COUNTS = BD_LLR_SEGS + 1;
  localparam integer COUNT_W = BD_LLR_SEG_W + 1;
  reg [BD_SEQ_W*COUNTS-1:0] expected_plus;
  reg [COUNTS*BD_LLR_SEGS-1:0] match;
  reg [COUNTS*BD_LLR_SEGS-1:0] future;
  reg [BD_SEQ_W-1:0] seq;
  reg [BD_SEQ_W-1:0] distance;
  reg [3:0] distance_low;
  reg near;
  reg wrap;
  integer s;
  integer v;

  always @(*) begin
    for (v = 0; v < COUNTS; v = v + 1) begin
      expected_plus[BD_SEQ_W*v+:BD_SEQ_W] = expected + v[BD_SEQ_W-1:0];
    end
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      seq = bd_mrx_rx_seq[BD_SEQ_W*s+:BD_SEQ_W];
      distance = seq - expected;
      distance_low = distance[3:0];
      near = (distance[BD_SEQ_W-1:4] == {(BD_SEQ_W - 4) {1'b0}});
      wrap = distance[BD_SEQ_W-1] && (distance[BD_SEQ_W-2:4] == {(BD_SEQ_W - 5) {1'b0}});
      for (v = 0; v < COUNTS; v = v + 1) begin
        // Future is 1 to 2,047 ahead of E + v, which for v below 16 splits on the top bit
        match[COUNTS*s+v] = (seq == expected_plus[BD_SEQ_W*v+:BD_SEQ_W]);
        future[COUNTS*s+v] = (!distance[BD_SEQ_W-1] && !(near && (distance_low <= v[3:0]))) ||
            (wrap && (distance_low < v[3:0]));
      end
    end
  end

  // End the open frame with error status in the cycle the link falls, and count it, before
  // the cut and lost flags take over from the next cycle
  wire link_fall = link_seen && !link_ok;

  // Take no start into a session once the link has fallen. The session flag drops a cycle
  // later, and a short frame that crossed before the fall can start and end in that cycle.
  wire session_live = session_up && link_ok;

  // Walk the segments in order. The count of accepted ends is a thermometer code, so an end
  // moves it through one gate a bit, and the frame's match flags pick the count it needs.
  reg open_n;
  reg keep_n;
  reg cut_n;
  reg lost_n;
  reg [BD_LLR_SEGS-1:0] lost_seg;
  reg [COUNTS-1:0] reached;
  reg [COUNTS-1:0] count_now;
  reg [COUNTS-2:0] frame_match;
  reg [BD_LLR_SEGS-1:0] dup_seg;
  reg future_n;
  reg corrupt_n;
  reg [BD_LLR_SEGS-1:0] deliver;
  reg [BD_LLR_STATUS_BUS_W-1:0] status_n;
  reg [BD_LLR_STATUS_W-1:0] status_in;
  reg [BD_LLR_STATUS_W-1:0] status_out;

  always @(*) begin
    open_n = open;
    keep_n = keep;
    cut_n = cut || link_fall;
    lost_n = lost || link_fall;
    lost_seg = {BD_LLR_SEGS{1'b0}};
    reached = {{(COUNTS - 1) {1'b0}}, 1'b1};
    count_now = {COUNTS{1'b0}};
    frame_match = {{(COUNTS - 2) {1'b0}}, keep && !cut_n && retry_on};
    dup_seg = {BD_LLR_SEGS{1'b0}};
    future_n = 1'b0;
    corrupt_n = 1'b0;
    deliver = {BD_LLR_SEGS{1'b0}};
    status_n = bd_mrx_rx_status;
    status_in = {BD_LLR_STATUS_W{1'b0}};
    status_out = {BD_LLR_STATUS_W{1'b0}};
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      if (bd_mrx_rx_valid) begin
        // Accept, drop as future or drop as duplicate at the start
        if (bd_mrx_rx_sop[s]) begin
          // A frame that starts after the link fell ends with error status, so the client
          // sees every end after an RX reset as cut, even one that crossed whole before it.
          // It is not counted as lost, because it was not open when the link fell.
          open_n = 1'b1;
          cut_n = !link_ok;
          lost_n = 1'b0;
          count_now = reached & ~(reached >> 1);
          frame_match = match[COUNTS*s+:COUNTS-1] & {(COUNTS - 1) {retry_on && session_live}};
          if (!retry_on) begin
            keep_n = 1'b1;
          end else if (!session_live) begin
            keep_n = 1'b0;
            lost_seg[s] = 1'b1;
          end else if ((count_now & match[COUNTS*s+:COUNTS]) != {COUNTS{1'b0}}) begin
            keep_n = 1'b1;
          end else if ((count_now & future[COUNTS*s+:COUNTS]) != {COUNTS{1'b0}}) begin
            keep_n   = 1'b0;
            future_n = 1'b1;
          end else begin
            keep_n = 1'b0;
            dup_seg[s] = 1'b1;
          end
        end
        deliver[s] = open_n && keep_n;

        // An accepted end advances E unless it asks for a retry
        if (bd_mrx_rx_eop[s] && open_n) begin
          status_in  = bd_mrx_rx_status[BD_LLR_STATUS_W*s+:BD_LLR_STATUS_W];
          status_out = status_in;
          if (status_in == BD_ST_OK || status_in == BD_ST_ERROR) begin
            reached = reached | {reached[COUNTS-2:0] & frame_match, 1'b0};
          end
          if (keep_n && cut_n) begin
            status_out = BD_ST_ERROR;
          end else if (keep_n && retry_on && status_in != BD_ST_OK && status_in != BD_ST_ERROR) begin
            status_out = BD_ST_RETRY;
            corrupt_n  = corrupt_n || (status_in != BD_ST_RETRY);
          end else if (!retry_on && status_in == BD_ST_RETRY) begin
            // Nothing is replayed with retry off, so a frame ended by ABORT is an error
            status_out = BD_ST_ERROR;
          end
          status_n[BD_LLR_STATUS_W*s+:BD_LLR_STATUS_W] = status_out;
          if (keep_n && lost_n && (status_out == BD_ST_ERROR)) lost_seg[s] = 1'b1;
          open_n = 1'b0;
        end
      end
    end
  end

  // Select the next E and count the accepted ends. The advance port carries two bits, so a
  // larger count saturates and stays nonzero.
  reg [BD_SEQ_W-1:0] expected_next;
  reg [  COUNTS-1:0] count_end;
  reg [ COUNT_W-1:0] accepted_count;

  always @(*) begin
    count_end = reached & ~(reached >> 1);
    expected_next = {BD_SEQ_W{1'b0}};
    accepted_count = {COUNT_W{1'b0}};
    for (v = 0; v < COUNTS; v = v + 1) begin
      expected_next = expected_next |
          ({BD_SEQ_W{count_end[v]}} & expected_plus[BD_SEQ_W*v+:BD_SEQ_W]);
      accepted_count = accepted_count | ({COUNT_W{count_end[v]}} & v[COUNT_W-1:0]);
    end
  end

  localparam [COUNT_W-1:0] START_CNT_MAX = (1 << BD_LLR_START_CNT_W) - 1;
  wire [BD_LLR_START_CNT_W-1:0] advance_n = (accepted_count > START_CNT_MAX) ?
      {BD_LLR_START_CNT_W{1'b1}} : accepted_count[BD_LLR_START_CNT_W-1:0];

  // Keep the stamps of delivered starts, moved to the front
  reg [BD_LLR_STAMPS-1:0] ts_valid_n;
  reg [BD_LLR_TS_SEG_BUS_W-1:0] ts_seg_n;
  reg [BD_LLR_TS_TIME_BUS_W-1:0] ts_time_n;
  reg [BD_LLR_TS_REPLAY_BUS_W-1:0] ts_replay_n;
  reg [BD_LLR_SEG_W-1:0] ts_at;
  reg ts_slot;
  integer i;

  always @(*) begin
    ts_valid_n = {BD_LLR_STAMPS{1'b0}};
    ts_seg_n = {BD_LLR_TS_SEG_BUS_W{1'b0}};
    ts_time_n = {BD_LLR_TS_TIME_BUS_W{1'b0}};
    ts_replay_n = {BD_LLR_TS_REPLAY_BUS_W{1'b0}};
    ts_slot = 1'b0;
    ts_at = {BD_LLR_SEG_W{1'b0}};
    for (i = 0; i < BD_LLR_STAMPS; i = i + 1) begin
      ts_at = bd_mrx_ts_seg[BD_LLR_SEG_W*i+:BD_LLR_SEG_W];
      if (bd_mrx_rx_valid && bd_mrx_ts_valid[i] && deliver[ts_at]) begin
        ts_valid_n[ts_slot] = 1'b1;
        ts_seg_n[BD_LLR_SEG_W*ts_slot+:BD_LLR_SEG_W] = ts_at;
        ts_time_n[BD_TIME_W*ts_slot+:BD_TIME_W] = bd_mrx_ts_time[BD_TIME_W*i+:BD_TIME_W];
        ts_replay_n[BD_REPLAY_W*ts_slot+:BD_REPLAY_W] = bd_mrx_rx_replay[BD_REPLAY_W*ts_at+:BD_REPLAY_W];
        ts_slot = 1'b1;
      end
    end
  end

  // Zero what is not delivered
  reg [BD_WORDS_W-1:0] data_n;
  reg [BD_LLR_EMPTY_BUS_W-1:0] empty_n;
  reg [BD_LLR_CLASS_BUS_W-1:0] class_n;
  reg [BD_LLR_STATUS_BUS_W-1:0] status_kept;

  always @(*) begin
    for (s = 0; s < BD_LLR_SEGS; s = s + 1) begin
      data_n[SEG_W*s+:SEG_W] = deliver[s] ? bd_mrx_rx_data[SEG_W*s+:SEG_W] : {SEG_W{1'b0}};
      empty_n[BD_LLR_EMPTY_W*s+:BD_LLR_EMPTY_W] = deliver[s] ?
          bd_mrx_rx_empty[BD_LLR_EMPTY_W*s+:BD_LLR_EMPTY_W] : {BD_LLR_EMPTY_W{1'b0}};
      class_n[BD_CLASS_W*s+:BD_CLASS_W] = deliver[s] ?
          bd_mrx_rx_class[BD_CLASS_W*s+:BD_CLASS_W] : {BD_CLASS_W{1'b0}};
      status_kept[BD_LLR_STATUS_W*s+:BD_LLR_STATUS_W] = deliver[s] ?
          status_n[BD_LLR_STATUS_W*s+:BD_LLR_STATUS_W] : {BD_LLR_STATUS_W{1'b0}};
    end
  end

  // Count the marked segments of a beat
  function automatic [BD_LLR_SEG_W:0] count_segs;
    input [BD_LLR_SEGS-1:0] segs;
    integer j;
    begin
      count_segs = {(BD_LLR_SEG_W + 1) {1'b0}};
      for (j = 0; j < BD_LLR_SEGS; j = j + 1) begin
        count_segs = count_segs + {{BD_LLR_SEG_W{1'b0}}, segs[j]};
      end
    end
  endfunction

  wire any_deliver = (deliver != {BD_LLR_SEGS{1'b0}});

  // Registered client beat
  reg beat_valid;
  reg [BD_LLR_SEGS-1:0] beat_eop;
  reg [BD_LLR_STATUS_BUS_W-1:0] beat_status;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      keep <= 1'b0;
      cut <= 1'b0;
      lost <= 1'b0;
      link_seen <= 1'b0;
      ev_link_drop <= {(BD_LLR_SEG_W + 1) {1'b0}};
      mark_pending <= 1'b1;
      expected <= {BD_SEQ_W{1'b0}};
      advance <= {BD_LLR_START_CNT_W{1'b0}};
      ev_dup <= {(BD_LLR_SEG_W + 1) {1'b0}};
      ev_future <= 1'b0;
      ev_corrupt <= 1'b0;
      beat_valid <= 1'b0;
      rx_sop <= {BD_LLR_SEGS{1'b0}};
      beat_eop <= {BD_LLR_SEGS{1'b0}};
      beat_status <= {BD_LLR_STATUS_BUS_W{1'b0}};
      rx_ts_valid <= {BD_LLR_STAMPS{1'b0}};
    end else begin
      open <= open_n;
      keep <= keep_n;
      // A frame being delivered when the session drops or restarts ends with error status, so
      // its end cannot advance the E of the new session. With retry off the link fall cuts it,
      // because the receive path can still end it OK after the words that were lost.
      cut <= cut_n || ((session_drop || session_start || (link_fall && !retry_on)) && open_n && keep_n);
      lost <= lost_n || ((session_drop || session_start || link_fall) && open_n && keep_n);
      link_seen <= link_ok;
      ev_link_drop <= count_segs(lost_seg);
      expected <= session_start ? {BD_SEQ_W{1'b0}} : expected_next;
      advance <= session_start ? {BD_LLR_START_CNT_W{1'b0}} : advance_n;
      ev_dup <= count_segs(dup_seg);
      ev_future <= future_n;
      ev_corrupt <= corrupt_n;

      // Leave the beat after the mark empty. The MAC leaves reset together with this unit and
      // has nothing to deliver in the cycle of the mark.
      mark_pending <= 1'b0;
      if (mark_pending) begin
        beat_valid <= 1'b0;
        rx_sop <= {BD_LLR_SEGS{1'b0}};
        beat_eop <= {BD_LLR_SEGS{1'b0}};
        beat_status <= {BD_LLR_STATUS_BUS_W{1'b0}};
        rx_ts_valid <= {BD_LLR_STAMPS{1'b0}};
      end else begin
        beat_valid <= bd_mrx_rx_valid && any_deliver;
        rx_sop <= bd_mrx_rx_sop & deliver;
        beat_eop <= bd_mrx_rx_eop & deliver;
        beat_status <= status_kept;
        rx_ts_valid <= ts_valid_n;
      end
    end
  end

  // Bus data needs no reset
  always @(posedge clk) begin
    rx_data <= mark_pending ? {BD_WORDS_W{1'b0}} : data_n;
    rx_empty <= mark_pending ? {BD_LLR_EMPTY_BUS_W{1'b0}} : empty_n;
    rx_class <= mark_pending ? {BD_LLR_CLASS_BUS_W{1'b0}} : class_n;
    rx_ts_seg <= ts_seg_n;
    rx_ts_time <= ts_time_n;
    rx_ts_replay <= ts_replay_n;
  end

  // Add the end mark in the first cycle out of reset
  // The beat registers leave reset only at the next edge, so the mark is ORed onto their reset
  // values. It takes the first-cycle flag of the reset synchronizer, a register, because the
  // released reset net itself would put the whole reset tree in front of the client bus.
  wire show_mark = mark_pending && rst_first;

  assign reset_mark = show_mark;
  assign rx_valid = beat_valid || show_mark;
  assign rx_eop = beat_eop | {{(BD_LLR_SEGS - 1) {1'b0}}, show_mark};
  assign rx_status = beat_status |
      ({BD_LLR_STATUS_BUS_W{show_mark}} & {{(BD_LLR_STATUS_BUS_W - 3) {1'b0}}, BD_ST_ERROR});

endmodule
