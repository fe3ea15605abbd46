// Credit unit output stage

module bd_cbf_tx_out #(
    parameter integer SEGS    = 8,
    parameter integer SEG_W   = 128,
    parameter integer EMPTY_W = 4,
    parameter integer CLASS_W = 3,
    parameter integer TAG_W   = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // beat taken from the client and its marks
    input  wire                    accept,
    input  wire                    retry_start_discard,
    input  wire                    beat_kept,
    input  wire [        SEGS-1:0] start_keep,
    input  wire [        SEGS-1:0] start_late,
    input  wire [        SEGS-1:0] seg_end,
    input  wire [        SEGS-1:0] first_upto,
    input  wire [        SEGS-1:0] second_upto,
    input  wire                    first_drop,
    input  wire                    second_drop,
    input  wire                    carried_drop,
    input  wire [  SEGS*SEG_W-1:0] tx_data,
    input  wire [        SEGS-1:0] tx_err,
    input  wire [SEGS*EMPTY_W-1:0] tx_empty,
    input  wire [SEGS*CLASS_W-1:0] tx_class,
    input  wire [        SEGS-1:0] tx_ts_req,
    input  wire [  SEGS*TAG_W-1:0] tx_ts_tag,
    // TX bus to retry
    output reg                     bd_cbf_tx_valid,
    input  wire                    bd_llr_tx_ready,
    output reg  [  SEGS*SEG_W-1:0] bd_cbf_tx_data,
    output wire [        SEGS-1:0] bd_cbf_tx_sop,
    output wire [        SEGS-1:0] bd_cbf_tx_eop,
    output wire [        SEGS-1:0] bd_cbf_tx_err,
    output reg  [SEGS*EMPTY_W-1:0] bd_cbf_tx_empty,
    output reg  [SEGS*CLASS_W-1:0] bd_cbf_tx_class,
    output wire [        SEGS-1:0] bd_cbf_tx_ts_req,
    output reg  [  SEGS*TAG_W-1:0] bd_cbf_tx_ts_tag
);

  integer            s;

  // Output stage, held while retry is not ready. The marks are registered
  // with the start ranks and the drops, and masked behind the register,
  // because the client bus input leaves too little of the cycle to mask them
  // in front of it.
  reg     [SEGS-1:0] start_keep_q;
  reg     [SEGS-1:0] start_late_q;
  reg     [SEGS-1:0] seg_end_q;
  reg     [SEGS-1:0] first_upto_q;
  reg     [SEGS-1:0] second_upto_q;
  reg                first_drop_q;
  reg                second_drop_q;
  reg                carried_drop_q;
  reg     [SEGS-1:0] err_q;
  reg     [SEGS-1:0] ts_req_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bd_cbf_tx_valid <= 1'b0;
      start_keep_q    <= {SEGS{1'b0}};
      start_late_q    <= {SEGS{1'b0}};
      seg_end_q       <= {SEGS{1'b0}};
      first_upto_q    <= {SEGS{1'b0}};
      second_upto_q   <= {SEGS{1'b0}};
      first_drop_q    <= 1'b0;
      second_drop_q   <= 1'b0;
      carried_drop_q  <= 1'b0;
      err_q           <= {SEGS{1'b0}};
      ts_req_q        <= {SEGS{1'b0}};
    end else if (bd_llr_tx_ready) begin
      bd_cbf_tx_valid <= accept & beat_kept;
      start_keep_q    <= accept ? start_keep : {SEGS{1'b0}};
      start_late_q    <= accept ? start_late : {SEGS{1'b0}};
      seg_end_q       <= accept ? seg_end : {SEGS{1'b0}};
      first_upto_q    <= first_upto;
      second_upto_q   <= second_upto;
      first_drop_q    <= first_drop;
      second_drop_q   <= second_drop;
      carried_drop_q  <= carried_drop;
      err_q           <= tx_err;
      ts_req_q        <= tx_ts_req;
    end else if (retry_start_discard) begin
      // Discard the starts of a beat that waits across a retry session start.
      // It was charged in the old session, and retry would send it in the new
      // one.
      start_keep_q  <= {SEGS{1'b0}};
      start_late_q  <= {SEGS{1'b0}};
      first_drop_q  <= 1'b1;
      second_drop_q <= 1'b1;
    end
  end

  // Drop the segments of the frames that start against a low gate
  reg [SEGS-1:0] owner_drop;
  always @(*) begin
    for (s = 0; s < SEGS; s = s + 1) begin
      owner_drop[s] = (second_upto_q[s] & second_drop_q) |
          (first_upto_q[s] & ~second_upto_q[s] & first_drop_q) |
          (~first_upto_q[s] & carried_drop_q);
    end
  end

  // Finish the marks
  assign bd_cbf_tx_sop    = start_keep_q | (start_late_q & {SEGS{~second_drop_q}});
  assign bd_cbf_tx_eop    = seg_end_q & ~owner_drop;
  assign bd_cbf_tx_err    = err_q & bd_cbf_tx_eop;
  assign bd_cbf_tx_ts_req = ts_req_q & bd_cbf_tx_sop;

  // Beat data needs no reset
  always @(posedge clk) begin
    if (accept) begin
      bd_cbf_tx_data   <= tx_data;
      bd_cbf_tx_empty  <= tx_empty;
      bd_cbf_tx_class  <= tx_class;
      bd_cbf_tx_ts_tag <= tx_ts_tag;
    end
  end

endmodule
