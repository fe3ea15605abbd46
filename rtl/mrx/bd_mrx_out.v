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

  // Invert the first four bytes of each frame for the CRC
  reg [1023:0] crc_data;
  reg [   7:0] crc_sop;
  integer s;
  always @(*) begin
    for (s = 0; s < BD_MRX_SEGS; s = s + 1) begin
      crc_data[128*s+:128] = bd_mrx_fifo_seg_s2[SW*s+:128];
      crc_sop[s] = bd_mrx_fifo_seg_s2[SW*s+BD_MRX_SE_SOP];
      if (crc_sop[s]) crc_data[128*s+:32] = ~bd_mrx_fifo_seg_s2[SW*s+:32];
    end
  end

  wire [255:0] crc_state;

  bd_crc32_beat #(
      .SEGS     (BD_MRX_SEGS),
      .SEG_BYTES(16)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bd_mrx_fifo_valid_s2),
      .in_data  (crc_data),
      .in_sop   (crc_sop),
      .out_state(crc_state)
  );

  // Residue after the zero fill of an end segment
  wire [32*16-1:0] residue;
  genvar z;
  generate
    for (z = 0; z < 16; z = z + 1) begin : g_residue
      bd_crc32_shift #(
          .BYTES  (z),
          .INVERSE(0)
      ) u_residue (
          .crc_in (BD_MRX_RESIDUE),
          .crc_out(residue[32*z+:32])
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

  // Final status, stamps and events
  reg [SW-1:0] entry;
  reg [   7:0] sop_c;
  reg [   7:0] eop_c;
  reg [  31:0] empty_c;
  reg [  23:0] class_c;
  reg [  23:0] status_c;
  reg [  95:0] seq_c;
  reg [  15:0] replay_c;
  reg [   2:0] status;
  reg [   1:0] ts_c;
  reg [   5:0] ts_seg_c;
  reg [ 159:0] ts_time_c;
  reg [   1:0] nts;
  reg [BD_MRX_LEN_W-1:0] flen;
  reg [BD_MRX_LEN_W-1:0] run_len;
  reg [   2:0] bin;
  reg [   1:0] frames_c;
  reg [  14:0] bytes_c;
  reg [  13:0] bins_c;
  reg [   1:0] fcs_c;
  reg [   1:0] length_c;
  reg [   1:0] poison_c;
  reg [   1:0] retry_c;
  reg [   1:0] error_c;
  reg [   1:0] under_c;
  reg [   1:0] over_c;
  reg [BD_MRX_LEN_W-1:0] frame_len;

  always @(*) begin
    sop_c     = 8'd0;
    eop_c     = 8'd0;
    empty_c   = 32'd0;
    class_c   = 24'd0;
    status_c  = 24'd0;
    seq_c     = 96'd0;
    replay_c  = 16'd0;
    ts_c      = 2'd0;
    ts_seg_c  = 6'd0;
    ts_time_c = 160'd0;
    nts       = 2'd0;
    frames_c  = 2'd0;
    bytes_c   = 15'd0;
    bins_c    = 14'd0;
    fcs_c     = 2'd0;
    length_c  = 2'd0;
    poison_c  = 2'd0;
    retry_c   = 2'd0;
    error_c   = 2'd0;
    under_c   = 2'd0;
    over_c    = 2'd0;
    status    = BD_ST_OK;
    bin       = 3'd0;
    flen      = {BD_MRX_LEN_W{1'b0}};
    run_len   = frame_len;
    entry     = {SW{1'b0}};
    for (s = 0; s < BD_MRX_SEGS; s = s + 1) begin
      entry = seg_s4[SW*s+:SW];
      if (valid_s4) begin
        if (entry[BD_MRX_SE_SOP]) begin
          sop_c[s] = 1'b1;
          class_c[3*s+:3] = entry[BD_MRX_SE_CLASS+:3];
          seq_c[12*s+:12] = entry[BD_MRX_SE_SEQ+:12];
          replay_c[2*s+:2] = entry[BD_MRX_SE_REPLAY+:2];
          run_len = {BD_MRX_LEN_W{1'b0}};
          if (entry[BD_MRX_SE_TS]) begin
            ts_c[nts[0]] = 1'b1;
            ts_seg_c[3*nts[0]+:3] = s[2:0];
            ts_time_c[80*nts[0]+:80] = bd_mrx_ts_head[80*nts[0]+:80];
            nts = nts + 2'd1;
          end
        end
        if (entry[BD_MRX_SE_EOP]) begin
          eop_c[s] = 1'b1;
          empty_c[4*s+:4] = entry[BD_MRX_SE_EMPTY+:4];
          status = entry[BD_MRX_SE_STATUS+:3];
          if ((status == BD_ST_OK) &&
              (crc_state[32*s+:32] != residue[32*entry[BD_MRX_SE_EMPTY+:4]+:32]))
            status = BD_ST_FCS;
          status_c[3*s+:3] = status;
          flen = run_len + 14'd16 - {10'd0, entry[BD_MRX_SE_EMPTY+:4]};

          // Bin every frame by size except an aborted one and a runt or oversize frame
          if (flen == 14'd64) bin = 3'd0;
          else if (flen < 14'd128) bin = 3'd1;
          else if (flen < 14'd256) bin = 3'd2;
          else if (flen < 14'd512) bin = 3'd3;
          else if (flen < 14'd1024) bin = 3'd4;
          else if (flen < 14'd1519) bin = 3'd5;
          else bin = 3'd6;
          if ((status != BD_ST_RETRY) && (flen >= 14'd64) && (flen <= BD_FRAME_MAX[BD_MRX_LEN_W-1:0]))
            bins_c[2*bin+:2] = bins_c[2*bin+:2] + 2'd1;

          case (status)
            BD_ST_OK: begin
              frames_c = frames_c + 2'd1;
              bytes_c  = bytes_c + {1'b0, flen};
            end
            BD_ST_FCS: fcs_c = fcs_c + 2'd1;
            BD_ST_LENGTH: begin
              length_c = length_c + 2'd1;
              if (flen < BD_FRAME_MIN[BD_MRX_LEN_W-1:0]) under_c = under_c + 2'd1;
              if (flen > BD_FRAME_MAX[BD_MRX_LEN_W-1:0]) over_c = over_c + 2'd1;
            end
            BD_ST_POISON: poison_c = poison_c + 2'd1;
            BD_ST_RETRY: retry_c = retry_c + 2'd1;
            default: error_c = error_c + 2'd1;
          endcase
        end else begin
          run_len = run_len + 14'd16;
        end
      end
    end
    bd_mrx_ts_pop = nts;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_len        <= {BD_MRX_LEN_W{1'b0}};
      rx_valid         <= 1'b0;
      rx_sop           <= 8'd0;
      rx_eop           <= 8'd0;
      rx_empty         <= 32'd0;
      rx_class         <= 24'd0;
      rx_status        <= 24'd0;
      bd_mrx_rx_seq    <= 96'd0;
      bd_mrx_rx_replay <= 16'd0;
      rx_ts_valid      <= 2'd0;
      rx_ts_seg        <= 6'd0;
      rx_ts_time       <= 160'd0;
      bd_mrx_ev_frames <= 2'd0;
      bd_mrx_ev_bytes  <= 15'd0;
      bd_mrx_ev_bins   <= 14'd0;
      bd_mrx_ev_fcs    <= 2'd0;
      bd_mrx_ev_length <= 2'd0;
      bd_mrx_ev_poison <= 2'd0;
      bd_mrx_ev_retry  <= 2'd0;
      bd_mrx_ev_error  <= 2'd0;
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
      bd_mrx_ev_frames <= frames_c;
      bd_mrx_ev_bytes  <= bytes_c;
      bd_mrx_ev_bins   <= bins_c;
      bd_mrx_ev_fcs    <= fcs_c;
      bd_mrx_ev_length <= length_c;
      bd_mrx_ev_poison <= poison_c;
      bd_mrx_ev_retry  <= retry_c;
      bd_mrx_ev_error  <= error_c;
    end
  end

  // Split the length errors into undersize and oversize frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_mrx_ev_undersize <= 2'd0;
      bd_mrx_ev_oversize  <= 2'd0;
    end else begin
      bd_mrx_ev_undersize <= under_c;
      bd_mrx_ev_oversize  <= over_c;
    end
  end

  // Beat data needs no reset
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < BD_MRX_SEGS; k = k + 1) rx_data[128*k+:128] <= seg_s4[SW*k+:128];
  end

endmodule
