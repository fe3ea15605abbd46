// Retry transmit window, buffer and replay properties

module bd_llr_tx_props (
    input logic        clk,
    input logic        rst_n,
    input logic        retry_on,
    input logic        link_ok,
    input logic [15:0] cfg_llr_nack_resend,
    input logic [19:0] cfg_llr_replay_timeout,
    input logic        init_valid,
    input logic [ 7:0] init_epoch,
    input logic        init_ack_valid,
    input logic [ 7:0] init_ack_epoch,
    input logic        init_sent,
    input logic        init_ack_sent,
    input logic        tx_valid,
    input logic [ 7:0] tx_sop,
    input logic [ 7:0] tx_eop,
    input logic        bd_cbf_tx_valid,
    input logic [ 7:0] bd_cbf_tx_sop,
    input logic [ 7:0] bd_cbf_tx_eop,
    input logic        bd_mtx_tx_ready,
    input logic [ 4:0] nack_valid,
    input logic [59:0] nack_seq,
    input logic [39:0] nack_event,
    input logic [ 3:0] ack_valid,
    input logic [47:0] ack_seq
);

  `include "bd_defs.vh"
  `include "bd_llr.vh"

  localparam integer PTR_W = BD_LLR_PTR_W;
  localparam integer NUM_W = BD_LLR_CNT_AW;
  localparam integer NUMS = BD_LLR_CNT_DEPTH;
  localparam logic [PTR_W-1:0] DEPTH = BD_LLR_BUF_DEPTH;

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

  // Sender, with the frame data, flags, classes and stamps tied off
  logic bd_llr_tx_ready;
  logic bd_llr_tx_valid;
  logic [1023:0] bd_llr_tx_data;
  logic [7:0] bd_llr_tx_sop;
  logic [7:0] bd_llr_tx_eop;
  logic [7:0] bd_llr_tx_err;
  logic [31:0] bd_llr_tx_empty;
  logic [23:0] bd_llr_tx_class;
  logic [7:0] bd_llr_tx_ts_req;
  logic [127:0] bd_llr_tx_ts_tag;
  logic bd_llr_tx_link;
  logic [95:0] bd_llr_seq;
  logic [15:0] bd_llr_replay;
  logic bd_llr_abort;
  logic ev_nack_taken;
  logic ev_replay;
  logic ev_timeout;

  bd_llr_tx u_tx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .retry_on              (retry_on),
      .link_ok               (link_ok),
      .session_up            (tx_up),
      .session_start         (tx_start),
      .session_drop          (drop && retry_on),
      .cfg_llr_replay_timeout(cfg_llr_replay_timeout),
      .tx_valid              (tx_valid),
      .tx_ready              (bd_llr_tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (bd_cbf_tx_valid),
      .bd_cbf_tx_data        (1024'd0),
      .bd_cbf_tx_sop         (bd_cbf_tx_sop),
      .bd_cbf_tx_eop         (bd_cbf_tx_eop),
      .bd_cbf_tx_err         (8'd0),
      .bd_cbf_tx_empty       (32'd0),
      .bd_cbf_tx_class       (24'd0),
      .bd_cbf_tx_ts_req      (8'd0),
      .bd_cbf_tx_ts_tag      (128'd0),
      .bd_llr_tx_ready       (bd_llr_tx_ready),
      .bd_llr_tx_valid       (bd_llr_tx_valid),
      .bd_llr_tx_data        (bd_llr_tx_data),
      .bd_llr_tx_sop         (bd_llr_tx_sop),
      .bd_llr_tx_eop         (bd_llr_tx_eop),
      .bd_llr_tx_err         (bd_llr_tx_err),
      .bd_llr_tx_empty       (bd_llr_tx_empty),
      .bd_llr_tx_class       (bd_llr_tx_class),
      .bd_llr_tx_ts_req      (bd_llr_tx_ts_req),
      .bd_llr_tx_ts_tag      (bd_llr_tx_ts_tag),
      .bd_llr_tx_link        (bd_llr_tx_link),
      .bd_llr_seq            (bd_llr_seq),
      .bd_llr_replay         (bd_llr_replay),
      .bd_llr_abort          (bd_llr_abort),
      .bd_mtx_tx_ready       (bd_mtx_tx_ready),
      .nack_valid            (nack_valid),
      .nack_seq              (nack_seq),
      .nack_event            (nack_event),
      .ack_valid             (ack_valid),
      .ack_seq               (ack_seq),
      .ev_nack_taken         (ev_nack_taken),
      .ev_replay             (ev_replay),
      .ev_timeout            (ev_timeout)
  );

  // Start in reset
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Client bus: frames open and close in turn, at most two starts a beat
  logic client_open;
  logic client_open_walk;
  logic client_legal;
  logic [1:0] client_starts;
  logic [2:0] first_seg;
  logic [2:0] second_seg;

  always @(*) begin
    client_open_walk = client_open;
    client_legal = 1'b1;
    client_starts = 2'd0;
    first_seg = 3'd0;
    second_seg = 3'd0;
    for (int s = 0; s < 8; s++) begin
      if (bd_cbf_tx_sop[s]) begin
        if (client_open_walk || client_starts == 2'd2) client_legal = 1'b0;
        if (client_starts == 2'd0) first_seg = s[2:0];
        else second_seg = s[2:0];
        if (client_starts != 2'd2) client_starts = client_starts + 2'd1;
        client_open_walk = 1'b1;
      end
      if (bd_cbf_tx_eop[s]) begin
        if (!client_open_walk) client_legal = 1'b0;
        client_open_walk = 1'b0;
      end
    end
  end

  wire client_take = bd_cbf_tx_valid && bd_llr_tx_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) client_open <= 1'b0;
    else if (client_take) client_open <= client_open_walk;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (bd_cbf_tx_valid) assume (client_legal);
  end

  // Shadow of the numbering, kept from the buffer writes: the start beat and segment of
  // every number, the next number and the write pointer
  wire restart = tx_start || (drop && retry_on);
  wire buffer_write = u_tx.u_buffer.en && u_tx.u_buffer.wr_en;
  logic [11:0] shadow_next;
  logic [PTR_W-1:0] shadow_write;
  logic [PTR_W-1:0] shadow_ptr[NUMS];
  logic [2:0] shadow_seg[NUMS];
  logic [NUM_W-1:0] next_low;

  assign next_low = shadow_next[NUM_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_next  <= 12'd0;
      shadow_write <= '0;
    end else begin
      if (buffer_write) shadow_write <= shadow_write + 1'b1;
      if (restart) shadow_next <= 12'd0;
      else if (u_tx.take_live) shadow_next <= shadow_next + {10'd0, client_starts};
    end
  end

  always @(posedge clk) begin
    if (buffer_write && client_starts != 2'd0) begin
      shadow_ptr[next_low] <= shadow_write;
      shadow_seg[next_low] <= first_seg;
    end
    if (buffer_write && client_starts == 2'd2) begin
      shadow_ptr[next_low+1'b1] <= shadow_write;
      shadow_seg[next_low+1'b1] <= second_seg;
    end
  end

  // Design state under proof
  wire [11:0] seq_next = u_tx.seq_next;
  wire [11:0] seq_acked = u_tx.seq_acked;
  wire [PTR_W-1:0] write_ptr = u_tx.write_ptr;
  wire [PTR_W-1:0] tail_ptr = u_tx.tail_ptr;
  wire [11:0] used = seq_next - seq_acked;
  wire [PTR_W-1:0] fill = write_ptr - tail_ptr;
  wire live = retry_on && tx_up;
  wire steady = live && !tx_start;
  wire [NUM_W-1:0] acked_low = seq_acked[NUM_W-1:0];

  // Every number in the window starts at a stored beat, in order
  logic [NUMS-1:0] window_ok;
  logic [PTR_W-1:0] start_off;
  logic [PTR_W-1:0] prev_off;

  always @(*) begin
    prev_off = '0;
    for (int k = 0; k < NUMS; k++) begin
      start_off = shadow_ptr[acked_low+k[NUM_W-1:0]] - tail_ptr;
      window_ok[k] = (k[11:0] >= used) || ((start_off < fill) && (start_off >= prev_off));
      if (k[11:0] < used) prev_off = start_off;
    end
  end

  // Table entries of the window match the shadow
  logic [NUMS-1:0] table_ok;
  logic [BD_LLR_TAB_W-1:0] table_entry;
  logic [NUM_W-1:0] distance;

  always @(*) begin
    for (int k = 0; k < NUMS; k++) begin
      table_entry = k[0] ? u_tx.g_table[1].u_table.g_model.u_model.mem[k[NUM_W-1:1]]
                         : u_tx.g_table[0].u_table.g_model.u_model.mem[k[NUM_W-1:1]];
      distance = k[NUM_W-1:0] - acked_low;
      table_ok[k] = ({{(12 - NUM_W) {1'b0}}, distance} >= used) ||
          (table_entry == {shadow_ptr[k], shadow_seg[k]});
    end
  end

  // Replay start: the number taken from the NACK or A, and the beat it must read first
  logic [11:0] nack_full;
  logic [11:0] replay_full;
  logic replay_from_nack;
  logic [11:0] picked;

  always @(*) begin
    picked = 12'd0;
    for (int n = 4; n >= 0; n--) if (u_tx.nack_newest[n]) picked = nack_seq[12*n+:12];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_full <= 12'd0;
      replay_from_nack <= 1'b0;
    end else if (u_tx.trigger) begin
      replay_full <= u_tx.nack_ok ? picked : seq_acked;
      replay_from_nack <= u_tx.nack_ok;
    end
  end

  logic replay_first_d;
  logic [2:0] replay_seg_d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_first_d <= 1'b0;
      replay_seg_d   <= 3'd0;
    end else begin
      replay_first_d <= u_tx.replay_table && u_tx.read_go;
      replay_seg_d   <= shadow_seg[replay_full[NUM_W-1:0]];
    end
  end

  // History for the ACK
  logic [11:0] acked_d;
  logic [11:0] next_d;
  logic restart_d;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_d <= 12'd0;
      next_d <= 12'd0;
      restart_d <= 1'b0;
    end else begin
      acked_d <= seq_acked;
      next_d <= seq_next;
      restart_d <= restart;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Window, buffer pointers and tail
      a_tx_window : assert (!steady || (used <= BD_LLR_WINDOW_MAX));
      a_tx_fill : assert (fill <= DEPTH);
      a_tx_no_overwrite : assert (!buffer_write || (fill < DEPTH));
      a_tx_tail : assert (!steady || (used == 12'd0) || (shadow_ptr[acked_low] - tail_ptr < fill));
      a_tx_read_intact : assert (!u_tx.read_go || (write_ptr - u_tx.read_addr - 1'b1 < DEPTH));

      // Replay from the NACKed number, at its start beat and segment
      a_tx_nack_number :
      assert (!u_tx.nack_ok || (u_tx.replay_seq == picked[NUM_W-1:0] && picked - seq_acked < used));
      a_tx_replay_beat :
      assert (!(u_tx.replay_table && u_tx.read_go) ||
              (u_tx.read_addr == shadow_ptr[replay_full[NUM_W-1:0]]));
      a_tx_replay_seg : assert (!replay_first_d || (u_tx.arrive_seg == replay_seg_d));

      // The cumulative ACK moves forward inside the window only
      a_tx_ack_forward : assert (restart_d || (seq_acked - acked_d <= next_d - acked_d));

      // Helpers for induction
      a_tx_shadow_next : assert (!steady || (shadow_next == seq_next));
      a_tx_shadow_write : assert (shadow_write == write_ptr);
      a_tx_window_order : assert (!steady || (&window_ok));
      a_tx_table : assert (!steady || (&table_ok));
      a_tx_run_ptr : assert (!u_tx.replay_run || (write_ptr - u_tx.read_ptr - 1'b1 < DEPTH));
      a_tx_run_closed : assert (!(u_tx.replay_run || u_tx.replay_table) || !bd_llr_tx_ready);

      c_tx_nack_replay : cover (replay_first_d && replay_from_nack && used == 12'd5);
      c_tx_full : cover (fill == DEPTH && used != 12'd0);
    end
  end

endmodule
