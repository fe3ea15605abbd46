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
    input wire                 bd_fcor_byp_valid,
    input wire                 bd_fcor_byp_bad
);
  import bd_top_pkg::*;

  int id = 0;
  int seq = 0;
  bit [5439:0] rx_word;
  int rx_count;
  bit rx_active = 0;
  bit rx_marker;
  bit [5439:0] rx_queue[$];
  bit rx_marker_queue[$];
  bit [5139:0] dec_word;
  int dec_beat;
  bit dec_active = 0;
  bit dec_marker;
  bit dec_poison;
  bit [5139:0] dec_queue[$];
  bit dec_marker_queue[$];
  bit dec_poison_queue[$];
  bit verdict_queue[$];
  bit last_bypass = 0;
  int holdoff = 0;
  bit sym_valid;
  bit sym_start;
  bit [6:0] sym_off;
  bit sym_marker;
  bit [SYMS*10-1:0] sym_line;
  int dec_started = 0;
  int verdicts_taken = 0;
  int cycles = 0;

  // Message symbols in which a decoded codeword differs from a received one
  function automatic int symbol_diff(input bit [5439:0] received, input bit [5139:0] decoded, input bit marker);
    int count = 0;
    for (int s = marker ? 103 : 0; s < 514; s++) if (received[10*s+:10] != decoded[10*s+:10]) count++;
    return count;
  endfunction

  // Port B's decoder reports as observer 1
  initial begin
    automatic string path = $sformatf("%m");
    id = 0;
    for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "port_b") id = 1;
  end

  always @(posedge clk) begin
    cycles++;
    if (cfg_bypass != last_bypass)
      $display("observer %0d: bypass %0d at decoder cycle %0d, codeword %0d next", id, cfg_bypass, cycles, seq);

    // A mode change takes effect at a later marker and drops beats, and a test that breaks the line on purpose
    // makes the two streams slip, so pairing starts again after either
    if (cfg_bypass != last_bypass || obs_quiet[id]) holdoff = 200;
    if (holdoff > 0 && rst_n) begin
      holdoff--;
      if (holdoff == 0) $display("observer %0d: pairing restarts at decoder cycle %0d", id, cycles);
      obs_partial[id] += rx_queue.size() + dec_queue.size();
      rx_active = 0;
      dec_active = 0;
      rx_queue.delete();
      rx_marker_queue.delete();
      dec_queue.delete();
      dec_marker_queue.delete();
      dec_poison_queue.delete();
      verdict_queue.delete();
      dec_started = 0;
      verdicts_taken = 0;
    end
    last_bypass = cfg_bypass;
    if (!rst_n) begin
      rx_active = 0;
      dec_active = 0;
      rx_queue.delete();
      rx_marker_queue.delete();
      dec_queue.delete();
      dec_marker_queue.delete();
      dec_poison_queue.delete();
      verdict_queue.delete();
      dec_started = 0;
      verdicts_taken = 0;
    end else begin
      // Collect received codewords from the buffer output, or in bypass from the raw tap that feeds it
      sym_valid = cfg_bypass ? bd_fsyn_raw_valid : bd_fsyn_dly_valid;
      sym_start = cfg_bypass ? bd_fsyn_raw_cw_start : bd_fsyn_dly_cw_start;
      sym_off = cfg_bypass ? bd_fsyn_raw_cw_off : bd_fsyn_dly_cw_off;
      sym_marker = cfg_bypass ? bd_fsyn_raw_cw_marker : bd_fsyn_dly_cw_marker;
      sym_line = cfg_bypass ? bd_fsyn_raw_sym : bd_fsyn_dly_sym;
      if (sym_valid) begin
        for (int k = 0; k < SYMS; k++) begin
          if (sym_start && k == int'(sym_off)) begin
            if (rx_active) obs_partial[id]++;
            rx_active = 1;
            rx_count = 0;
            rx_marker = sym_marker;
          end
          if (rx_active) begin
            rx_word[10*rx_count+:10] = sym_line[10*k+:10];
            rx_count++;
            if (rx_count == 544) begin
              rx_queue.push_back(rx_word);
              rx_marker_queue.push_back(rx_marker);
              rx_active = 0;
            end
          end
        end
      end else if (rx_active) begin
        rx_active = 0;
        obs_partial[id]++;
      end

      // Collect decoded beats
      if (bd_fcor_beat_valid) begin
        if (bd_fcor_beat_first) begin
          if (dec_active) obs_partial[id]++;
          dec_active = 1;
          dec_started++;
          dec_marker = bd_fcor_beat_reseed;
          dec_beat = bd_fcor_beat_reseed ? 1 : 0;
          dec_poison = 0;
          dec_word = '0;
        end
        if (dec_active) begin
          dec_word[1028*dec_beat+:1028] = bd_fcor_beat;
          dec_poison |= bd_fcor_beat_poison;
          dec_beat++;
          if (dec_beat == 5) begin
            dec_queue.push_back(dec_word);
            dec_marker_queue.push_back(dec_marker);
            dec_poison_queue.push_back(dec_poison);
            dec_active = 0;
          end
        end
      end
      // Drop a verdict that belongs to a codeword from before the restart, because a verdict trails its first beat
      if (bd_fcor_byp_valid) begin
        if (verdicts_taken < dec_started) begin
          verdict_queue.push_back(bd_fcor_byp_bad);
          verdicts_taken++;
        end else begin
          obs_partial[id]++;
        end
      end

      // Pair in codeword order and send without waiting
      while (rx_queue.size() > 0 && dec_queue.size() > 0 && (!cfg_bypass || verdict_queue.size() > 0)) begin
        automatic bit [5439:0] received;
        automatic bit rx_mk;
        automatic bit [5139:0] decoded;
        automatic bit dec_mk;
        automatic bit bad;
        automatic int flags;

        // Realign on marker codewords when one stream holds a codeword the other never had
        if (rx_marker_queue[0] != dec_marker_queue[0]) begin
          obs_unpaired[id]++;
          if (!rx_marker_queue[0]) begin
            void'(rx_queue.pop_front());
            void'(rx_marker_queue.pop_front());
          end else begin
            void'(dec_queue.pop_front());
            void'(dec_marker_queue.pop_front());
            void'(dec_poison_queue.pop_front());
            if (cfg_bypass) void'(verdict_queue.pop_front());
          end
          continue;
        end

        // Realign when the pair differs in far more symbols than a decoder can change, by finding the partner of
        // either front entry further down the other queue
        if (symbol_diff(rx_queue[0], dec_queue[0], dec_marker_queue[0]) > 100) begin
          automatic int skip_rx = -1;
          automatic int skip_dec = -1;
          for (int j = 1; j < rx_queue.size() && skip_rx < 0; j++)
            if (rx_marker_queue[j] == dec_marker_queue[0] && symbol_diff(rx_queue[j], dec_queue[0], dec_marker_queue[0]) <= 100)
              skip_rx = j;
          for (int j = 1; j < dec_queue.size() && skip_rx < 0 && skip_dec < 0; j++)
            if (dec_marker_queue[j] == rx_marker_queue[0] && symbol_diff(rx_queue[0], dec_queue[j], dec_marker_queue[j]) <= 100)
              skip_dec = j;
          if (skip_rx > 0) begin
            obs_unpaired[id] += skip_rx;
            repeat (skip_rx) begin
              void'(rx_queue.pop_front());
              void'(rx_marker_queue.pop_front());
            end
            continue;
          end
          if (skip_dec > 0) begin
            obs_unpaired[id] += skip_dec;
            repeat (skip_dec) begin
              void'(dec_queue.pop_front());
              void'(dec_marker_queue.pop_front());
              void'(dec_poison_queue.pop_front());
              if (cfg_bypass && verdict_queue.size() > 0) void'(verdict_queue.pop_front());
            end
            continue;
          end

          // Wait for more codewords before sending a pair that has no partner yet
          if (rx_queue.size() < 8 && dec_queue.size() < 8) break;
        end
        received = rx_queue.pop_front();
        rx_mk = rx_marker_queue.pop_front();
        decoded = dec_queue.pop_front();
        dec_mk = dec_marker_queue.pop_front();
        bad = dec_poison_queue.pop_front();
        if (cfg_bypass) bad = verdict_queue.pop_front();
        flags = int'(bad) | (int'(cfg_bypass) << 1) | (cycles << 4);
        bd_obs_send(id, seq, flags, dec_mk ? 1028 : 0, received, decoded);
        obs_sent[id]++;
        seq++;
      end
      if (!cfg_bypass) verdict_queue.delete();
      if (rx_queue.size() > 64) begin
        void'(rx_queue.pop_front());
        void'(rx_marker_queue.pop_front());
        obs_unpaired[id]++;
      end
    end
  end
endmodule
