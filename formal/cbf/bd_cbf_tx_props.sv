// Credit transmit balance and gate properties

module bd_cbf_tx_props #(
    parameter integer CLASSES = 2,
    parameter integer CLASS_W = 1,
    parameter integer CNT_W   = 8,
    parameter integer BUF_W   = 7,
    parameter integer MSGS    = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cfg_credit_en,
    input logic                     cfg_retry_en,
    input logic [CLASSES*BUF_W-1:0] cfg_cbf_tx_buf,
    input logic                     tx_valid,
    input logic [              7:0] tx_sop,
    input logic [              7:0] tx_eop,
    input logic [             31:0] tx_empty,
    input logic [    8*CLASS_W-1:0] tx_class,
    input logic [         MSGS-1:0] bd_mrx_msg_valid,
    input logic [      MSGS*48-1:0] bd_mrx_msg,
    input logic                     bd_llr_tx_ready,
    input logic                     bd_llr_tx_session_up,
    input logic                     bd_llr_tx_init_done
);

  `include "bd_cbf.vh"

  localparam integer SEGS = 8;
  localparam integer HELD_W = BD_CBF_HELD_W;
  localparam integer UNITS_W = BD_CBF_UNITS_W;
  localparam logic signed [HELD_W-1:0] FRAME = HELD_W'(BD_CBF_FRAME_UNITS);

  logic tx_ready;
  logic [CLASSES-1:0] tx_credit_ok;
  logic bd_cbf_tx_valid;
  logic [SEGS-1:0] bd_cbf_tx_data;
  logic [SEGS-1:0] bd_cbf_tx_sop;
  logic [SEGS-1:0] bd_cbf_tx_eop;
  logic [SEGS-1:0] bd_cbf_tx_err;
  logic [4*SEGS-1:0] bd_cbf_tx_empty;
  logic [SEGS*CLASS_W-1:0] bd_cbf_tx_class;
  logic [SEGS-1:0] bd_cbf_tx_ts_req;
  logic [SEGS-1:0] bd_cbf_tx_ts_tag;
  logic [1:0] bd_cbf_ev_drop;

  // Data and tags one bit a segment
  bd_cbf_tx #(
      .CLASSES  (CLASSES),
      .CLASS_W  (CLASS_W),
      .SEGS     (SEGS),
      .SEG_W    (1),
      .EMPTY_W  (4),
      .TAG_W    (1),
      .CNT_W    (CNT_W),
      .BUF_W    (BUF_W),
      .MSG_WORDS(MSGS),
      .MSG_W    (48),
      .EV_W     (2)
  ) u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_credit_en       (cfg_credit_en),
      .cfg_retry_en        (cfg_retry_en),
      .cfg_cbf_tx_buf      (cfg_cbf_tx_buf),
      .tx_valid            (tx_valid),
      .tx_ready            (tx_ready),
      .tx_data             (8'd0),
      .tx_sop              (tx_sop),
      .tx_eop              (tx_eop),
      .tx_err              (8'd0),
      .tx_empty            (tx_empty),
      .tx_class            (tx_class),
      .tx_ts_req           (8'd0),
      .tx_ts_tag           (8'd0),
      .tx_credit_ok        (tx_credit_ok),
      .bd_cbf_tx_valid     (bd_cbf_tx_valid),
      .bd_llr_tx_ready     (bd_llr_tx_ready),
      .bd_cbf_tx_data      (bd_cbf_tx_data),
      .bd_cbf_tx_sop       (bd_cbf_tx_sop),
      .bd_cbf_tx_eop       (bd_cbf_tx_eop),
      .bd_cbf_tx_err       (bd_cbf_tx_err),
      .bd_cbf_tx_empty     (bd_cbf_tx_empty),
      .bd_cbf_tx_class     (bd_cbf_tx_class),
      .bd_cbf_tx_ts_req    (bd_cbf_tx_ts_req),
      .bd_cbf_tx_ts_tag    (bd_cbf_tx_ts_tag),
      .bd_mrx_msg_valid    (bd_mrx_msg_valid),
      .bd_mrx_msg          (bd_mrx_msg),
      .bd_llr_tx_session_up(bd_llr_tx_session_up),
      .bd_llr_tx_init_done (bd_llr_tx_init_done),
      .bd_cbf_ev_drop      (bd_cbf_ev_drop)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Client bus: at most two starts a beat, because a frame spans at least four segments
  logic client_open;
  logic walk_open;
  logic [1:0] walk_starts;
  logic [SEGS-1:0] walk_start;

  always @(*) begin
    walk_open   = client_open;
    walk_starts = 2'd0;
    walk_start  = '0;
    for (int s = 0; s < SEGS; s++) begin
      if (tx_sop[s] && !walk_open) begin
        walk_start[s] = 1'b1;
        walk_starts = (walk_starts == 2'd3) ? walk_starts : walk_starts + 2'd1;
        walk_open = 1'b1;
      end
      if (tx_eop[s] && walk_open) walk_open = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) client_open <= 1'b0;
    else if (tx_valid && tx_ready) client_open <= walk_open;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (tx_valid) assume (walk_starts <= 2'd2);
  end

  // Balance of each class when a beat is taken, and the starts that the beat sends on
  logic signed [HELD_W-1:0] balance_d[CLASSES];
  logic credit_d;
  logic taken_d;
  logic [SEGS*CLASS_W-1:0] class_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_d <= 1'b0;
      taken_d  <= 1'b0;
    end else begin
      credit_d <= cfg_credit_en;
      taken_d  <= tx_valid && tx_ready;
    end
  end

  always @(posedge clk) begin
    class_d <= tx_class;
    for (int c = 0; c < CLASSES; c++) balance_d[c] <= u_tx.held_q[c] - u_tx.pending_units[c];
  end

  // Starts sent per class must fit in the balance at the time they were taken
  logic [CLASSES-1:0] covered;
  logic [2:0] sent[CLASSES];

  always @(*) begin
    for (int c = 0; c < CLASSES; c++) begin
      sent[c] = 3'd0;
      for (int s = 0; s < SEGS; s++) begin
        if (bd_cbf_tx_sop[s] && class_d[CLASS_W*s+:CLASS_W] == c[CLASS_W-1:0])
          sent[c] = sent[c] + 3'd1;
      end
      covered[c] = (sent[c] == 3'd0) || ((sent[c] == 3'd1) && (balance_d[c] >= FRAME)) ||
          ((sent[c] == 3'd2) && (balance_d[c] >= FRAME + FRAME));
    end
  end

  // Held plus in flight, with the terms still in the pipeline, equals the buffer
  logic [CLASSES-1:0] balanced;
  logic [  CNT_W-1:0] held_side;
  logic [  CNT_W-1:0] buffer_side;

  always @(*) begin
    for (int c = 0; c < CLASSES; c++) begin
      held_side = u_tx.held_q[c][CNT_W-1:0] + u_tx.adjust_s2[c][CNT_W-1:0];
      buffer_side = CNT_W'(u_tx.buf_q[c]) -
          (u_tx.charged_q[c] - CNT_W'(u_tx.refund_s2[c]) - u_tx.released_q[c]);
      balanced[c] = (held_side == buffer_side);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
`ifdef BD_CBF_PROOF_BALANCE
      a_cbf_held_flight : assert (&balanced);
`else
      a_cbf_start_credit : assert (!(taken_d && credit_d && bd_cbf_tx_valid) || (&covered));
      a_cbf_open_track : assert (client_open == u_tx.frame_open_q);
`endif
      c_cbf_two_starts : cover (taken_d && credit_d && bd_cbf_tx_valid && sent[0] == 3'd2);
      c_cbf_refund : cover (u_tx.refund_s2[1] != '0 && credit_d);
    end
  end

endmodule
