// MAC receive FCS check and client bus

module bd_mrx_out (
    clk,
    rst_n,
    bd_mrx_fifo_valid_s2,
    bd_mrx_fifo_seg_s2,
    bd_mrx_ts_head,
    bd_mrx_ts_pop,
    rx_valid,
    rx_data,
    rx_sop,
    rx_eop,
    rx_empty,
    rx_class,
    rx_status,
    bd_mrx_rx_seq,
    bd_mrx_rx_replay,
    rx_ts_valid,
    rx_ts_seg,
    rx_ts_time,
    bd_mrx_ev_frames,
    bd_mrx_ev_bytes,
    bd_mrx_ev_bins,
    bd_mrx_ev_fcs,
    bd_mrx_ev_length,
    bd_mrx_ev_poison,
    bd_mrx_ev_retry,
    bd_mrx_ev_error,
    bd_mrx_ev_undersize,
    bd_mrx_ev_oversize
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat of segments
  input wire bd_mrx_fifo_valid_s2;
  input wire [BD_MRX_SEGS * BD_MRX_SE_W-1:0] bd_mrx_fifo_seg_s2;

  // time stamps in frame order
  input wire [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_ts_head;
  output reg [BD_MRX_STAMPS-1:0] bd_mrx_ts_pop;

  // client RX bus
  output reg rx_valid;
  output reg [BD_WORDS_W-1:0] rx_data;
  output reg [BD_MRX_SEGS-1:0] rx_sop;
  output reg [BD_MRX_SEGS-1:0] rx_eop;
  output reg [BD_MRX_SEGS * BD_MRX_EMPTY_W-1:0] rx_empty;
  output reg [BD_MRX_SEGS * BD_CLASS_W-1:0] rx_class;
  output reg [BD_MRX_SEGS * BD_MRX_STATUS_W-1:0] rx_status;
  output reg [BD_MRX_SEGS * BD_SEQ_W-1:0] bd_mrx_rx_seq;
  output reg [BD_MRX_SEGS * BD_REPLAY_W-1:0] bd_mrx_rx_replay;
  output reg [BD_MRX_STAMPS-1:0] rx_ts_valid;
  output reg [BD_MRX_STAMPS * BD_MRX_SEG_IDX_W-1:0] rx_ts_seg;
  output reg [BD_MRX_STAMPS * BD_TIME_W-1:0] rx_ts_time;

  // statistics events
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_frames;
  output reg [BD_MRX_EV_BYTES_W-1:0] bd_mrx_ev_bytes;
  output reg [BD_MRX_EV_BINS_W-1:0] bd_mrx_ev_bins;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_fcs;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_length;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_poison;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_retry;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_error;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_undersize;
  output reg [BD_MRX_EV_W-1:0] bd_mrx_ev_oversize;

  localparam integer SW = BD_MRX_SE_W;
  localparam integer SEGS = BD_MRX_SEGS;
  localparam integer SEG_W = BD_MRX_SEG_W;
  localparam integer SEG_BYTES = SEG_W / BD_MRX_BYTE_W;
  localparam integer SEG_SHIFT = $clog2(SEG_BYTES);
  localparam integer CRC_W = BD_MRX_CRC_W;
  localparam [BD_MRX_LEN_W-1:0] SEG_LEN = SEG_BYTES[BD_MRX_LEN_W-1:0];
  localparam integer LEN_W = BD_MRX_LEN_W;
  localparam integer CNT_W = BD_MRX_COUNT_W;
  localparam integer ST_W = BD_MRX_STATUS_W;
  localparam integer EV_BYTES_W = BD_MRX_EV_BYTES_W;
  localparam integer BINS = BD_MRX_EV_BINS_W / BD_MRX_EV_W;
  localparam integer BIN_W = BD_MRX_BIN_W;

  // Event kinds counted per beat
  localparam integer K_FRAMES = 0;
  localparam integer K_FCS = 1;
  localparam integer K_LENGTH = 2;
  localparam integer K_POISON = 3;
  localparam integer K_RETRY = 4;
  localparam integer K_ERROR = 5;
  localparam integer K_UNDER = 6;
  localparam integer K_OVER = 7;
  localparam integer EV_KINDS = 8;

  integer s;
  integer k;
  integer step;

  // Count the set bits of a segment mask, at most two in a beat
  function [BD_MRX_EV_W-1:0] ones;
    input [SEGS-1:0] mask;
    integer i;
    begin
      ones = {BD_MRX_EV_W{1'b0}};
      for (i = 0; i < SEGS; i = i + 1) ones = ones + {{(BD_MRX_EV_W - 1) {1'b0}}, mask[i]};
    end
  endfunction

  // Invert the first four bytes of each frame for the CRC
  reg [SEG_W*SEGS-1:0] crc_data;
  reg [      SEGS-1:0] crc_sop;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      crc_data[SEG_W*s+:SEG_W] = bd_mrx_fifo_seg_s2[SW*s+:SEG_W];
      crc_sop[s] = bd_mrx_fifo_seg_s2[SW*s+BD_MRX_SE_SOP];
      if (crc_sop[s]) crc_data[SEG_W*s+:CRC_W] = ~bd_mrx_fifo_seg_s2[SW*s+:CRC_W];
    end
  end

  wire [CRC_W*SEGS-1:0] crc_state;

  bd_crc32_beat #(
      .SEGS     (SEGS),
      .SEG_BYTES(SEG_BYTES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bd_mrx_fifo_valid_s2),
      .in_data  (crc_data),
      .in_sop   (crc_sop),
      .out_state(crc_state)
  );

  // Residue after the zero fill of an end segment
  wire [CRC_W*SEG_BYTES-1:0] residue;
  genvar z;
  generate
    for (z = 0; z < SEG_BYTES; z = z + 1) begin : g_residue
      bd_crc32_shift #(
          .BYTES  (z),
          .INVERSE(0)
      ) u_residue (
          .crc_in (BD_MRX_RESIDUE),
          .crc_out(residue[CRC_W*z+:CRC_W])
      );
    end
  endgenerate

  // Hold the segments while the CRC runs
  reg                      valid_s3;
  reg                      valid_s4;
  reg [SW*BD_MRX_SEGS-1:0] seg_s3;
  reg [SW*BD_MRX_SEGS-1:0] seg_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= bd_mrx_fifo_valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    seg_s3 <= bd_mrx_fifo_seg_s2;
    seg_s4 <= seg_s3;
  end

  // Count the segments of each frame in front of every segment, restarting at a start. The
  // running length of a frame that began in an earlier beat is added in the next stage.
  reg [      SEGS-1:0] p_sop;
  reg [CNT_W*SEGS-1:0] p_count;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      p_sop[s] = seg_s3[SW*s+BD_MRX_SE_SOP];
      p_count[CNT_W*s+:CNT_W] = {{(CNT_W - 1) {1'b0}}, ~seg_s3[SW*s+BD_MRX_SE_EOP]};
    end
    for (step = 1; step < SEGS; step = step * 2) begin
      for (s = SEGS - 1; s >= step; s = s - 1) begin
        if (!p_sop[s])
          p_count[CNT_W*s+:CNT_W] = p_count[CNT_W*s+:CNT_W] + p_count[CNT_W*(s-step)+:CNT_W];
        p_sop[s] = p_sop[s] | p_sop[s-step];
      end
    end
  end

  // Length of each end segment's frame within the beat, counted from its first byte
  wire [CNT_W*SEGS-1:0] count_prior = {p_count[CNT_W*(SEGS-1)-1:0], {CNT_W{1'b0}}};
  reg  [LEN_W*SEGS-1:0] part_len;
  reg  [     CNT_W-1:0] count_before;
  always @(*) begin
    count_before = {CNT_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      count_before = seg_s3[SW*s+BD_MRX_SE_SOP] ? {CNT_W{1'b0}} : count_prior[CNT_W*s+:CNT_W];
      part_len[LEN_W*s+:LEN_W] = {{(LEN_W - CNT_W - SEG_SHIFT) {1'b0}}, count_before,
                                 {SEG_SHIFT{1'b0}}} + SEG_LEN -
          {{(LEN_W - BD_MRX_EMPTY_W) {1'b0}}, seg_s3[SW*s+BD_MRX_SE_EMPTY+:BD_MRX_EMPTY_W]};
    end
  end

  reg [     LEN_W-1:0] frame_len;
  reg [LEN_W*SEGS-1:0] part_len_s4;
  reg [      SEGS-1:0] open_s4;
  reg [     CNT_W-1:0] count_end_s4;

  always @(posedge clk) begin
    part_len_s4  <= part_len;
    open_s4      <= ~p_sop;
    count_end_s4 <= p_count[CNT_W*(SEGS-1)+:CNT_W];
  end

  // Finish the lengths and the status of every end segment
  reg [LEN_W*SEGS-1:0] flen_s;
  reg [ ST_W*SEGS-1:0] status_s;
  reg [      SEGS-1:0] eop_s;
  reg [      SEGS-1:0] cut_s;
  reg [      ST_W-1:0] status;
  reg [        SW-1:0] entry;
  always @(*) begin
    entry  = {SW{1'b0}};
    status = BD_ST_OK;
    for (s = 0; s < SEGS; s = s + 1) begin
      entry = seg_s4[SW*s+:SW];
      eop_s[s] = valid_s4 & entry[BD_MRX_SE_EOP];
      flen_s[LEN_W*s+:LEN_W] = part_len_s4[LEN_W*s+:LEN_W] + (open_s4[s] ? frame_len :
          {LEN_W{1'b0}});
      status = entry[BD_MRX_SE_STATUS+:ST_W];
      cut_s[s] = eop_s[s] & (status == BD_MRX_ST_OVER);
      if (status == BD_MRX_ST_OVER) status = BD_ST_LENGTH;
      if ((status == BD_ST_OK) &&
          (crc_state[CRC_W*s+:CRC_W] !=
           residue[CRC_W*entry[BD_MRX_SE_EMPTY+:BD_MRX_EMPTY_W]+:CRC_W]))
        status = BD_ST_FCS;
      status_s[ST_W*s+:ST_W] = eop_s[s] ? status : BD_ST_OK;
    end
  end

  wire [LEN_W-1:0] run_len = {{(LEN_W - CNT_W - SEG_SHIFT) {1'b0}}, count_end_s4,
                              {SEG_SHIFT{1'b0}}} + (open_s4[SEGS-1] ? frame_len : {LEN_W{1'b0}});

  // Bin every frame by size except an aborted one and a runt or oversize frame
  reg [BINS*SEGS-1:0] in_bin;
  reg [EV_KINDS*SEGS-1:0] kind;
  reg [EV_BYTES_W*SEGS-1:0] ok_bytes;
  reg [LEN_W-1:0] flen;
  reg [BIN_W-1:0] bin;
  always @(*) begin
    in_bin = {(BINS * SEGS) {1'b0}};
    kind = {(EV_KINDS * SEGS) {1'b0}};
    ok_bytes = {(EV_BYTES_W * SEGS) {1'b0}};
    flen = {LEN_W{1'b0}};
    bin = {BIN_W{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      flen = flen_s[LEN_W*s+:LEN_W];
      if (flen == BD_FRAME_MIN[LEN_W-1:0]) bin = 0;
      else if (flen < 128) bin = 1;
      else if (flen < 256) bin = 2;
      else if (flen < 512) bin = 3;
      else if (flen < 1024) bin = 4;
      else if (flen < 1519) bin = 5;
      else bin = 6;
      for (k = 0; k < BINS; k = k + 1) begin
        in_bin[BINS*s+k] = eop_s[s] && (status_s[ST_W*s+:ST_W] != BD_ST_RETRY) &&
            (flen >= BD_FRAME_MIN[LEN_W-1:0]) && (flen <= BD_FRAME_MAX[LEN_W-1:0]) &&
            (bin == k[BIN_W-1:0]);
      end

      // Sort the frame ends by status
      if (eop_s[s]) begin
        case (status_s[ST_W*s+:ST_W])
          BD_ST_OK: begin
            kind[EV_KINDS*s+K_FRAMES] = 1'b1;
            ok_bytes[EV_BYTES_W*s+:EV_BYTES_W] = {1'b0, flen};
          end
          BD_ST_FCS: kind[EV_KINDS*s+K_FCS] = 1'b1;
          BD_ST_LENGTH: begin
            kind[EV_KINDS*s+K_LENGTH] = 1'b1;
            kind[EV_KINDS*s+K_UNDER]  = (flen < BD_FRAME_MIN[LEN_W-1:0]);
            kind[EV_KINDS*s+K_OVER]   = cut_s[s];
          end
          BD_ST_POISON: kind[EV_KINDS*s+K_POISON] = 1'b1;
          BD_ST_RETRY: kind[EV_KINDS*s+K_RETRY] = 1'b1;
          default: kind[EV_KINDS*s+K_ERROR] = 1'b1;
        endcase
      end
    end
  end

  // Count the events of the beat
  reg [BD_MRX_EV_W*BINS-1:0] bins_c;
  reg [BD_MRX_EV_W*EV_KINDS-1:0] kinds_c;
  reg [SEGS-1:0] column;
  always @(*) begin
    column = {SEGS{1'b0}};
    for (k = 0; k < BINS; k = k + 1) begin
      for (s = 0; s < SEGS; s = s + 1) column[s] = in_bin[BINS*s+k];
      bins_c[BD_MRX_EV_W*k+:BD_MRX_EV_W] = ones(column);
    end
    for (k = 0; k < EV_KINDS; k = k + 1) begin
      for (s = 0; s < SEGS; s = s + 1) column[s] = kind[EV_KINDS*s+k];
      kinds_c[BD_MRX_EV_W*k+:BD_MRX_EV_W] = ones(column);
    end
  end

  // Add the good bytes of the two frame ends that the fifo allows in a beat
  reg [EV_BYTES_W-1:0] first_bytes;
  reg [EV_BYTES_W-1:0] second_bytes;
  reg                  ended_before;
  always @(*) begin
    first_bytes  = {EV_BYTES_W{1'b0}};
    second_bytes = {EV_BYTES_W{1'b0}};
    ended_before = 1'b0;
    for (s = 0; s < SEGS; s = s + 1) begin
      ended_before = |(eop_s & ~({SEGS{1'b1}} << s));
      if (!ended_before) first_bytes = first_bytes | ok_bytes[EV_BYTES_W*s+:EV_BYTES_W];
      else second_bytes = second_bytes | ok_bytes[EV_BYTES_W*s+:EV_BYTES_W];
    end
  end

  wire [                    EV_BYTES_W-1:0] good_bytes = first_bytes + second_bytes;

  // Client bus fields and stamps of the beat
  reg  [                            SW-1:0] bus_entry;
  reg  [                          SEGS-1:0] sop_c;
  reg  [                          SEGS-1:0] eop_c;
  reg  [           BD_MRX_EMPTY_W*SEGS-1:0] empty_c;
  reg  [               BD_CLASS_W*SEGS-1:0] class_c;
  reg  [                     ST_W*SEGS-1:0] status_c;
  reg  [                 BD_SEQ_W*SEGS-1:0] seq_c;
  reg  [              BD_REPLAY_W*SEGS-1:0] replay_c;
  reg  [                          SEGS-1:0] stamped;
  reg  [                          SEGS-1:0] stamped_before;
  reg  [                 BD_MRX_STAMPS-1:0] ts_c;
  reg  [BD_MRX_STAMPS*BD_MRX_SEG_IDX_W-1:0] ts_seg_c;
  reg  [       BD_MRX_STAMPS*BD_TIME_W-1:0] ts_time_c;
  always @(*) begin
    bus_entry = {SW{1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      bus_entry = seg_s4[SW*s+:SW];
      sop_c[s] = valid_s4 & bus_entry[BD_MRX_SE_SOP];
      eop_c[s] = eop_s[s];
      stamped[s] = sop_c[s] & bus_entry[BD_MRX_SE_TS];
      empty_c[BD_MRX_EMPTY_W*s+:BD_MRX_EMPTY_W] = eop_s[s] ?
          bus_entry[BD_MRX_SE_EMPTY+:BD_MRX_EMPTY_W] : {BD_MRX_EMPTY_W{1'b0}};
      class_c[BD_CLASS_W*s+:BD_CLASS_W] = sop_c[s] ? bus_entry[BD_MRX_SE_CLASS+:BD_CLASS_W] :
          {BD_CLASS_W{1'b0}};
      seq_c[BD_SEQ_W*s+:BD_SEQ_W] = sop_c[s] ? bus_entry[BD_MRX_SE_SEQ+:BD_SEQ_W] :
          {BD_SEQ_W{1'b0}};
      replay_c[BD_REPLAY_W*s+:BD_REPLAY_W] = sop_c[s] ?
          bus_entry[BD_MRX_SE_REPLAY+:BD_REPLAY_W] : {BD_REPLAY_W{1'b0}};
    end
    status_c  = status_s;

    // The fifo gives at most two starts a beat, each stamped in order
    ts_c      = {BD_MRX_STAMPS{1'b0}};
    ts_seg_c  = {(BD_MRX_STAMPS * BD_MRX_SEG_IDX_W) {1'b0}};
    ts_time_c = {(BD_MRX_STAMPS * BD_TIME_W) {1'b0}};
    for (s = 0; s < SEGS; s = s + 1) begin
      stamped_before[s] = |(stamped & ~({SEGS{1'b1}} << s));
      if (stamped[s] && !stamped_before[s]) begin
        ts_c[0] = 1'b1;
        ts_seg_c[0+:BD_MRX_SEG_IDX_W] = s[BD_MRX_SEG_IDX_W-1:0];
      end
      if (stamped[s] && stamped_before[s]) begin
        ts_c[1] = 1'b1;
        ts_seg_c[BD_MRX_SEG_IDX_W+:BD_MRX_SEG_IDX_W] = s[BD_MRX_SEG_IDX_W-1:0];
      end
    end
    if (ts_c[0]) ts_time_c[0+:BD_TIME_W] = bd_mrx_ts_head[0+:BD_TIME_W];
    if (ts_c[1]) ts_time_c[BD_TIME_W+:BD_TIME_W] = bd_mrx_ts_head[BD_TIME_W+:BD_TIME_W];
    bd_mrx_ts_pop = {1'b0, ts_c[0]} + {1'b0, ts_c[1]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_len        <= {LEN_W{1'b0}};
      rx_valid         <= 1'b0;
      rx_sop           <= {SEGS{1'b0}};
      rx_eop           <= {SEGS{1'b0}};
      rx_empty         <= {(BD_MRX_EMPTY_W * SEGS) {1'b0}};
      rx_class         <= {(BD_CLASS_W * SEGS) {1'b0}};
      rx_status        <= {(ST_W * SEGS) {1'b0}};
      bd_mrx_rx_seq    <= {(BD_SEQ_W * SEGS) {1'b0}};
      bd_mrx_rx_replay <= {(BD_REPLAY_W * SEGS) {1'b0}};
      rx_ts_valid      <= {BD_MRX_STAMPS{1'b0}};
      rx_ts_seg        <= {(BD_MRX_STAMPS * BD_MRX_SEG_IDX_W) {1'b0}};
      rx_ts_time       <= {(BD_MRX_STAMPS * BD_TIME_W) {1'b0}};
      bd_mrx_ev_frames <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_bytes  <= {EV_BYTES_W{1'b0}};
      bd_mrx_ev_bins   <= {BD_MRX_EV_BINS_W{1'b0}};
      bd_mrx_ev_fcs    <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_length <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_poison <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_retry  <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_error  <= {BD_MRX_EV_W{1'b0}};
    end else begin
      if (valid_s4) frame_len <= run_len;
      rx_valid         <= valid_s4;
      rx_sop           <= sop_c;
      rx_eop           <= eop_c;
      rx_empty         <= empty_c;
      rx_class         <= class_c;
      rx_status        <= status_c;
      bd_mrx_rx_seq    <= seq_c;
      bd_mrx_rx_replay <= replay_c;
      rx_ts_valid      <= ts_c;
      rx_ts_seg        <= ts_seg_c;
      rx_ts_time       <= ts_time_c;
      bd_mrx_ev_frames <= kinds_c[BD_MRX_EV_W*K_FRAMES+:BD_MRX_EV_W];
      bd_mrx_ev_bytes  <= good_bytes;
      bd_mrx_ev_bins   <= bins_c;
      bd_mrx_ev_fcs    <= kinds_c[BD_MRX_EV_W*K_FCS+:BD_MRX_EV_W];
      bd_mrx_ev_length <= kinds_c[BD_MRX_EV_W*K_LENGTH+:BD_MRX_EV_W];
      bd_mrx_ev_poison <= kinds_c[BD_MRX_EV_W*K_POISON+:BD_MRX_EV_W];
      bd_mrx_ev_retry  <= kinds_c[BD_MRX_EV_W*K_RETRY+:BD_MRX_EV_W];
      bd_mrx_ev_error  <= kinds_c[BD_MRX_EV_W*K_ERROR+:BD_MRX_EV_W];
    end
  end

  // Split the length errors into undersize and oversize frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_mrx_ev_undersize <= {BD_MRX_EV_W{1'b0}};
      bd_mrx_ev_oversize  <= {BD_MRX_EV_W{1'b0}};
    end else begin
      bd_mrx_ev_undersize <= kinds_c[BD_MRX_EV_W*K_UNDER+:BD_MRX_EV_W];
      bd_mrx_ev_oversize  <= kinds_c[BD_MRX_EV_W*K_OVER+:BD_MRX_EV_W];
    end
  end

  // Beat data needs no reset
  always @(posedge clk) begin
    for (s = 0; s < SEGS; s = s + 1) rx_data[SEG_W*s+:SEG_W] <= seg_s4[SW*s+:SEG_W];
  end

endmodule
