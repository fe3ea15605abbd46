// Retry receive order properties

module bd_llr_rx_props (
    input logic        clk,
    input logic        rst_n,
    input logic        retry_on,
    input logic        link_ok,
    input logic [15:0] cfg_llr_nack_resend,
    input logic        init_valid,
    input logic [ 7:0] init_epoch,
    input logic        init_ack_valid,
    input logic [ 7:0] init_ack_epoch,
    input logic        init_sent,
    input logic        init_ack_sent,
    input logic        bd_mrx_rx_valid,
    input logic [ 7:0] bd_mrx_rx_sop,
    input logic [ 7:0] bd_mrx_rx_eop,
    input logic [23:0] bd_mrx_rx_status,
    input logic [95:0] bd_mrx_rx_seq,
    input logic [ 1:0] bd_mrx_ts_valid,
    input logic [ 5:0] bd_mrx_ts_seg
);

  localparam logic [2:0] ST_OK = 3'd0;
  localparam logic [2:0] ST_ERROR = 3'd5;

  // Sessions
  logic tx_up;
  logic tx_start;
  logic rx_up;
  logic rx_start;
  logic drop;
  logic init_due;
  logic [7:0] tx_epoch;
  logic init_ack_due;
  logic [7:0] rx_epoch;
  logic session_up;
  logic init_done;
  logic rx_init;
  logic link_drop;

  bd_llr_sess u_sess (
      .clk                (clk),
      .rst_n              (rst_n),
      .retry_on           (retry_on),
      .link_ok            (link_ok),
      .cfg_llr_nack_resend(cfg_llr_nack_resend),
      .init_valid         (init_valid),
      .init_epoch         (init_epoch),
      .init_ack_valid     (init_ack_valid),
      .init_ack_epoch     (init_ack_epoch),
      .init_sent          (init_sent),
      .init_ack_sent      (init_ack_sent),
      .tx_up              (tx_up),
      .tx_start           (tx_start),
      .rx_up              (rx_up),
      .rx_start           (rx_start),
      .drop               (drop),
      .init_due           (init_due),
      .tx_epoch           (tx_epoch),
      .init_ack_due       (init_ack_due),
      .rx_epoch           (rx_epoch),
      .session_up         (session_up),
      .init_done          (init_done),
      .rx_init            (rx_init),
      .link_drop          (link_drop)
  );

  // Receiver, with the frame data, empties, classes and stamp times tied off
  logic rx_valid;
  logic [1023:0] rx_data;
  logic [7:0] rx_sop;
  logic [7:0] rx_eop;
  logic [31:0] rx_empty;
  logic [23:0] rx_class;
  logic [23:0] rx_status;
  logic [1:0] rx_ts_valid;
  logic [5:0] rx_ts_seg;
  logic [159:0] rx_ts_time;
  logic [3:0] rx_ts_replay;
  logic reset_mark;
  logic [11:0] expected;
  logic [1:0] advance;
  logic [3:0] ev_dup;
  logic ev_future;
  logic ev_corrupt;

  logic rst_first;

  bd_llr_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_first       (rst_first),
      .retry_on        (retry_on),
      .link_ok         (link_ok),
      .session_up      (rx_up),
      .session_start   (rx_start),
      .session_drop    (drop && retry_on),
      .bd_mrx_rx_valid (bd_mrx_rx_valid),
      .bd_mrx_rx_data  (1024'd0),
      .bd_mrx_rx_sop   (bd_mrx_rx_sop),
      .bd_mrx_rx_eop   (bd_mrx_rx_eop),
      .bd_mrx_rx_empty (32'd0),
      .bd_mrx_rx_class (24'd0),
      .bd_mrx_rx_status(bd_mrx_rx_status),
      .bd_mrx_rx_seq   (bd_mrx_rx_seq),
      .bd_mrx_rx_replay(16'd0),
      .bd_mrx_ts_valid (bd_mrx_ts_valid),
      .bd_mrx_ts_seg   (bd_mrx_ts_seg),
      .bd_mrx_ts_time  (160'd0),
      .rx_valid        (rx_valid),
      .rx_data         (rx_data),
      .rx_sop          (rx_sop),
      .rx_eop          (rx_eop),
      .rx_empty        (rx_empty),
      .rx_class        (rx_class),
      .rx_status       (rx_status),
      .rx_ts_valid     (rx_ts_valid),
      .rx_ts_seg       (rx_ts_seg),
      .rx_ts_time      (rx_ts_time),
      .rx_ts_replay    (rx_ts_replay),
      .reset_mark      (reset_mark),
      .expected        (expected),
      .advance         (advance),
      .ev_dup          (ev_dup),
      .ev_future       (ev_future),
      .ev_corrupt      (ev_corrupt)
  );

  // Start in reset; the MAC leaves reset with it, so it has nothing in the first cycle
  logic started = 1'b0;
  logic first;
  always @(posedge clk) started <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first <= 1'b1;
    else first <= 1'b0;
  end

  // Flag the first cycle out of reset as the port's reset synchronizer does
  assign rst_first = first && rst_n;

  always @(*) begin
    if (!started) assume (!rst_n);
    if (first) assume (!bd_mrx_rx_valid);
  end

  // Keep what the receiver saw with the beat now on the client bus
  logic [95:0] seq_d;
  logic valid_d;
  logic link_d;
  logic [7:0] sop_d;
  logic current_d;
  logic retry_d;
  logic up_d;
  logic restart_d;
  logic [11:0] expected_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_d <= 96'd0;
      valid_d <= 1'b0;
      sop_d <= 8'd0;
      current_d <= 1'b0;
      retry_d <= 1'b0;
      up_d <= 1'b0;
      restart_d <= 1'b0;
      expected_d <= 12'd0;
    end else begin
      seq_d <= bd_mrx_rx_seq;
      valid_d <= bd_mrx_rx_valid;
      sop_d <= bd_mrx_rx_sop;
      current_d <= u_rx.open && u_rx.keep && !u_rx.cut;
      retry_d <= retry_on;
      up_d <= rx_up;
      restart_d <= rx_start || (drop && retry_on) || (link_d && !link_ok && !retry_on);
      expected_d <= expected;
    end
  end

  // Expected number from the client bus alone: a delivered frame ended OK or ERROR with
  // retry on, and not cut by a session change, takes the next number
  logic [11:0] model;
  logic model_start;
  logic frame_current;
  logic [11:0] frame_seq;
  logic [11:0] walk;
  logic walk_current;
  logic [11:0] walk_seq;
  logic start_ok;
  logic end_ok;
  logic [2:0] status;
  logic walk_carried;

  // A link fall cuts the frame carried into the beat it reaches the client bus in, and that
  // frame's end takes no number, while frames that start in the same beat are kept
  logic fall_any_d;

  // Starts delivered in the cycle a session starts are cut, so they take no number
  wire numbered = retry_d && up_d && !model_start;

  always @(*) begin
    walk = model;
    walk_current = frame_current;
    walk_seq = frame_seq;
    start_ok = 1'b1;
    end_ok = 1'b1;
    walk_carried = 1'b1;
    for (int s = 0; s < 8; s++) begin
      status = rx_status[3*s+:3];
      if (valid_d && sop_d[s]) begin
        walk_current = numbered && rx_valid && rx_sop[s];
        walk_seq = seq_d[12*s+:12];
        walk_carried = 1'b0;
      end
      if (rx_valid && !reset_mark && rx_sop[s] && retry_d) begin
        start_ok = start_ok && up_d && (model_start || (seq_d[12*s+:12] == walk));
      end
      if (rx_valid && !reset_mark && rx_eop[s]) begin
        if (walk_current && retry_d && !(fall_any_d && walk_carried) && (status == ST_OK || status == ST_ERROR)) begin
          end_ok = end_ok && (walk_seq == walk);
          walk   = walk + 12'd1;
        end
        walk_current = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model <= 12'd0;
      model_start <= 1'b0;
      frame_current <= 1'b0;
      frame_seq <= 12'd0;
      fall_any_d <= 1'b0;
    end else begin
      model_start <= rx_start;
      model <= model_start ? 12'd0 : walk;
      frame_current <= walk_current && !restart_d && !(fall_any_d && walk_carried);
      fall_any_d <= link_d && !link_ok;
      frame_seq <= walk_seq;
    end
  end

  // With retry off a frame still open on the client bus after the beat in which the link fell
  // ends with error status, whatever the MAC gave it
  logic fall_d;
  logic client_open;
  logic cut_pending;
  logic walk_open;
  logic walk_pending;
  logic cut_ok;

  always @(*) begin
    walk_open = client_open;
    walk_pending = cut_pending;
    cut_ok = 1'b1;
    for (int s = 0; s < 8; s++) begin
      if (valid_d && sop_d[s]) begin
        walk_open = rx_valid && rx_sop[s];
        walk_pending = 1'b0;
      end
      if (rx_valid && !reset_mark && rx_eop[s] && walk_open) begin
        if (walk_pending) cut_ok = cut_ok && (rx_status[3*s+:3] == ST_ERROR);
        walk_open = 1'b0;
        walk_pending = 1'b0;
      end
    end
  end

  logic cut_open_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_d <= 1'b0;
      fall_d <= 1'b0;
      client_open <= 1'b0;
      cut_pending <= 1'b0;
      cut_open_d <= 1'b0;
    end else begin
      link_d <= link_ok;
      fall_d <= link_d && !link_ok && !retry_on;
      client_open <= walk_open;
      cut_pending <= !retry_on && (walk_pending || (fall_d && walk_open));
      cut_open_d <= u_rx.cut && u_rx.open && u_rx.keep;
    end
  end

  // Delivered in order, never twice and never past the expected number; E never moves back
  always @(posedge clk) begin
    if (started && rst_n) begin
      a_rx_in_order : assert (start_ok);
      a_rx_once : assert (end_ok);
      a_rx_expected : assert (first || !numbered || (model == expected_d));
      a_rx_forward : assert (first || model_start || ((expected - expected_d) <= 12'd8));
      a_rx_frame_open : assert (first || !frame_current || current_d);
      a_rx_frame_numbered : assert (first || !current_d || !numbered || frame_current);
      a_rx_frame_seq : assert (!frame_current || (frame_seq == model));
      a_rx_open_track : assert (first || (walk_open == (u_rx.open && u_rx.keep)));
      a_rx_cut_track : assert (first || !cut_pending || cut_open_d);
      a_rx_cut_error : assert (first || retry_on || retry_d || cut_ok);
      c_rx_cut_end : cover (cut_pending && !retry_on && rx_valid && (rx_eop != 8'd0));
      c_rx_two_accepted : cover (retry_d && (walk == model + 12'd2));
      c_rx_eight_accepted : cover (retry_d && (walk == model + 12'd8));
    end
  end

endmodule
