// Credit flow control reference model

package cbf_ref_pkg;

  localparam int CLASSES = 8;
  localparam int MAX_UNITS = 36;
  localparam int UNIT_BYTES = 256;
  localparam int MIN_CLIENT = 60;
  localparam int FCS_BYTES = 4;
  localparam int WORD_BYTES = 8;
  localparam int STATUS_RETRY = 4;
  localparam int GATED = -(1 << 20);

  // Units of a frame as it is seen on the line
  function automatic int line_units(int line_bytes);
    return (line_bytes + UNIT_BYTES - 1) / UNIT_BYTES;
  endfunction

  // Units of a frame of client bytes after padding and FCS
  function automatic int client_units(int client_bytes);
    return line_units(((client_bytes < MIN_CLIENT) ? MIN_CLIENT : client_bytes) + FCS_BYTES);
  endfunction

  // Units the receiver counts for a frame sent by the client. A bad frame ends
  // with an ERROR word, which carries none of the last L mod 8 bytes, and no
  // frame costs more than the maximum.
  function automatic int sent_units(int client_bytes, bit bad);
    int line_bytes;
    line_bytes = ((client_bytes < MIN_CLIENT) ? MIN_CLIENT : client_bytes) + FCS_BYTES;
    if (bad) line_bytes -= line_bytes % WORD_BYTES;
    return (line_units(line_bytes) > MAX_UNITS) ? MAX_UNITS : line_units(line_bytes);
  endfunction

  // Signed distance of two counts mod 2^16
  function automatic int diff16(bit [15:0] a, bit [15:0] b);
    bit [15:0] d;
    d = a - b;
    return int'($signed(d));
  endfunction

  class cbf_ref;
    bit credit_en;
    int tx_buf[CLASSES];
    int rx_buf[CLASSES];

    // Sender side
    bit session_up;
    int session;
    bit [15:0] charged[CLASSES];
    bit [15:0] released[CLASSES];
    bit opened[CLASSES];

    // Receiver side
    bit [15:0] delivered[CLASSES];
    bit [15:0] rel[CLASSES];
    bit mark_seen;
    bit drained_seen[CLASSES];
    bit over[CLASSES];

    function new();
      core_reset();
    endfunction

    // Core reset: every count is lost and the hold starts
    function void core_reset();
      session_up = 0;
      session++;
      mark_seen = 0;
      for (int c = 0; c < CLASSES; c++) begin
        charged[c] = 0;
        released[c] = 0;
        opened[c] = 0;
        delivered[c] = 0;
        rel[c] = 0;
        drained_seen[c] = 0;
        over[c] = 0;
      end
    endfunction

    // Credit held by a class, or GATED before its first count
    function int held(int c);
      if (!opened[c]) return GATED;
      return tx_buf[c] - diff16(charged[c], released[c]);
    endfunction

    // Sender's INIT_ACK: charges restart and every class waits for a count
    function void init_done();
      session++;
      for (int c = 0; c < CLASSES; c++) begin
        charged[c] = 0;
        opened[c] = 0;
      end
    endfunction

    // Credit half of an ACK_CREDIT, taken only while the session is up
    function void credit_msg(int c, bit [15:0] count);
      if (!session_up) return;
      released[c] = count;
      opened[c] = 1;
    endfunction

    // Charge the maximum at a start, with credit on or off, and return the
    // session it belongs to
    function int start(int c);
      charged[c] += MAX_UNITS;
      return session;
    endfunction

    // Refund the unused part at the end of a frame of this session
    function void finish(int c, int sess, int units);
      if (sess == session) charged[c] -= 16'(MAX_UNITS - units);
    endfunction

    function int occupancy(int c);
      return diff16(delivered[c], rel[c]);
    endfunction

    // Return 1 when the class first exceeds its buffer
    function bit check_over(int c);
      bit now;
      bit edge_seen;
      now = occupancy(c) > rx_buf[c];
      edge_seen = now && !over[c];
      over[c] = now;
      return edge_seen;
    endfunction

    // Count a delivered frame unless it will be delivered again
    function bit frame_end(int c, int line_bytes, int status);
      if (status == STATUS_RETRY) return 0;
      delivered[c] += 16'(line_units(line_bytes));
      return check_over(c);
    endfunction

    // Release from the client, ignored until the class was seen drained
    function bit release_units(int c, int units);
      if (!drained_seen[c]) return 0;
      rel[c] += 16'(units);
      void'(check_over(c));
      return 1;
    endfunction

    // Receiver's INIT: the released count absorbs what was delivered
    function void rx_init();
      for (int c = 0; c < CLASSES; c++) begin
        rel[c] -= delivered[c];
        delivered[c] = 0;
      end
    endfunction

    function void reset_mark();
      mark_seen = 1;
    endfunction

    function void drained(bit [CLASSES-1:0] value);
      if (!mark_seen) return;
      for (int c = 0; c < CLASSES; c++) if (value[c]) drained_seen[c] = 1;
    endfunction

    function bit hold();
      for (int c = 0; c < CLASSES; c++) if (!drained_seen[c]) return 1;
      return 0;
    endfunction
  endclass

endpackage
