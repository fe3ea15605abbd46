// Top-level testbench classes
`timescale 1ps / 1fs

package bd_top_pkg;

`include "bd_defs.vh"
`include "bd_regs.vh"

  // Transaction-level model
  import "DPI-C" function void bd_model_init(input int seed);
  import "DPI-C" function void bd_model_clocks(
    input int dir,
    input longint tx_period,
    input longint rx_period
  );
  import "DPI-C" function void bd_model_lane_delay(
    input int dir,
    input int lane,
    input int bits
  );
  import "DPI-C" function void bd_model_damage(
    input int dir,
    input int mode,
    input int min,
    input int max,
    input int every,
    input int lane
  );
  import "DPI-C" function void bd_model_damage_next(
    input int dir,
    input int mode,
    input int min,
    input int max,
    input int codewords
  );
  import "DPI-C" function void bd_model_lookahead(
    input int dir,
    input int calls
  );
  import "DPI-C" function void bd_model_spoil_markers(
    input int dir,
    input int period
  );
  import "DPI-C" function void bd_model_fault_word(
    input int dir,
    input int mode,
    input int count,
    input int every
  );
  import "DPI-C" function void bd_model_stuck(
    input int dir,
    input int codewords
  );
  import "DPI-C" function void bd_model_bypass(
    input int dir,
    input int on
  );
  import "DPI-C" function longint bd_model_switch_marker(
    input int dir,
    input bit [5439:0] word
  );
  import "DPI-C" function void bd_model_latency_reset(input int dir);
  import "DPI-C" function void bd_model_garble(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_tx_restart(input int dir);
  import "DPI-C" function void bd_model_step(
    input int dir,
    input longint now,
    input bit [999:0] tx,
    output bit [999:0] rx
  );
  import "DPI-C" function void bd_model_tx_seg(
    input int dir,
    input int sop,
    input int eop,
    input int err,
    input int cls,
    input int nbytes,
    input bit [127:0] data,
    input longint now
  );
  import "DPI-C" function void bd_model_rx_seg(
    input int dir,
    input int sop,
    input int eop,
    input int status,
    input int cls,
    input int nbytes,
    input bit [127:0] data,
    input longint now,
    input int retry
  );
  import "DPI-C" function void bd_model_rx_abort(input int dir);
  import "DPI-C" function void bd_model_rx_stamp(
    input int dir,
    input longint stamp,
    input int high,
    input longint now
  );
  import "DPI-C" function void bd_model_tx_stamp(
    input int dir,
    input int tag,
    input longint stamp,
    input int high
  );

  // Time counter of each port, for exact stamp checks
  import "DPI-C" function void bd_model_time(
    input int port,
    input longint now,
    input longint low,
    input int high
  );
  import "DPI-C" function void bd_model_time_event(
    input int port,
    input longint now,
    input int load,
    input int old_incr,
    input int new_incr
  );
  import "DPI-C" function void bd_model_time_check(input int on);
  import "DPI-C" function int bd_model_pcap_write(
    input int dir,
    input string path
  );
  import "DPI-C" function void bd_model_pcap_close();
  import "DPI-C" function longint bd_model_stat(
    input int dir,
    input int which
  );
  import "DPI-C" function longint bd_model_missing(input int dir);
  import "DPI-C" function int bd_pcap_load(input string path);
  import "DPI-C" function int bd_pcap_len(input int index);
  import "DPI-C" function int bd_pcap_byte(
    input int index,
    input int offset
  );

  // Reed-Solomon reference link
  import "DPI-C" function int bd_obs_open(input int port);
  import "DPI-C" function void bd_obs_send(
    input int observer,
    input int seq,
    input int flags,
    input int first_bit,
    input bit [5439:0] received,
    input bit [5139:0] decoded
  );
  import "DPI-C" function int bd_obs_finish(
    input int timeout_s,
    output int checked,
    output int sent
  );

  // Retry, credit, rate and stamp pairing in the model
  import "DPI-C" function void bd_model_retry(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_rx_reset(input int dir);
  import "DPI-C" function void bd_model_rx_retry(
    input int dir,
    input int on
  );
  import "DPI-C" function void bd_model_uncorr(
    input int dir,
    input longint now
  );
  import "DPI-C" function void bd_model_rate(
    input int dir,
    input int markers
  );
  import "DPI-C" function void bd_model_rx_stamp_replay(
    input int dir,
    input int replay
  );
  import "DPI-C" function void bd_model_tx_stamp_copy(
    input int dir,
    input int tag,
    input int replay,
    input longint stamp
  );

  // Model statistics by index
  localparam int STAT_CLIENT_FRAMES = 0;
  localparam int STAT_LINE_FRAMES = 1;
  localparam int STAT_TX_ERRORS = 2;
  localparam int STAT_RX_ERRORS = 3;
  localparam int STAT_RX_OK = 4;
  localparam int STAT_RX_BAD_STATUS = 5;
  localparam int STAT_RX_LOST = 6;
  localparam int STAT_UNDELIVERED = 7;
  localparam int STAT_CW_TOTAL = 8;
  localparam int STAT_CW_CORRECTED = 9;
  localparam int STAT_CW_UNCORR = 10;
  localparam int STAT_SYM_CORRECTED = 11;
  localparam int STAT_LAT_MAX = 12;
  localparam int STAT_LAT_SPREAD = 13;
  localparam int STAT_TX_LAT_MAX = 14;
  localparam int STAT_TX_LAT_MIN = 15;
  localparam int STAT_TX_LAT_COUNT = 16;
  localparam int STAT_LAT_COUNT = 17;
  localparam int STAT_SYNCED = 18;
  localparam int STAT_MISCORRECT = 19;
  localparam int STAT_LANE_SYM = 20;
  localparam int STAT_LAT_BUCKET = 30;
  localparam int STAT_TX_INJ_CW = 40;
  localparam int STAT_TX_INJ_SYM = 41;
  localparam int STAT_TX_INJ_MAX = 48;
  localparam int STAT_TX_INJ_AT_MAX = 49;
  localparam int STAT_FCS_FRAMES = 42;
  localparam int STAT_STAMP_RX_COUNT = 43;
  localparam int STAT_STAMP_RX_SPREAD = 44;
  localparam int STAT_STAMP_TX_COUNT = 45;
  localparam int STAT_STAMP_TX_SPREAD = 46;
  localparam int STAT_GARBLED = 47;
  localparam int STAT_TIME_TX_COUNT = 200;
  localparam int STAT_TIME_TX_BAD = 201;
  localparam int STAT_TIME_TX_NEAR = 202;
  localparam int STAT_TIME_RX_COUNT = 203;
  localparam int STAT_TIME_RX_BAD = 204;
  localparam int STAT_TIME_RX_EARLY = 205;
  localparam int STAT_TIME_RX_NEAR = 206;
  localparam int STAT_TIME_RX_STRADDLE = 207;
  localparam int STAT_TIME_RX_STRADDLE_BAD = 208;
  localparam int STAT_TIME_K_MIN = 209;
  localparam int STAT_TIME_K_MAX = 210;
  localparam int STAT_TIME_RX_LOAD = 211;
  localparam int STAT_TIME_RX_LOAD_BAD = 212;
  localparam int STAT_TIME_UNMAPPED = 213;
  localparam int STAT_TIME_EVENTS = 214;
  localparam int STAT_TIME_RX_LOAD_STEP = 215;

  // Channel damage modes
  localparam int DMG_RANDOM = 0;
  localparam int DMG_BURST = 1;
  localparam int DMG_PARITY = 2;
  localparam int DMG_LANE = 3;
  localparam int DMG_VALID = 4;
  localparam int DMG_FIRST_BEAT = 5;

  // Observer tallies, one per port
  int unsigned obs_sent[2] = '{0, 0};
  int unsigned obs_unpaired[2] = '{0, 0};
  int unsigned obs_partial[2] = '{0, 0};
  bit obs_quiet[2] = '{0, 0};

  function automatic longint now_fs();
    return longint'($realtime * 1000.0);
  endfunction

  class bd_top_frame;
    byte unsigned bytes[];
    int cls;
    bit err;
    bit ts_req;
    int tag;
  endclass

  // Client TX driver
  class bd_top_driver;
    virtual bd_top_if vif;
    int dir;
    bd_top_frame frames[$];
    int head;
    int offset;
    int next_head;
    int next_offset;
    int idle_percent;
    bit obey_credit;
    longint beats;
    longint bytes;
    longint mac_bytes;
    longint eop_mac_bytes;
    longint eop_fs;
    longint frames_sent;
    int ready_in_reset;
    bit in_frame;
    bit clocked;
    bit paused;

    function new(virtual bd_top_if vif, int dir);
      this.vif = vif;
      this.dir = dir;
    endfunction

    function void add(bd_top_frame f);
      frames.push_back(f);
    endfunction

    function int pending();
      return frames.size() - head;
    endfunction

    // Queue frames from a pcap file, rotating the class
    function int add_pcap(string path, int copies, int class_mask);
      int count = bd_pcap_load(path);
      int added = 0;
      for (int c = 0; c < copies; c++) begin
        for (int i = 0; i < count; i++) begin
          bd_top_frame f = new();
          f.bytes = new[bd_pcap_len(i)];
          foreach (f.bytes[k]) f.bytes[k] = 8'(bd_pcap_byte(i, k));
          f.cls = (added % 8) & class_mask;
          frames.push_back(f);
          added++;
        end
      end
      return count;
    endfunction

    // Form the next beat from the frame queue without consuming it
    function void build(output logic [1023:0] data, output logic [7:0] sop, output logic [7:0] eop,
                        output logic [7:0] err, output logic [31:0] empty, output logic [23:0] cls,
                        output logic [7:0] ts_req, output logic [127:0] ts_tag, output bit any);
      int h = head;
      int o = offset;
      int sops = 0;
      int eops = 0;
      data = '0;
      sop = '0;
      eop = '0;
      err = '0;
      empty = '0;
      cls = '0;
      ts_req = '0;
      ts_tag = '0;
      any = 0;
      for (int s = 0; s < 8; s++) begin
        bd_top_frame f;
        int n;
        if (h >= frames.size()) break;
        f = frames[h];
        if (o == 0) begin
          if (sops == 2) break;
          if (obey_credit && !vif.tx_credit_ok[f.cls]) break;
          sops++;
          sop[s] = 1'b1;
          cls[3*s+:3] = 3'(f.cls);
          ts_req[s] = f.ts_req;
          ts_tag[16*s+:16] = 16'(f.tag);
        end
        n = f.bytes.size() - o;
        if (n > 16) n = 16;
        for (int k = 0; k < n; k++) data[128*s+8*k+:8] = f.bytes[o+k];
        any = 1;
        o += n;
        if (o == f.bytes.size()) begin
          eop[s] = 1'b1;
          err[s] = f.err;
          empty[4*s+:4] = 4'(16 - n);
          eops++;
          h++;
          o = 0;
          if (eops == 2) break;
        end
      end
      next_head = h;
      next_offset = o;
    endfunction

    // Report an accepted beat to the model
    function void accepted();
      for (int s = 0; s < 8; s++) begin
        int n;
        if (vif.tx_sop[s]) in_frame = 1;
        if (!in_frame) continue;
        n = vif.tx_eop[s] ? 16 - int'(vif.tx_empty[4*s+:4]) : 16;
        bd_model_tx_seg(dir, int'(vif.tx_sop[s]), int'(vif.tx_eop[s]), int'(vif.tx_err[s]),
                        int'(vif.tx_class[3*s+:3]), n, vif.tx_data[128*s+:128], now_fs());
        bytes += n;
        mac_bytes += n;
        if (vif.tx_eop[s]) begin
          in_frame = 0;
          frames_sent++;
          mac_bytes += (n < 60 && vif.tx_sop[s] ? 60 - n : 0) + 4 + 20;
          eop_mac_bytes = mac_bytes;
          eop_fs = now_fs();
        end
      end
      beats++;
    endfunction

    task run();
      logic [1023:0] data;
      logic [7:0] sop, eop, err, ts_req;
      logic [31:0] empty;
      logic [23:0] cls;
      logic [127:0] ts_tag;
      bit any;
      vif.tx_valid <= 1'b0;
      forever begin
        @(posedge vif.clk);

        // Leave the bus to another driver
        if (paused) continue;
        if (!vif.rst_n) begin
          // Skip the first edge, because simulated flops hold their random start value until the first clock edge
          if (vif.tx_ready && clocked) ready_in_reset++;
          clocked = 1;

          // Drop the frame in progress, because the port forgets it in reset
          if (offset != 0) begin
            head++;
            offset = 0;
          end
          in_frame = 0;
          vif.tx_valid <= 1'b0;
          continue;
        end
        if (vif.tx_valid && vif.tx_ready) begin
          accepted();
          head = next_head;
          offset = next_offset;
        end else if (vif.tx_valid) begin
          continue;
        end
        build(data, sop, eop, err, empty, cls, ts_req, ts_tag, any);
        if (any && idle_percent > 0 && offset == 0 && $urandom_range(99) < idle_percent) any = 0;
        vif.tx_valid <= any;
        vif.tx_data <= data;
        vif.tx_sop <= sop;
        vif.tx_eop <= eop;
        vif.tx_err <= err;
        vif.tx_empty <= empty;
        vif.tx_class <= cls;
        vif.tx_ts_req <= ts_req;
        vif.tx_ts_tag <= ts_tag;
      end
    endtask
  endclass

  // Client RX monitor
  class bd_top_monitor;
    virtual bd_top_if vif;
    int dir;
    bit in_frame;
    bit retry;
    longint frames;
    longint bytes;
    longint mac_bytes;
    longint eop_mac_bytes;
    longint eop_fs;
    longint fcs_pairs;
    int rule_errors;
    longint stamps;
    longint end_marks;
    longint first_beats;
    bit first_is_mark;
    bit seen_reset;

    function new(virtual bd_top_if vif, int dir);
      this.vif = vif;
      this.dir = dir;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (in_frame) bd_model_rx_abort(dir);
          in_frame = 0;
          seen_reset = 1;
          continue;
        end
        if (vif.txts_valid) begin
          bd_model_tx_stamp(1 - dir, int'(vif.txts_tag), longint'(vif.txts_time[63:0]), int'(vif.txts_time[79:64]));
          bd_model_tx_stamp_copy(1 - dir, int'(vif.txts_tag), int'(vif.txts_replay), longint'(vif.txts_time[63:0]));
        end

        // Note whether the first RX beat after a reset is the end mark alone
        if (vif.rx_valid && seen_reset) begin
          seen_reset = 0;
          first_beats++;
          first_is_mark = vif.rx_eop == 8'h01 && vif.rx_sop == 8'h00 && vif.rx_status[2:0] == BD_ST_ERROR;
          if (first_is_mark) end_marks++;
        end
        if (vif.rx_valid) sample();
      end
    endtask

    function void sample();
      int sops = 0;
      int eops = 0;
      int fcs_ends = 0;
      int stamp_index = 0;
      for (int s = 0; s < 8; s++) begin
        int n;
        int status = int'(vif.rx_status[3*s+:3]);
        sops += int'(vif.rx_sop[s]);
        if (vif.rx_sop[s]) begin
          in_frame = 1;
          if (stamp_index < 2 && vif.rx_ts_valid[stamp_index] && int'(vif.rx_ts_seg[3*stamp_index+:3]) == s) begin
            bd_model_rx_stamp(dir, longint'(vif.rx_ts_time[80*stamp_index+:64]),
                              int'(vif.rx_ts_time[80*stamp_index+64+:16]), now_fs());
            bd_model_rx_stamp_replay(dir, int'(vif.rx_ts_replay[2*stamp_index+:2]));
            stamps++;
            stamp_index++;
          end
        end
        if (!in_frame) continue;
        n = vif.rx_eop[s] ? 16 - int'(vif.rx_empty[4*s+:4]) : 16;
        bd_model_rx_seg(dir, int'(vif.rx_sop[s]), int'(vif.rx_eop[s]), status, int'(vif.rx_class[3*s+:3]), n,
                        vif.rx_data[128*s+:128], now_fs(), int'(retry));
        bytes += n;
        mac_bytes += n;
        if (vif.rx_eop[s]) begin
          in_frame = 0;
          eops++;
          frames++;
          mac_bytes += 20;
          eop_mac_bytes = mac_bytes;
          eop_fs = now_fs();
          if (status == int'(BD_ST_FCS)) fcs_ends++;
        end
      end
      if (fcs_ends >= 2) fcs_pairs++;
      if (sops > 2 || eops > 2) rule_errors++;
    endfunction
  endclass

  // Time counter of one port, kept from its reset and APB bus as the specification defines it
  class bd_top_time;
    virtual bd_top_if vif;
    int port;
    logic [79:0] now;
    logic [31:0] incr;
    logic [79:0] load_value;
    logic [79:0] snapshot;
    bit [1:0] sync;
    bit setup;
    int writes;
    int loads;

    function new(virtual bd_top_if vif, int port);
      this.vif = vif;
      this.port = port;
      clear();
    endfunction

    function void clear();
      now = '0;
      incr = BD_REG_TIME_INCR_RESET;
      load_value = '0;
      setup = 0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    // Bytes whose strobe is low keep their value
    function logic [31:0] merge(input logic [31:0] old_value);
      logic [31:0] value = old_value;
      for (int b = 0; b < 4; b++) if (vif.pstrb[b]) value[8*b+:8] = vif.pwdata[8*b+:8];
      return value;
    endfunction

    // One edge: report the value of the cycle that it ends, then take that cycle's transfer
    function void step();
      bit in_reset;
      bit sample;
      logic [79:0] next;
      logic [31:0] next_incr;
      bd_model_time(port, now_fs(), longint'(now[63:0]), int'(now[79:64]));

      // Follow the two-stage reset synchronizer, released on the second edge after the input rises
      if (!vif.rst_n) begin
        sync = 2'b00;
        clear();
        return;
      end
      in_reset = !sync[1];
      sync = {sync[0], 1'b1};
      if (in_reset) begin
        clear();
        setup = vif.psel && !vif.penable;
        return;
      end

      // The first access cycle is the sample cycle
      sample = vif.psel && vif.penable && setup;
      setup = vif.psel && !vif.penable;
      next = now + 80'(incr);
      next_incr = incr;
      if (sample && vif.pwrite) begin
        case (vif.paddr)
          BD_REG_TIME_INCR: begin
            next_incr = merge(incr);
            bd_model_time_event(port, now_fs(), 0, int'(incr), int'(next_incr));
            writes++;
          end
          BD_REG_TIME_LOAD0: load_value[31:0] = merge(load_value[31:0]);
          BD_REG_TIME_LOAD1: load_value[63:32] = merge(load_value[63:32]);
          BD_REG_TIME_LOAD2: load_value[79:64] = 16'(merge(32'(load_value[79:64])));
          BD_REG_TIME_CMD:
          if (vif.pstrb[0] && vif.pwdata[BD_TIME_CMD_LOAD_LSB]) begin
            next = load_value;
            bd_model_time_event(port, now_fs(), 1, int'(incr), int'(incr));
            loads++;
          end
          default: ;
        endcase
      end
      if (sample && !vif.pwrite && vif.paddr == BD_REG_TIME_NOW0) snapshot = now;
      now = next;
      incr = next_incr;
    endfunction
  endclass

  // APB master
  class bd_top_apb;
    virtual bd_top_if vif;
    int errors;

    function new(virtual bd_top_if vif);
      this.vif = vif;
    endfunction

    task access(input bit write, input logic [11:0] addr, input logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr);
      int wait_cycles = 0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= 4'hF;
      vif.pprot <= 3'd0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
      end while (!vif.pready && wait_cycles < 2000);
      rdata = vif.prdata;
      slverr = vif.pslverr;
      if (!vif.pready) begin
        $display("apb: no PREADY at address %03h", addr);
        errors++;
      end
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data);
      logic [31:0] unused;
      bit slverr;
      access(1'b1, addr, data, unused, slverr);
      if (slverr) begin
        $display("apb: PSLVERR on write to %03h", addr);
        errors++;
      end
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data);
      bit slverr;
      access(1'b0, addr, 32'd0, data, slverr);
      if (slverr) begin
        $display("apb: PSLVERR on read of %03h", addr);
        errors++;
      end
    endtask
  endclass

`include "bd_top_regs.svh"
`include "bd_top_credit.svh"

endpackage
