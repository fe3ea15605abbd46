-- Retry and credit messages

const
  SEQ_MOD      : 4;   -- 2-bit sequence numbers
  WINDOW       : 2;   -- half the sequence space, the largest allowed
  CLASSES      : 1;
  BUFFER_UNITS : 2;   -- receive buffer of each class
  COUNT_MOD    : 4;   -- cumulative credit counts
  LEV_MOD      : 8;   -- loss-event numbers on the line
  LEV_HALF     : 4;   -- newer means 1 to LEV_HALF - 1 ahead
  AGE_MAX      : 7;   -- client frames handed over since a frame, seen by the checks only
  AB_DEPTH     : 1;   -- words in flight from sender to receiver
  BA_DEPTH     : 2;   -- words in flight on the corrected path back
  EARLY_DEPTH  : 1;   -- NACK copies in flight on the early path
  FAULTS       : 2;   -- channel faults, link drops and resets in one run

type
  seq_t   : 0..SEQ_MOD-1;
  class_t : 0..CLASSES-1;
  count_t : 0..COUNT_MOD-1;
  lev_t   : -LEV_HALF..LEV_MOD-1;  -- loss-event number less the sender's, not wrapped
  wire_t  : 0..LEV_MOD-1;
  age_t   : 0..AGE_MAX;
  epoch_t : 0..1;
  units_t : 0..BUFFER_UNITS;

  ab_kind_t : enum { AB_START, AB_TERM, AB_ABORT, AB_BAD_END, AB_INIT };
  ab_word_t : record
    kind  : ab_kind_t;
    seq   : seq_t;
    cls   : class_t;
    age   : age_t;
    epoch : epoch_t;
  end;

  ba_kind_t : enum { BA_ACK_CREDIT, BA_NACK, BA_INIT_ACK };
  ba_word_t : record
    kind   : ba_kind_t;
    seq    : seq_t;
    cls    : class_t;
    count  : count_t;
    lev    : lev_t;
    epoch  : epoch_t;
    behind : boolean;  -- sent after a NACK whose early copy is still in flight
  end;

  nack_t : record
    seq   : seq_t;
    lev   : lev_t;
    bogus : boolean;  -- fields damaged on the raw path, check still passed
  end;

  tx_link_t   : enum { TX_DOWN, TX_WAIT, TX_UP };
  rx_link_t   : enum { RX_DOWN, RX_HOLD, RX_UP };
  rx_frame_t  : enum { RF_IDLE, RF_OPEN, RF_DISCARD };

  entry_t : record
    age   : age_t;
    cls   : class_t;
  end;

var
  -- sender
  tx_link      : tx_link_t;
  tx_epoch     : epoch_t;
  tx_next      : seq_t;
  tx_oldest    : seq_t;
  tx_replay    : seq_t;
  tx_in_frame  : boolean;
  tx_abort_due : boolean;
  tx_buffer    : array [seq_t] of entry_t;
  tx_charged   : array [class_t] of count_t;
  tx_released  : array [class_t] of count_t;
  tx_known     : array [class_t] of boolean;
  tx_lev_known : boolean;  -- a loss-event number was taken in this session
  tx_lev_bogus : boolean;  -- last number taken came from a damaged copy, seen by the checks only

  -- receiver
  rx_link       : rx_link_t;
  rx_epoch      : epoch_t;
  rx_expect     : seq_t;
  rx_frame      : rx_frame_t;
  rx_frame_cls  : class_t;
  rx_frame_age  : age_t;
  rx_lev        : lev_t;
  rx_nack_out   : boolean;
  rx_nack_due   : boolean;
  rx_ack_due    : boolean;
  rx_credit_due : array [class_t] of boolean;
  rx_delivered  : array [class_t] of count_t;
  rx_released   : array [class_t] of count_t;
  rx_fresh      : boolean;
  rx_drain_seen : array [class_t] of boolean;
  rx_after_loss : boolean;

  -- receiving client
  cl_held     : array [class_t] of units_t;
  cl_old      : array [class_t] of units_t;
  cl_open     : boolean;
  cl_open_cls : class_t;
  cl_open_old : boolean;
  cl_pending  : age_t;

  -- channels
  ab_count    : 0..AB_DEPTH;
  ab          : array [0..AB_DEPTH-1] of ab_word_t;
  ba_count    : 0..BA_DEPTH;
  ba          : array [0..BA_DEPTH-1] of ba_word_t;
  early_count : 0..EARLY_DEPTH;
  early       : array [0..EARLY_DEPTH-1] of nack_t;

  -- fault budget
  faults_left : 0..FAULTS;

-- Modular helpers

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function count_diff(a : count_t; b : count_t) : count_t;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

function tx_credit(c : class_t) : 0..COUNT_MOD;
begin
  return BUFFER_UNITS - count_diff(tx_charged[c], tx_released[c]);
end;

function undelivered(c : class_t) : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for s : seq_t do
    if seq_diff(s, tx_oldest) < seq_diff(tx_next, tx_oldest) then
      if tx_buffer[s].cls = c & tx_buffer[s].age < cl_pending then
        n := n + 1;
      endif;
    endif;
  end;
  return n;
end;

procedure age_frames();
begin
  -- count one more client frame behind every frame the checks follow
  for s : seq_t do
    if !isundefined(tx_buffer[s].age) then
      assert tx_buffer[s].age < AGE_MAX "frame age out of range";
      tx_buffer[s].age := tx_buffer[s].age + 1;
    endif;
  end;
  for i : 0..AB_DEPTH-1 do
    if i < ab_count & ab[i].kind = AB_START then
      ab[i].age := ab[i].age + 1;
    endif;
  end;
  if rx_frame = RF_OPEN then
    rx_frame_age := rx_frame_age + 1;
  endif;
  cl_pending := cl_pending + 1;
end;

-- Symmetry reduction

-- Counts and loss-event numbers are compared only by difference, so the model
-- keeps them relative to the sender's last seen value, which stays at zero.
-- Loss-event numbers are kept unwrapped, so the checks know which copy is
-- really newer, and the sender sees only their value mod LEV_MOD.
procedure shift_counts(c : class_t; base : count_t);
begin
  tx_charged[c] := count_diff(tx_charged[c], base);
  tx_released[c] := 0;
  rx_delivered[c] := count_diff(rx_delivered[c], base);
  rx_released[c] := count_diff(rx_released[c], base);
  for i : 0..BA_DEPTH-1 do
    if i < ba_count & ba[i].kind = BA_ACK_CREDIT & ba[i].cls = c then
      ba[i].count := count_diff(ba[i].count, base);
    endif;
  end;
end;

function lev_shifted(v : lev_t; base : lev_t) : lev_t;
begin
  assert v - base >= -LEV_HALF & v - base < LEV_MOD "loss-event number outside the model's range";
  return v - base;
end;

procedure shift_levs(base : lev_t);
begin
  rx_lev := lev_shifted(rx_lev, base);
  for i : 0..BA_DEPTH-1 do
    if i < ba_count & ba[i].kind = BA_NACK then
      ba[i].lev := lev_shifted(ba[i].lev, base);
    endif;
  end;
  for i : 0..EARLY_DEPTH-1 do
    if i < early_count then
      early[i].lev := lev_shifted(early[i].lev, base);
    endif;
  end;
end;

-- Newer than the sender's number: 1 to LEV_HALF - 1 ahead on the line
function lev_newer(v : lev_t) : boolean;
var w : wire_t;
begin
  w := (v + LEV_MOD) % LEV_MOD;
  return w >= 1 & w < LEV_HALF;
end;

-- Channel queues

procedure ab_push(kind : ab_kind_t; seq : seq_t; cls : class_t; age : age_t);
begin
  assert ab_count < AB_DEPTH "sender channel overrun";
  undefine ab[ab_count];
  ab[ab_count].kind := kind;
  if kind = AB_START then
    ab[ab_count].seq := seq;
    ab[ab_count].cls := cls;
    ab[ab_count].age := age;
  elsif kind = AB_INIT then
    ab[ab_count].epoch := tx_epoch;
  endif;
  ab_count := ab_count + 1;
end;

procedure ab_pop();
var i : 0..AB_DEPTH;
begin
  i := 0;
  while i + 1 < ab_count do
    ab[i] := ab[i+1];
    i := i + 1;
  end;
  undefine ab[ab_count-1];
  ab_count := ab_count - 1;
end;

procedure ba_push_word(w : ba_word_t);
begin
  assert ba_count < BA_DEPTH "return channel overrun";
  ba[ba_count] := w;
  ba[ba_count].behind := early_count > 0;
  ba_count := ba_count + 1;
end;

procedure ba_pop();
var i : 0..BA_DEPTH;
begin
  i := 0;
  while i + 1 < ba_count do
    ba[i] := ba[i+1];
    i := i + 1;
  end;
  undefine ba[ba_count-1];
  ba_count := ba_count - 1;
end;

procedure early_pop();
var i : 0..EARLY_DEPTH;
begin
  i := 0;
  while i + 1 < early_count do
    early[i] := early[i+1];
    i := i + 1;
  end;
  undefine early[early_count-1];
  early_count := early_count - 1;

  -- release corrected words once no early copy is ahead of them
  if early_count = 0 then
    for i : 0..BA_DEPTH-1 do
      if i < ba_count then
        ba[i].behind := false;
      endif;
    end;
  endif;
end;

-- Sender state changes

procedure tx_clear();
begin
  tx_next := 0;
  tx_oldest := 0;
  tx_replay := 0;
  tx_in_frame := false;
  tx_abort_due := false;
  for s : seq_t do
    undefine tx_buffer[s];
  end;
  for c : class_t do
    tx_charged[c] := 0;
    undefine tx_released[c];
    tx_known[c] := false;
  end;
  tx_lev_known := false;
  tx_lev_bogus := false;
end;

procedure tx_start_replay(from : seq_t);
begin
  tx_replay := from;
  if tx_in_frame then
    tx_abort_due := true;
  endif;
end;

-- Receiver state changes

procedure rx_clear_session();
begin
  rx_expect := 0;
  rx_frame := RF_IDLE;
  undefine rx_frame_cls;
  undefine rx_frame_age;
  rx_lev := 0;
  rx_nack_out := false;
  rx_nack_due := false;
  rx_ack_due := false;
  rx_after_loss := false;
end;

procedure rx_close_retry();
begin
  if rx_frame = RF_OPEN then
    cl_open := false;
    undefine cl_open_cls;
    cl_open_old := false;
  endif;
  rx_frame := RF_IDLE;
  undefine rx_frame_cls;
  undefine rx_frame_age;
end;

procedure rx_loss_event();
begin
  if !rx_nack_out then
    rx_nack_due := true;
  endif;
end;

procedure rx_rebase();
begin
  -- restart counts from the occupancy the client still holds
  for c : class_t do
    rx_released[c] := count_diff(rx_released[c], rx_delivered[c]);
    rx_delivered[c] := 0;
    rx_credit_due[c] := true;
  end;
end;

procedure send_init_ack();
var w : ba_word_t;
begin
  undefine w;
  w.kind := BA_INIT_ACK;
  w.epoch := rx_epoch;
  ba_push_word(w);
end;

-- Link events

procedure link_drop();
begin
  -- flush both directions
  ab_count := 0;
  undefine ab;
  ba_count := 0;
  undefine ba;
  early_count := 0;
  undefine early;

  tx_link := TX_DOWN;
  tx_clear();

  -- end an open frame with error status; the client keeps and releases it
  if rx_frame = RF_OPEN then
    rx_delivered[rx_frame_cls] := (rx_delivered[rx_frame_cls] + 1) % COUNT_MOD;
    cl_held[rx_frame_cls] := cl_held[rx_frame_cls] + 1;
    cl_open := false;
    undefine cl_open_cls;
    cl_open_old := false;
  endif;
  rx_link := RX_DOWN;
  undefine rx_epoch;
  rx_clear_session();

  -- discard unacknowledged frames for good
  cl_pending := 0;
end;

startstate "reset"
begin
  undefine ab;
  undefine ba;
  undefine early;
  ab_count := 0;
  ba_count := 0;
  early_count := 0;
  faults_left := FAULTS;

  tx_link := TX_DOWN;
  tx_epoch := 0;
  tx_clear();

  rx_link := RX_DOWN;
  undefine rx_epoch;
  rx_clear_session();
  for c : class_t do
    rx_delivered[c] := 0;
    rx_released[c] := 0;
    rx_credit_due[c] := false;
    rx_drain_seen[c] := true;
    cl_held[c] := 0;
    cl_old[c] := 0;
  end;
  rx_fresh := false;
  cl_open := false;
  undefine cl_open_cls;
  cl_open_old := false;
  cl_pending := 0;
end;

-- Link up and down

rule "bring link up"
  tx_link = TX_DOWN & rx_link = RX_DOWN
==>
begin
  tx_epoch := (tx_epoch + 1) % 2;
  tx_link := TX_WAIT;
  ab_push(AB_INIT, 0, 0, 0);
end;

rule "drop link"
  tx_link != TX_DOWN & faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  link_drop();
end;

rule "reset sender core"
  faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  link_drop();
  tx_epoch := 0;
end;

rule "reset receiver core"
  faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  -- leave the client frame open; the reset stops the bus without an end mark
  if rx_frame = RF_OPEN then
    rx_frame := RF_IDLE;
    cl_open_old := true;
  endif;
  link_drop();

  -- lose every count; the client keeps its frames
  for c : class_t do
    cl_old[c] := cl_old[c] + cl_held[c];
    cl_held[c] := 0;
    rx_delivered[c] := 0;
    rx_released[c] := 0;
    rx_drain_seen[c] := false;
  end;
  rx_fresh := true;

  -- end the open frame with error status before drained is sampled
  if cl_open then
    cl_open := false;
    undefine cl_open_cls;
    cl_open_old := false;
  endif;
end;

-- Sender

rule "resend INIT"
  tx_link = TX_WAIT & ab_count < AB_DEPTH
==>
begin
  ab_push(AB_INIT, 0, 0, 0);
end;

ruleset c : class_t do
  rule "start new frame"
    tx_link = TX_UP & !tx_in_frame & tx_replay = tx_next &
    seq_diff(tx_next, tx_oldest) < WINDOW &
    tx_known[c] & tx_credit(c) >= 1 & ab_count < AB_DEPTH
  ==>
  begin
    age_frames();
    tx_buffer[tx_next].age := 0;
    tx_buffer[tx_next].cls := c;
    tx_charged[c] := (tx_charged[c] + 1) % COUNT_MOD;
    ab_push(AB_START, tx_next, c, 0);
    tx_next := (tx_next + 1) % SEQ_MOD;
    tx_replay := tx_next;
    tx_in_frame := true;
  end;
end;

rule "replay frame"
  tx_link = TX_UP & !tx_in_frame & tx_replay != tx_next & ab_count < AB_DEPTH
==>
begin
  ab_push(AB_START, tx_replay, tx_buffer[tx_replay].cls, tx_buffer[tx_replay].age);
  tx_replay := (tx_replay + 1) % SEQ_MOD;
  tx_in_frame := true;
end;

rule "end frame"
  tx_link = TX_UP & tx_in_frame & ab_count < AB_DEPTH
==>
begin
  if tx_abort_due then
    ab_push(AB_ABORT, 0, 0, 0);
  else
    ab_push(AB_TERM, 0, 0, 0);
  endif;
  tx_in_frame := false;
  tx_abort_due := false;
end;

rule "time out without progress"
  tx_link = TX_UP & tx_oldest != tx_next & ab_count = 0 & ba_count = 0 & early_count = 0
==>
begin
  -- the timer outlasts a round trip, so nothing is in flight when it fires
  tx_start_replay(tx_oldest);
end;

rule "take ACK and credit"
  ba_count > 0 & ba[0].kind = BA_ACK_CREDIT & !ba[0].behind
==>
var a : seq_t; c : class_t;
begin
  assert tx_link != TX_DOWN "ACK while the link is down";
  if tx_link = TX_UP then
    -- free acknowledged frames
    a := ba[0].seq;
    assert seq_diff(a, tx_oldest) <= seq_diff(tx_next, tx_oldest) "ACK outside the window";
    while tx_oldest != a do
      assert tx_buffer[tx_oldest].age >= cl_pending "entry freed before delivery";
      undefine tx_buffer[tx_oldest];
      tx_oldest := (tx_oldest + 1) % SEQ_MOD;
    end;
    if seq_diff(tx_replay, tx_oldest) > seq_diff(tx_next, tx_oldest) then
      tx_replay := tx_oldest;
    endif;

    -- take the released count
    c := ba[0].cls;
    if tx_known[c] then
      assert count_diff(ba[0].count, tx_released[c]) <= count_diff(tx_charged[c], tx_released[c])
             "release beyond the charge";
    endif;
    shift_counts(c, ba[0].count);
    tx_known[c] := true;
  endif;
  ba_pop();
end;

procedure tx_take_nack(n : nack_t);
var newer : boolean; base : lev_t; from : seq_t;
begin
  assert tx_link != TX_DOWN "NACK while the link is down";
  if tx_link = TX_UP then
    if !n.bogus then
      assert seq_diff(n.seq, tx_oldest) <= seq_diff(tx_next, tx_oldest) "NACK outside the window";
    endif;

    -- judge the number only by its wrapped value
    newer := !tx_lev_known | lev_newer(n.lev);
    if tx_lev_known & !n.bogus & !tx_lev_bogus then
      assert newer = (n.lev > 0) "loss-event order misjudged";
    endif;

    -- take a newer number with A <= e <= N, and replay only when e < N
    if newer & seq_diff(n.seq, tx_oldest) <= seq_diff(tx_next, tx_oldest) then
      base := n.lev;
      from := n.seq;
      tx_lev_known := true;
      tx_lev_bogus := n.bogus;
      shift_levs(base);
      if seq_diff(from, tx_oldest) < seq_diff(tx_next, tx_oldest) then
        tx_start_replay(from);
      endif;
    endif;
  endif;
end;

rule "take corrected NACK"
  ba_count > 0 & ba[0].kind = BA_NACK & !ba[0].behind
==>
var n : nack_t;
begin
  n.seq := ba[0].seq;
  n.lev := ba[0].lev;
  n.bogus := false;
  tx_take_nack(n);
  ba_pop();
end;

rule "take early NACK"
  early_count > 0
==>
begin
  tx_take_nack(early[0]);
  early_pop();
end;

rule "take INIT_ACK"
  ba_count > 0 & ba[0].kind = BA_INIT_ACK & !ba[0].behind
==>
begin
  assert tx_link != TX_DOWN "INIT_ACK while the link is down";
  if tx_link = TX_WAIT & ba[0].epoch = tx_epoch then
    tx_clear();
    tx_link := TX_UP;
  endif;
  ba_pop();
end;

-- Receiver

rule "take START"
  ab_count > 0 & ab[0].kind = AB_START
==>
var d : seq_t;
begin
  assert rx_link = RX_UP "frame before INIT_ACK";
  assert rx_frame = RF_IDLE "START inside a frame";
  rx_after_loss := false;
  d := seq_diff(ab[0].seq, rx_expect);
  if d = 0 then
    rx_frame := RF_OPEN;
    rx_frame_cls := ab[0].cls;
    rx_frame_age := ab[0].age;
    assert !cl_open "client frame still open";
    cl_open := true;
    cl_open_cls := ab[0].cls;
    cl_open_old := false;
  else
    rx_frame := RF_DISCARD;
    if d < SEQ_MOD / 2 then
      -- drop a future frame and report the loss
      assert d < WINDOW "future frame beyond the window";
      rx_loss_event();
    else
      -- drop a duplicate and acknowledge again
      assert d >= SEQ_MOD - WINDOW "duplicate older than the window";
      rx_ack_due := true;
    endif;
  endif;
  ab_pop();
end;

rule "take TERM"
  ab_count > 0 & ab[0].kind = AB_TERM
==>
var c : class_t;
begin
  assert rx_link = RX_UP "frame end before INIT_ACK";
  if rx_frame = RF_OPEN then
    -- deliver in order and count the units
    c := rx_frame_cls;
    assert rx_frame_age + 1 = cl_pending "frame delivered out of order or twice";
    cl_pending := cl_pending - 1;
    cl_open := false;
    undefine cl_open_cls;
    cl_held[c] := cl_held[c] + 1;
    rx_delivered[c] := (rx_delivered[c] + 1) % COUNT_MOD;
    rx_expect := (rx_expect + 1) % SEQ_MOD;
    rx_nack_out := false;
    rx_ack_due := true;
  elsif rx_frame = RF_IDLE then
    assert rx_after_loss "end without a start";
  endif;
  rx_frame := RF_IDLE;
  undefine rx_frame_cls;
  undefine rx_frame_age;
  ab_pop();
end;

rule "take ABORT"
  ab_count > 0 & ab[0].kind = AB_ABORT
==>
begin
  assert rx_link = RX_UP "ABORT before INIT_ACK";
  if rx_frame = RF_IDLE then
    assert rx_after_loss "ABORT without a start";
  endif;
  rx_close_retry();
  ab_pop();
end;

rule "take damaged end"
  ab_count > 0 & ab[0].kind = AB_BAD_END
==>
begin
  assert rx_link = RX_UP "frame end before INIT_ACK";
  if rx_frame = RF_OPEN then
    rx_loss_event();
  elsif rx_frame = RF_IDLE then
    assert rx_after_loss "end without a start";
  endif;
  rx_close_retry();
  ab_pop();
end;

rule "take INIT"
  ab_count > 0 & ab[0].kind = AB_INIT & ba_count < BA_DEPTH
==>
begin
  if rx_link = RX_DOWN then
    rx_epoch := ab[0].epoch;
    rx_clear_session();
    rx_rebase();
    if rx_fresh then
      rx_link := RX_HOLD;
    else
      rx_link := RX_UP;
      send_init_ack();
    endif;
  else
    assert rx_epoch = ab[0].epoch "INIT of another session without a drop";
    if rx_link = RX_UP then
      send_init_ack();
    endif;
  endif;
  ab_pop();
end;

rule "send NACK"
  rx_link = RX_UP & rx_nack_due & ba_count < BA_DEPTH
==>
var w : ba_word_t;
begin
  -- the numbers mean nothing to a sender that has taken none, so keep them small
  if !tx_lev_known then
    shift_levs(rx_lev);
  endif;
  assert rx_lev + 1 < LEV_MOD "loss-event number outside the model's range";
  rx_lev := rx_lev + 1;

  -- send the early copy first; a full raw path loses it
  if early_count < EARLY_DEPTH then
    early[early_count].seq := rx_expect;
    early[early_count].lev := rx_lev;
    early[early_count].bogus := false;
    early_count := early_count + 1;
  endif;

  undefine w;
  w.kind := BA_NACK;
  w.seq := rx_expect;
  w.lev := rx_lev;
  ba_push_word(w);
  rx_nack_out := true;
  rx_nack_due := false;
end;

rule "resend NACK on timer"
  rx_link = RX_UP & rx_nack_out & !rx_nack_due & ba_count = 0 & early_count = 0
==>
begin
  -- the timer outlasts a round trip, so no copy is in flight when it fires
  rx_nack_due := true;
end;

procedure send_ack_credit(c : class_t);
var w : ba_word_t;
begin
  undefine w;
  w.kind := BA_ACK_CREDIT;
  w.seq := rx_expect;
  w.cls := c;
  w.count := rx_released[c];
  ba_push_word(w);
  rx_ack_due := false;
  rx_credit_due[c] := false;
end;

ruleset c : class_t do
  rule "send changed ACK or credit"
    rx_link = RX_UP & ba_count < BA_DEPTH & (rx_ack_due | rx_credit_due[c])
  ==>
  begin
    send_ack_credit(c);
  end;

  rule "refresh ACK and credit"
    rx_link = RX_UP & ba_count = 0 & !rx_ack_due &
    !(exists k : class_t do rx_credit_due[k] end)
  ==>
  begin
    -- repeat the totals in idle words of a quiet link
    send_ack_credit(c);
  end;

  rule "release buffer space"
    cl_held[c] > 0
  ==>
  begin
    assert !rx_fresh | rx_drain_seen[c] "frame of a new session before drained";
    cl_held[c] := cl_held[c] - 1;
    rx_released[c] := (rx_released[c] + 1) % COUNT_MOD;
    rx_credit_due[c] := true;
  end;

  rule "release space held before a reset"
    cl_old[c] > 0
  ==>
  begin
    -- ignored by the receiver
    cl_old[c] := cl_old[c] - 1;
  end;

  rule "sample drained input"
    rx_fresh & !rx_drain_seen[c] & cl_old[c] = 0 & !(cl_open & cl_open_old)
  ==>
  begin
    rx_drain_seen[c] := true;
    if forall k : class_t do rx_drain_seen[k] end then
      rx_fresh := false;
      if rx_link = RX_HOLD & ba_count < BA_DEPTH then
        rx_link := RX_UP;
        send_init_ack();
      endif;
    endif;
  end;
end;

rule "answer held INIT"
  rx_link = RX_HOLD & !rx_fresh & ba_count < BA_DEPTH
==>
begin
  rx_link := RX_UP;
  send_init_ack();
end;

-- Channel faults

rule "lose sender word"
  ab_count > 0 & faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  -- an uncorrectable codeword poisons the open frame and raises a NACK at once
  ab_pop();
  if rx_link = RX_UP then
    rx_close_retry();
    rx_after_loss := true;
    rx_nack_due := true;
  endif;
end;

rule "damage frame end"
  ab_count > 0 & ab[0].kind = AB_TERM & faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  ab[0].kind := AB_BAD_END;
end;

rule "lose corrected word"
  ba_count > 0 & faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  ba_pop();
end;

rule "lose early NACK"
  early_count > 0 & faults_left > 0
==>
begin
  faults_left := faults_left - 1;
  early_pop();
end;

ruleset s : seq_t; v : 1..LEV_HALF-1 do
  rule "damage early NACK past its check"
    early_count > 0 & !early[0].bogus & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    -- give it any sequence number and any loss-event number newer than the sender's
    early[0].seq := s;
    early[0].lev := v;
    early[0].bogus := true;
  end;
end;

-- Properties

invariant "no receive buffer overflow"
  forall c : class_t do
    cl_held[c] + cl_old[c] + (cl_open & cl_open_cls = c ? 1 : 0) <= BUFFER_UNITS
  end;

invariant "credits in flight plus held equal the buffer"
  forall c : class_t do
    (tx_link = TX_UP & tx_known[c] & rx_link = RX_UP & !rx_fresh)
    ->
    count_diff(tx_charged[c], tx_released[c]) =
      undelivered(c) + cl_held[c] + count_diff(rx_released[c], tx_released[c])
  end;

invariant "loss-event numbers in flight lie within half the number space"
  (tx_link = TX_UP & rx_link = RX_UP & tx_lev_known & !tx_lev_bogus)
  ->
  (rx_lev > -LEV_HALF & rx_lev < LEV_HALF &
   (forall i : 0..BA_DEPTH-1 do
      (i < ba_count & ba[i].kind = BA_NACK) -> (ba[i].lev > -LEV_HALF & ba[i].lev < LEV_HALF)
    end) &
   (forall i : 0..EARLY_DEPTH-1 do
      (i < early_count & !early[i].bogus) -> (early[i].lev > -LEV_HALF & early[i].lev < LEV_HALF)
    end));

liveness "link can always settle with every frame delivered and every credit back"
  tx_link = TX_UP & rx_link = RX_UP & tx_oldest = tx_next & !tx_in_frame &
  ab_count = 0 & ba_count = 0 & early_count = 0 & !cl_open &
  (forall c : class_t do
     tx_known[c] & cl_held[c] = 0 & cl_old[c] = 0 &
     tx_charged[c] = tx_released[c]
   end);
