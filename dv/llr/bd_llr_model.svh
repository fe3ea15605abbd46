// Retry reference model

localparam int LM_SEQ_MASK = 12'hFFF;
localparam int LM_HALF = 2048;
localparam int LM_WINDOW = 2047;
localparam int LM_BUF_BEATS = 1024;

localparam int LM_ST_OK = 0;
localparam int LM_ST_FCS = 1;
localparam int LM_ST_LENGTH = 2;
localparam int LM_ST_POISON = 3;
localparam int LM_ST_RETRY = 4;
localparam int LM_ST_ERROR = 5;

localparam int LM_KIND_ACK = 1;
localparam int LM_KIND_NACK = 2;
localparam int LM_KIND_INIT = 3;
localparam int LM_KIND_INIT_ACK = 4;

// (a - b) mod 4,096
function automatic int lm_diff(int a, int b);
  return (a - b) & LM_SEQ_MASK;
endfunction

// Loss-event number a is newer than b: 1 to 127 ahead, mod 256
function automatic bit lm_event_newer(int a, int b);
  int d = (a - b) & 8'hFF;
  return d >= 1 && d <= 127;
endfunction

// Message payload bits [55:8] as carried on the message ports
function automatic logic [47:0] lm_ack(int ack, int cls, int count);
  logic [47:0] m = '0;
  m[3:0] = 4'(LM_KIND_ACK);
  m[15:4] = 12'(ack);
  m[18:16] = 3'(cls);
  m[34:19] = 16'(count);
  return m;
endfunction

function automatic logic [47:0] lm_nack(int seq, int event_num);
  logic [47:0] m = '0;
  m[3:0] = 4'(LM_KIND_NACK);
  m[15:4] = 12'(seq);
  m[23:16] = 8'(event_num);
  return m;
endfunction

function automatic logic [47:0] lm_init(int kind, int epoch);
  logic [47:0] m = '0;
  m[3:0] = 4'(kind);
  m[11:4] = 8'(epoch);
  return m;
endfunction

// Receiver rules: sequence check, end status and loss events
class lm_receiver;
  int expected;
  bit accepting;
  bit dropping;
  bit outstanding;
  int event_num;
  int frames;
  int dups;
  int futures;

  function void init();
    expected = 0;
    accepting = 0;
    dropping = 0;
    outstanding = 0;
    event_num = 0;
  endfunction

  // Classify a START: 0 accept, 1 future, 2 duplicate
  function int classify(int seq);
    int d = lm_diff(seq, expected);
    if (d == 0) return 0;
    if (d < LM_HALF) return 1;
    return 2;
  endfunction

  // Take a START; returns the class and whether a NACK becomes due
  function int start(int seq, output bit nack_due, output bit ack_due);
    int kind = classify(seq);
    nack_due = 0;
    ack_due = 0;
    accepting = (kind == 0);
    dropping = (kind != 0);
    if (kind == 1) begin
      futures++;
      if (!outstanding) begin
        nack_due = 1;
        outstanding = 1;
      end
    end
    if (kind == 2) begin
      dups++;
      ack_due = 1;
    end
    return kind;
  endfunction

  // Take the end of an accepted frame; returns the delivered status
  function int finish(int line_status, output bit nack_due, output bit advanced);
    int status;
    nack_due = 0;
    advanced = 0;
    accepting = 0;
    case (line_status)
      LM_ST_OK, LM_ST_ERROR: begin
        status = line_status;
        advanced = 1;
        expected = (expected + 1) & LM_SEQ_MASK;
        outstanding = 0;
        frames++;
      end
      LM_ST_RETRY: status = LM_ST_RETRY;
      default: begin
        status = LM_ST_RETRY;
        if (!outstanding) begin
          nack_due = 1;
          outstanding = 1;
        end
      end
    endcase
    return status;
  endfunction

  // Give the next loss-event number
  function int next_event();
    event_num = (event_num + 1) & 8'hFF;
    return event_num;
  endfunction
endclass

localparam int LM_NACK_IGNORED = -1;
localparam int LM_NACK_NOTHING = -2;

// Sender rules on absolute frame numbers within one session
class lm_sender;
  int acked;
  int next_new;
  int last_event;
  bit last_known;

  function void init();
    acked = 0;
    next_new = 0;
    last_event = 0;
    last_known = 0;
  endfunction

  // ACK a is taken only between A and N; returns the new A or -1
  function int take_ack(int ack);
    int d = lm_diff(ack, acked);
    if (d == 0 || d > next_new - acked) return -1;
    acked = acked + d;
    return acked;
  endfunction

  // NACK(e, n) passes when n is newer than the last number taken, or none was taken this
  // session, and A <= e <= N
  function bit nack_passes(int seq, int event_num);
    if (last_known && !lm_event_newer(event_num, last_event)) return 0;
    return lm_diff(seq, acked) <= next_new - acked;
  endfunction

  // Take a NACK that passes: record n and return the replay target, or LM_NACK_NOTHING for e = N.
  // Returns LM_NACK_IGNORED for a NACK that does not pass.
  function int take_nack(int seq, int event_num);
    int d = lm_diff(seq, acked);
    if (!nack_passes(seq, event_num)) return LM_NACK_IGNORED;
    last_event = event_num;
    last_known = 1;
    if (d == next_new - acked) return LM_NACK_NOTHING;
    return acked + d;
  endfunction

  // Of the NACKs of one cycle, the index of the newest that passes, the lowest on a tie, or -1
  function int pick_nack(logic [47:0] msgs[$]);
    int pick = -1;
    foreach (msgs[i]) begin
      if (!nack_passes(int'(msgs[i][15:4]), int'(msgs[i][23:16]))) continue;
      if (pick < 0 || lm_event_newer(int'(msgs[i][23:16]), int'(msgs[pick][23:16]))) pick = i;
    end
    return pick;
  endfunction
endclass
