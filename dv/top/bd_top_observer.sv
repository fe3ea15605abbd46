// Codeword observer bound into the decoder
`timescale 1ps / 1fs

module bd_top_observer #(
    parameter integer SYMS = 100
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [SYMS*10-1:0]   bd_fsyn_dly_sym,
    input wire                 bd_fsyn_dly_valid,
    input wire                 bd_fsyn_dly_cw_start,
    input wire [          6:0] bd_fsyn_dly_cw_off,
    input wire                 bd_fsyn_dly_cw_marker,
    input wire [SYMS*10-1:0]   bd_fsyn_raw_sym,
    input wire                 bd_fsyn_raw_valid,
    input wire                 bd_fsyn_raw_cw_start,
    input wire [          6:0] bd_fsyn_raw_cw_off,
    input wire                 bd_fsyn_raw_cw_marker,
    input wire                 cfg_bypass,
    input wire [       1027:0] bd_fcor_beat,
    input wire                 bd_fcor_beat_valid,
    input wire                 bd_fcor_beat_poison,
    input wire                 bd_fcor_beat_first,
    input wire                 bd_fcor_beat_reseed,
    input wire                 bd_fcor_beat_byp,
    input wire                 bd_fcor_byp_valid,
    input wire                 bd_fcor_byp_bad
);
  import bd_top_pkg::*;

  // A received codeword older than this has lost its decoded partner
  localparam int AGE_LIMIT = 400;
  // A bypass codeword whose verdict has not come by then is given up
  localparam int VERDICT_WAIT = 40;

  int id = 0;
  int seq = 0;
  int cycles = 0;
  int holdoff = 0;
  bit last_bypass = 0;

  // Received codewords of the buffer output (tap 0) and of the raw tap that feeds the decoder (tap 1)
  bit [5439:0] rx_word[2];
  int rx_count[2];
  bit rx_active[2];
  bit rx_marker[2];
  int rx_pos[2] = '{-1, -1};
  int rx_start[2];
  bit [5439:0] rx_queue[2][$];
  bit rx_marker_queue[2][$];
  int rx_pos_queue[2][$];
  int rx_cycle_queue[2][$];
  int lag_max[2] = '{-1, -1};

  // Decoded codewords
  bit [5139:0] dec_word;
  int dec_beat;
  bit dec_active = 0;
  bit dec_marker;
  bit dec_poison;
  bit dec_byp;
  bit last_dec_byp = 0;
  int dec_pos = -1;
  int dec_start;
  int dec_ordinal;
  int byp_started = 0;
  int verdict_last = 0;
  bit verdicts[int];
  bit [5139:0] dec_queue[$];
  bit dec_marker_queue[$];
  bit dec_poison_queue[$];
  bit dec_byp_queue[$];
  int dec_pos_queue[$];
  int dec_cycle_queue[$];
  int dec_ordinal_queue[$];
  bit paired_byp = 0;

  // First marker codeword at the decoder input after a bypass change
  bit switch_armed = 0;
  bit switch_active = 0;
  int switch_count = 0;
  bit [5439:0] switch_word;

  // Decoder trace of one port over a window of A's cycles, from +obs_trace_port, +obs_trace_first and +obs_trace_last
  int trace_id = -1;
  longint trace_first;
  longint trace_last;

  // Port B's decoder reports as observer 1
  initial begin
    automatic string path = $sformatf("%m");
    id = 0;
    for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "port_b") id = 1;
    if (!$value$plusargs("obs_trace_port=%d", trace_id)) trace_id = -1;
    if (!$value$plusargs("obs_trace_first=%d", trace_first)) trace_first = 0;
    if (!$value$plusargs("obs_trace_last=%d", trace_last)) trace_last = 0;
  end

  // Print the taps and the decoded beats in the window
  always @(posedge clk) begin
    automatic longint a_cycle = longint'($realtime / 2353.0);
    if (id == trace_id && a_cycle >= trace_first && a_cycle <= trace_last)
      $display("obs trace %0d @%0d: rst %0d raw valid %0d start %0d off %0d marker %0d, dly valid %0d start %0d off %0d marker %0d, beat valid %0d first %0d reseed %0d poison %0d byp %0d",
               id, a_cycle, rst_n, bd_fsyn_raw_valid, bd_fsyn_raw_cw_start, bd_fsyn_raw_cw_off, bd_fsyn_raw_cw_marker,
               bd_fsyn_dly_valid, bd_fsyn_dly_cw_start, bd_fsyn_dly_cw_off, bd_fsyn_dly_cw_marker, bd_fcor_beat_valid,
               bd_fcor_beat_first, bd_fcor_beat_reseed, bd_fcor_beat_poison, bd_fcor_beat_byp);
  end

  function automatic void clear_pairing();
    for (int t = 0; t < 2; t++) begin
      rx_active[t] = 0;
      rx_queue[t].delete();
      rx_marker_queue[t].delete();
      rx_pos_queue[t].delete();
      rx_cycle_queue[t].delete();
    end
    dec_active = 0;
    dec_queue.delete();
    dec_marker_queue.delete();
    dec_poison_queue.delete();
    dec_byp_queue.delete();
    dec_pos_queue.delete();
    dec_cycle_queue.delete();
    dec_ordinal_queue.delete();
    verdicts.delete();
  endfunction

  // Collect the codewords of one tap. Every codeword start counts its place after the last marker codeword, also
  // while the tap is not kept, so that the place is known whenever pairing needs the tap.
  function automatic void collect(input int t, input bit valid, input bit start, input bit [6:0] off, input bit marker,
                                  input bit [SYMS*10-1:0] line, input bit keep);
    if (!valid) begin
      if (rx_active[t]) obs_partial[id]++;
      rx_active[t] = 0;
      return;
    end
    if (!rx_active[t] && !start) return;
    for (int k = 0; k < SYMS; k++) begin
      if (start && k == int'(off)) begin
        if (rx_active[t]) obs_partial[id]++;
        rx_pos[t] = marker ? 0 : rx_pos[t] < 0 ? -1 : rx_pos[t] + 1;
        rx_active[t] = keep && rx_pos[t] >= 0;
        rx_count[t] = 0;
        rx_marker[t] = marker;
        rx_start[t] = cycles;
      end
      if (rx_active[t]) begin
        rx_word[t][10*rx_count[t]+:10] = line[10*k+:10];
        rx_count[t]++;
        if (rx_count[t] == 544) begin
          rx_queue[t].push_back(rx_word[t]);
          rx_marker_queue[t].push_back(rx_marker[t]);
          rx_pos_queue[t].push_back(rx_pos[t]);
          rx_cycle_queue[t].push_back(rx_start[t]);
          rx_active[t] = 0;
        end
      end
    end
  endfunction

  function automatic void drop_received(input int t);
    void'(rx_queue[t].pop_front());
    void'(rx_marker_queue[t].pop_front());
    void'(rx_pos_queue[t].pop_front());
    void'(rx_cycle_queue[t].pop_front());
  endfunction

  function automatic void drop_decoded();
    void'(dec_queue.pop_front());
    void'(dec_marker_queue.pop_front());
    void'(dec_poison_queue.pop_front());
    void'(dec_byp_queue.pop_front());
    void'(dec_pos_queue.pop_front());
    void'(dec_cycle_queue.pop_front());
    void'(dec_ordinal_queue.pop_front());
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cfg_bypass != last_bypass) begin
      $display("observer %0d: bypass %0d at decoder cycle %0d, codeword %0d next", id, cfg_bypass, cycles, seq);
      switch_armed = 1;
      switch_active = 0;
    end
    last_bypass = cfg_bypass;

    // Hand the switch marker codeword to the model, which finds it on the line by its content
    if (rst_n && bd_fsyn_raw_valid && (switch_armed || switch_active)) begin
      for (int k = 0; k < SYMS; k++) begin
        if (switch_armed && bd_fsyn_raw_cw_start && bd_fsyn_raw_cw_marker && k == int'(bd_fsyn_raw_cw_off)) begin
          switch_armed = 0;
          switch_active = 1;
          switch_count = 0;
        end
        if (switch_active) begin
          switch_word[10*switch_count+:10] = bd_fsyn_raw_sym[10*k+:10];
          switch_count++;
          if (switch_count == 544) begin
            switch_active = 0;
            $display("observer %0d: switch marker codeword reached the decoder input at decoder cycle %0d, model codeword %0d",
                     id, cycles, bd_model_switch_marker(1 - id, switch_word));
          end
        end
      end
    end

    // A test that breaks the line on purpose can make the streams slip, so pairing starts again after it
    if (obs_quiet[id]) holdoff = 200;
    if (holdoff > 0 && rst_n) begin
      holdoff--;
      if (holdoff == 0) $display("observer %0d: pairing restarts at decoder cycle %0d", id, cycles);
      obs_partial[id] += rx_queue[0].size() + rx_queue[1].size() + dec_queue.size();
      clear_pairing();
    end
    if (!rst_n) begin
      clear_pairing();
      rx_pos = '{-1, -1};
      dec_pos = -1;
    end else begin
      // Keep each tap while its mode can reach the decoder output
      collect(0, bd_fsyn_dly_valid, bd_fsyn_dly_cw_start, bd_fsyn_dly_cw_off, bd_fsyn_dly_cw_marker, bd_fsyn_dly_sym,
              !cfg_bypass || !last_dec_byp);
      collect(1, bd_fsyn_raw_valid, bd_fsyn_raw_cw_start, bd_fsyn_raw_cw_off, bd_fsyn_raw_cw_marker, bd_fsyn_raw_sym,
              cfg_bypass || last_dec_byp);

      // Collect decoded beats
      if (bd_fcor_beat_valid) begin
        if (bd_fcor_beat_first) begin
          if (dec_active) obs_partial[id]++;
          dec_pos = bd_fcor_beat_reseed ? 0 : dec_pos < 0 ? -1 : dec_pos + 1;
          dec_active = dec_pos >= 0;
          dec_marker = bd_fcor_beat_reseed;
          dec_beat = bd_fcor_beat_reseed ? 1 : 0;
          dec_poison = 0;
          dec_word = '0;
          dec_byp = bd_fcor_beat_byp;
          dec_start = cycles;
          last_dec_byp = bd_fcor_beat_byp;
          if (bd_fcor_beat_byp) byp_started++;
          dec_ordinal = byp_started;
        end
        if (dec_active) begin
          dec_word[1028*dec_beat+:1028] = bd_fcor_beat;
          dec_poison |= bd_fcor_beat_poison;
          dec_beat++;
          if (dec_beat == 5) begin
            dec_queue.push_back(dec_word);
            dec_marker_queue.push_back(dec_marker);
            dec_poison_queue.push_back(dec_poison);
            dec_byp_queue.push_back(dec_byp);
            dec_pos_queue.push_back(dec_pos);
            dec_cycle_queue.push_back(dec_start);
            dec_ordinal_queue.push_back(dec_ordinal);
            dec_active = 0;
          end
        end
      end

      // A verdict trails the first beat of its codeword, so it belongs to the latest bypass codeword started
      if (bd_fcor_byp_valid) begin
        if (byp_started > verdict_last) begin
          verdicts[byp_started] = bd_fcor_byp_bad;
          verdict_last = byp_started;
        end else begin
          obs_partial[id]++;
        end
      end

      // Pair each decoded codeword with the latest received one of its mode that started no later, at the same place
      // after the marker codeword. A decoded codeword trails its received copy by less than one marker period, so no
      // other codeword can fit that rule, even where the line repeats itself every marker period.
      while (dec_queue.size() > 0) begin
        automatic int t = dec_byp_queue[0] ? 1 : 0;
        automatic int partner = -1;
        automatic bit bad;
        automatic int flags;
        automatic int lag;

        // Wait for the verdict of a bypass codeword
        if (dec_byp_queue[0] && !verdicts.exists(dec_ordinal_queue[0])) begin
          if (cycles - dec_cycle_queue[0] < VERDICT_WAIT) break;
          obs_unpaired[id]++;
          drop_decoded();
          continue;
        end

        for (int i = 0; i < rx_queue[t].size(); i++)
          if (rx_pos_queue[t][i] == dec_pos_queue[0] && rx_marker_queue[t][i] == dec_marker_queue[0] &&
              rx_cycle_queue[t][i] <= dec_cycle_queue[0])
            partner = i;
        if (partner < 0) begin
          obs_unpaired[id]++;
          if (dec_byp_queue[0]) verdicts.delete(dec_ordinal_queue[0]);
          drop_decoded();
          continue;
        end

        // Received codewords that the decoder skipped in the same mode count as unpaired
        if (dec_byp_queue[0] == paired_byp) obs_unpaired[id] += partner;
        repeat (partner) drop_received(t);
        lag = dec_cycle_queue[0] - rx_cycle_queue[t][0];
        if (lag > lag_max[t]) begin
          lag_max[t] = lag;
          $display("observer %0d: decoded codeword %0d cycles after its %s copy starts, the longest so far", id, lag,
                   t == 1 ? "raw" : "buffered");
        end
        bad = dec_poison_queue[0];
        if (dec_byp_queue[0]) begin
          automatic int key;
          bad = verdicts[dec_ordinal_queue[0]];
          while (verdicts.first(key) && key <= dec_ordinal_queue[0]) verdicts.delete(key);
        end
        flags = int'(bad) | (int'(dec_byp_queue[0]) << 1) | (cycles << 4);
        bd_obs_send(id, seq, flags, dec_marker_queue[0] ? 1028 : 0, rx_queue[t][0], dec_queue[0]);
        obs_sent[id]++;
        seq++;
        paired_byp = dec_byp_queue[0];
        drop_received(t);
        drop_decoded();
      end

      // Forget received codewords that no decoded one can claim any more
      for (int t = 0; t < 2; t++)
        while (rx_queue[t].size() > 0 && cycles - rx_cycle_queue[t][0] > AGE_LIMIT) drop_received(t);
    end
  end
endmodule
