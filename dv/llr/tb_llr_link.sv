// Retry transmit link flag testbench

`timescale 1ps / 1ps

module tb_llr_link;

  localparam int PERIOD = 2353;
  localparam int FALLS = 24;
  localparam int FALL_GAP = 160;
  localparam int DOWN_LEN = 40;

  bit clk = 0;
  logic rst_n = 0;
  always #(PERIOD / 2) clk = ~clk;

  // Client bus at the port
  logic          tx_valid;
  logic [1023:0] tx_data;
  logic [   7:0] tx_sop;
  logic [   7:0] tx_eop;
  wire           tx_ready;

  // Credit unit output register, as the port has it with credits off
  logic          cbf_valid;
  logic [1023:0] cbf_data;
  logic [   7:0] cbf_sop;
  logic [   7:0] cbf_eop;
  wire           llr_ready;
  assign tx_ready = llr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbf_valid <= 1'b0;
      cbf_sop   <= 8'd0;
      cbf_eop   <= 8'd0;
    end else if (llr_ready) begin
      cbf_valid <= tx_valid;
      cbf_sop   <= tx_valid ? tx_sop : 8'd0;
      cbf_eop   <= tx_valid ? tx_eop : 8'd0;
      cbf_data  <= tx_data;
    end
  end

  // Link flag as registered in the unit, and the MAC side
  logic          link_ok;
  logic          mtx_ready;
  wire           out_valid;
  wire  [1023:0] out_data;
  wire  [   7:0] out_sop;
  wire  [   7:0] out_eop;
  wire           out_link;

  bd_llr_tx dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .retry_on              (1'b0),
      .link_ok               (link_ok),
      .session_up            (1'b0),
      .session_start         (1'b0),
      .session_drop          (1'b0),
      .cfg_llr_replay_timeout(20'd4000),
      .tx_valid              (tx_valid),
      .tx_ready              (tx_ready),
      .tx_sop                (tx_sop),
      .tx_eop                (tx_eop),
      .bd_cbf_tx_valid       (cbf_valid),
      .bd_cbf_tx_data        (cbf_data),
      .bd_cbf_tx_sop         (cbf_sop),
      .bd_cbf_tx_eop         (cbf_eop),
      .bd_cbf_tx_err         (8'd0),
      .bd_cbf_tx_empty       (32'd0),
      .bd_cbf_tx_class       (24'd0),
      .bd_cbf_tx_ts_req      (8'd0),
      .bd_cbf_tx_ts_tag      (128'd0),
      .bd_llr_tx_ready       (llr_ready),
      .bd_llr_tx_valid       (out_valid),
      .bd_llr_tx_data        (out_data),
      .bd_llr_tx_sop         (out_sop),
      .bd_llr_tx_eop         (out_eop),
      .bd_llr_tx_err         (),
      .bd_llr_tx_empty       (),
      .bd_llr_tx_class       (),
      .bd_llr_tx_ts_req      (),
      .bd_llr_tx_ts_tag      (),
      .bd_llr_tx_link        (out_link),
      .bd_llr_seq            (),
      .bd_llr_replay         (),
      .bd_llr_abort          (),
      .bd_mtx_tx_ready       (mtx_ready),
      .nack_valid            (5'd0),
      .nack_seq              (60'd0),
      .nack_event            (40'd0),
      .ack_valid             (4'd0),
      .ack_seq               (48'd0),
      .start_ack_valid       (1'b0),
      .start_ack_seq         (12'd0),
      .ev_nack_taken         (),
      .ev_replay             (),
      .ev_timeout            ()
  );

  // Results
  int passed = 0;
  int failed = 0;
  int fail_prints = 0;
  int cyc = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (fail_prints < 20) begin
        fail_prints++;
        $display("FAIL cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // Client frames back to back, 1 to 40 segments, so that beats often end one
  // frame and start the next. Each segment holds its frame number and index.
  int cur_id = 0;
  int cur_len = 0;
  int cur_seg = 0;
  bit cl_open = 0;
  int next_id = 1;

  function automatic void build_beat();
    int sops = 0;
    int eops = 0;
    tx_data = '0;
    tx_sop  = '0;
    tx_eop  = '0;
    for (int s = 0; s < 8; s++) begin
      if (cur_id == 0) begin
        if (sops == 2 || eops == 2) break;
        cur_id  = next_id++;
        cur_len = $urandom_range(1, 40);
        cur_seg = 0;
        tx_sop[s] = 1'b1;
        sops++;
      end
      tx_data[128*s+:128] = {64'(cur_id), 64'(cur_seg)};
      cur_seg++;
      if (cur_seg == cur_len) begin
        tx_eop[s] = 1'b1;
        eops++;
        cur_id = 0;
      end
    end
  endfunction

  // Beats handed over, with the link flag that must come with them: the link
  // state behind tx_ready of the hand-over cycle, which is the registered link
  // flag of the cycle before
  typedef struct {
    logic [1023:0] data;
    logic [7:0]    sop;
    logic [7:0]    eop;
    bit            link;
    int            cycle;
  } beat_t;
  beat_t sent[$];

  // Link falls at random phases. Before every other fall the MAC stops 1 to 3
  // cycles ahead, so that beats wait in the queue as the link falls, and it
  // takes nothing until the link is back. At the other falls it goes on taking,
  // so that the client can finish the frame open at the fall.
  int fall_at[FALLS];
  int stall_at[FALLS];

  function automatic bit link_at(int c);
    for (int f = 0; f < FALLS; f++) if (c >= fall_at[f] && c < fall_at[f] + DOWN_LEN) return 0;
    return 1;
  endfunction

  function automatic bit stalled_at(int c);
    for (int f = 0; f < FALLS; f += 2) if (c >= stall_at[f] && c < fall_at[f] + DOWN_LEN + 2) return 1;
    return 0;
  endfunction

  function automatic int fall_before(int c);
    for (int f = FALLS - 1; f >= 0; f--) if (c >= fall_at[f]) return fall_at[f];
    return -1;
  endfunction

  bit link_1 = 1;
  bit link_2 = 1;
  bit taken = 0;
  bit finishing = 0;
  bit ended = 0;
  int n_queued_across = 0;
  int n_finish_beats = 0;
  int n_finish_ends = 0;
  int n_out = 0;

  // Drive and check at the falling edge, where the registered outputs hold
  // their values for the coming rising edge
  always @(negedge clk) begin
    beat_t b;
    bit    hand;
    if (rst_n) begin
      cyc++;

      // Take and compare what leaves the unit
      mtx_ready = !stalled_at(cyc) && ($urandom_range(0, 99) < 90);
      if (out_valid && mtx_ready) begin
        n_out++;
        if (sent.size() == 0) check(0, "beat out that was never handed over");
        else begin
          b = sent.pop_front();
          check(out_data === b.data && out_sop === b.sop && out_eop === b.eop,
                $sformatf("beat out is not the beat handed over in cycle %0d", b.cycle));
          check(out_link === b.link, $sformatf(
                "beat handed over in cycle %0d carries link flag %0d, expected %0d", b.cycle,
                out_link, b.link));
          if (fall_before(cyc) > b.cycle) n_queued_across++;
        end
      end

      // Ready falls in the cycle after the last beat of the frame open at the fall
      link_ok = link_at(cyc);
      if (ended) check(!tx_ready || link_1, "tx_ready high in the cycle after the frame open at the link fall ended");
      ended = 0;

      // Present the next beat, held while not taken
      if (taken || !tx_valid) begin
        tx_valid = ($urandom_range(0, 99) < 95);
        if (tx_valid) build_beat();
      end
      hand = tx_valid && tx_ready;
      if (!link_1 && link_2) finishing = cl_open;
      if (link_1) finishing = 0;
      if (hand) begin
        if (!cl_open) check(link_1, "beat with no frame open taken while the link was down");
        b.data  = tx_data;
        b.sop   = tx_sop;
        b.eop   = tx_eop;
        b.link  = link_1;
        b.cycle = cyc;
        sent.push_back(b);
        if (finishing) n_finish_beats++;
        if (finishing && (tx_eop != 8'd0)) begin
          ended = 1;
          finishing = 0;
          n_finish_ends++;
        end
        for (int s = 0; s < 8; s++) begin
          if (tx_sop[s]) cl_open = 1;
          if (tx_eop[s]) cl_open = 0;
        end
      end
      taken  = hand;
      link_2 = link_1;
      link_1 = link_ok;
    end
  end

  initial begin
    for (int f = 0; f < FALLS; f++) begin
      fall_at[f]  = 300 + f * FALL_GAP + $urandom_range(0, 7);
      stall_at[f] = fall_at[f] - $urandom_range(1, 3);
    end
    tx_valid = 0;
    tx_data = '0;
    tx_sop = '0;
    tx_eop = '0;
    link_ok = 1;
    mtx_ready = 1;
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    $display("llr link: %0d link falls of %0d cycles with a frame open or not", FALLS, DOWN_LEN);
    wait (cyc == 400 + FALLS * FALL_GAP);
    $display("llr link: %0d beats out, %0d of them queued across a fall", n_out, n_queued_across);
    $display("llr link: %0d frames finished after a fall in %0d beats", n_finish_ends, n_finish_beats);
    check(n_queued_across > 0, "no beat waited in the queue across a link fall");
    check(n_finish_ends > 0, "no frame was finished after a link fall");
    check(sent.size() < 8, $sformatf("%0d beats handed over never left the unit", sent.size()));
    if (failed == 0) $display("PASS llr link_fall_queue: %0d checks", passed);
    else $display("FAIL llr link_fall_queue: %0d of %0d checks failed", failed, passed + failed);
    $finish;
  end

endmodule
