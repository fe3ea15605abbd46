-- Retry TX pipeline

const
  SEQ_MOD   : 6;   -- sequence numbers, compared only within the window
  WINDOW    : 3;
  BEATS     : 3;   -- replay buffer beats
  SEGS      : 2;   -- segments in a beat
  FRAME_MAX : 2;   -- segments in the longest frame
  GHOST_MOD : 8;   -- client segment numbers, seen by the checks only
  LEV_MOD   : 8;   -- loss-event numbers on the line
  LEV_HALF  : 4;   -- newer means 1 to LEV_HALF - 1 ahead

type
  seq_t   : 0..SEQ_MOD-1;
  beat_t  : 0..BEATS-1;
  used_t  : 0..BEATS;
  seg_t   : 0..SEGS-1;
  ghost_t : 0..GHOST_MOD-1;
  lev_t   : 0..LEV_MOD-1;

  kind_t : enum { K_IDLE, K_SOF, K_MID, K_EOF, K_ONE };

  slot_t : record
    kind  : kind_t;
    seq   : seq_t;   -- side band of a start segment
    owner : seq_t;   -- frame of the segment, seen by the checks only
    ghost : ghost_t;
  end;

  beat_rec_t : record
    slot  : array [seg_t] of slot_t;
  end;

  place_t : record
    beat : beat_t;
    seg  : seg_t;
  end;


  -- EV_NACK brings the early copy of a new loss event with the corrected copy
  -- of the one before it, which was not taken yet. Every other cycle brings a
  -- late corrected copy of an event older than the one taken last.
  event_t : enum { EV_NONE, EV_NACK, EV_TIMEOUT };

  copy_t : record
    valid : boolean;
    lev   : lev_t;
    seq   : seq_t;
  end;

var
  -- client side
  tx_ready    : boolean;
  next_seq    : seq_t;
  oldest      : seq_t;
  wptr        : beat_t;
  used        : used_t;
  buffer      : array [beat_t] of beat_rec_t;
  seq_table   : array [seq_t] of place_t;

  -- replay
  lookup      : boolean;    -- table read of the replay start under way
  lookup_seq  : seq_t;
  replaying   : boolean;
  rptr        : beat_t;
  first_seg   : seg_t;
  first_beat  : boolean;
  ack_pend    : boolean;
  ack_seq     : seq_t;

  -- output stage
  out_valid   : boolean;
  out_beat    : beat_rec_t;
  out_from    : seg_t;
  out_kill    : boolean;
  line_open   : boolean;

  -- client, seen by the checks only
  cl_open     : boolean;
  cl_len      : 0..FRAME_MAX;
  cl_ghost    : ghost_t;
  cl_frame    : seq_t;

  -- checks
  obs_start   : array [seq_t] of ghost_t;
  obs_next    : ghost_t;
  obs_rewind  : boolean;
  obs_target  : seq_t;
  obs_seq     : seq_t;      -- next START expected on the line
  obs_frame   : seq_t;      -- frame open on the line
  obs_expect  : seq_t;      -- receiver's next expected frame
  stalled     : 0..2;       -- cycles held with nothing left to acknowledge

function seq_diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function in_window(s : seq_t) : boolean;
begin
  return seq_diff(s, oldest) < seq_diff(next_seq, oldest);
end;

-- Newer than the last number taken, which the model keeps at 0
function lev_newer(v : lev_t) : boolean;
begin
  return v >= 1 & v < LEV_HALF;
end;

-- A copy is taken when its number is newer and A <= e <= N
function lev_take(c : copy_t) : boolean;
begin
  return c.valid & lev_newer(c.lev) & seq_diff(c.seq, oldest) <= seq_diff(next_seq, oldest);
end;

-- One of two copies beats the other when its number is newer than the other's
function lev_beats(a : lev_t; b : lev_t) : boolean;
begin
  return (a + LEV_MOD - b) % LEV_MOD >= 1 & (a + LEV_MOD - b) % LEV_MOD < LEV_HALF;
end;

function starts_in(k0 : kind_t; k1 : kind_t) : 0..2;
begin
  return ((k0 = K_SOF | k0 = K_ONE) ? 1 : 0) + ((k1 = K_SOF | k1 = K_ONE) ? 1 : 0);
end;

-- Client frame rules

function next_open(open : boolean; k : kind_t) : boolean;
begin
  return (k = K_SOF) | (open & k = K_MID);
end;

function kind_ok(open : boolean; len : 0..FRAME_MAX; k : kind_t) : boolean;
begin
  if open then
    return (k = K_MID & len + 1 < FRAME_MAX) | k = K_EOF;
  else
    return k = K_IDLE | k = K_SOF | k = K_ONE;
  endif;
end;

function next_len(open : boolean; len : 0..FRAME_MAX; k : kind_t) : 0..FRAME_MAX;
begin
  if k = K_SOF then
    return 1;
  elsif open & k = K_MID then
    return len + 1;
  else
    return 0;
  endif;
end;

-- Line checks

procedure emit(b : beat_rec_t; from : seg_t);
var k : kind_t;
begin
  for s : seg_t do
    if s >= from then
      k := b.slot[s].kind;

      -- check order and resumption
      if k != K_IDLE then
        if obs_rewind then
          assert b.slot[s].ghost = obs_start[obs_target] "replay does not start at the NACKed frame";
          obs_rewind := false;
          obs_seq := obs_target;
        else
          assert b.slot[s].ghost = obs_next "segment lost, repeated or reordered";
        endif;
        obs_next := (b.slot[s].ghost + 1) % GHOST_MOD;
      endif;

      -- check sequence numbers and frame boundaries
      if k = K_SOF | k = K_ONE then
        assert !line_open "START inside a frame";
        assert b.slot[s].seq = obs_seq "sequence number out of order";
        obs_frame := obs_seq;
        obs_seq := (obs_seq + 1) % SEQ_MOD;
        line_open := k = K_SOF;
        if k = K_ONE & obs_frame = obs_expect then
          obs_expect := (obs_expect + 1) % SEQ_MOD;
        endif;
      elsif k = K_MID then
        assert line_open "data outside a frame";
      elsif k = K_EOF then
        assert line_open "end outside a frame";
        line_open := false;
        if obs_frame = obs_expect then
          obs_expect := (obs_expect + 1) % SEQ_MOD;
        endif;
      endif;
    endif;
  end;
end;

function shifted(g : ghost_t; base : ghost_t) : ghost_t;
begin
  return (g + GHOST_MOD - base) % GHOST_MOD;
end;

procedure shift_ghosts(base : ghost_t);
begin
  for i : beat_t do
    for s : seg_t do
      if !isundefined(buffer[i].slot[s].ghost) then
        buffer[i].slot[s].ghost := shifted(buffer[i].slot[s].ghost, base);
      endif;
    end;
  end;
  if out_valid then
    for s : seg_t do
      if !isundefined(out_beat.slot[s].ghost) then
        out_beat.slot[s].ghost := shifted(out_beat.slot[s].ghost, base);
      endif;
    end;
  endif;
  for q : seq_t do
    if !isundefined(obs_start[q]) then
      obs_start[q] := shifted(obs_start[q], base);
    endif;
  end;
  obs_next := shifted(obs_next, base);
  cl_ghost := 0;
end;

startstate "reset"
begin
  tx_ready := false;
  next_seq := 0;
  oldest := 0;
  wptr := 0;
  used := 0;
  undefine buffer;
  undefine seq_table;
  lookup := false;
  undefine lookup_seq;
  replaying := false;
  undefine rptr;
  undefine first_seg;
  first_beat := false;
  ack_pend := false;
  undefine ack_seq;
  out_valid := false;
  undefine out_beat;
  undefine out_from;
  out_kill := false;
  line_open := false;
  cl_open := false;
  cl_len := 0;
  cl_ghost := 0;
  cl_frame := 0;
  undefine obs_start;
  obs_next := 0;
  obs_rewind := false;
  undefine obs_target;
  obs_seq := 0;
  undefine obs_frame;
  obs_expect := 0;
  stalled := 0;
end;

-- One core cycle. The client offers a beat (valid, k0, k1), and a NACK or
-- timeout and an ACK of every frame the receiver has taken may arrive.
ruleset valid : boolean; k0 : kind_t; k1 : kind_t; ev : event_t; ack : 0..WINDOW do
  rule "clock"
    (valid -> (kind_ok(cl_open, cl_len, k0) &
               kind_ok(next_open(cl_open, k0), next_len(cl_open, cl_len, k0), k1))) &
    (!valid -> (k0 = K_IDLE & k1 = K_IDLE)) &
    ((k0 = K_IDLE) = (k1 = K_IDLE)) &
    (ev = EV_NACK -> seq_diff(obs_expect, oldest) <= seq_diff(next_seq, oldest)) &
    (ack = 0 | ack = seq_diff(obs_expect, oldest))
  ==>
  var
    accept   : boolean;
    n_start  : 0..2;
    s0       : seq_t;
    b        : beat_rec_t;
    from     : seq_t;
    go       : boolean;
    new_out  : boolean;
    new_beat : beat_rec_t;
    new_from : seg_t;
    open     : boolean;
    owner    : seq_t;
    a        : seq_t;
    early    : copy_t;
    late     : copy_t;
    pick     : copy_t;
  begin
    -- emit the output register
    if out_valid & !out_kill then
      emit(out_beat, out_from);
    endif;
    if out_kill & line_open then
      -- end the frame on the line with ABORT
      line_open := false;
    endif;
    out_kill := false;
    new_out := false;
    undefine new_beat;
    undefine new_from;

    -- accept a client beat into the buffer and the sequence table
    accept := valid & tx_ready;
    assert !(accept & (replaying | lookup)) "client beat taken during a replay";
    if accept then
      assert used < BEATS "replay buffer overrun";
      if !isundefined(buffer[wptr].slot[0].kind) then
        for s : seg_t do
          if !isundefined(buffer[wptr].slot[s].owner) then
            assert seq_diff(buffer[wptr].slot[s].owner, oldest) >= seq_diff(next_seq, oldest)
                   "unacknowledged beat overwritten";
          endif;
        end;
      endif;
      n_start := starts_in(k0, k1);
      assert seq_diff(next_seq, oldest) + n_start <= WINDOW "window overrun";
      s0 := next_seq;
      undefine b;
      open := cl_open;
      owner := (cl_frame + SEQ_MOD - 1) % SEQ_MOD;
      for s : seg_t do
        b.slot[s].kind := (s = 0 ? k0 : k1);
        if b.slot[s].kind = K_SOF | b.slot[s].kind = K_ONE then
          b.slot[s].seq := s0;
          seq_table[s0].beat := wptr;
          seq_table[s0].seg := s;
          obs_start[cl_frame] := cl_ghost;
          owner := cl_frame;
          cl_frame := (cl_frame + 1) % SEQ_MOD;
          s0 := (s0 + 1) % SEQ_MOD;
        endif;
        if b.slot[s].kind != K_IDLE then
          b.slot[s].owner := owner;
          b.slot[s].ghost := cl_ghost;
          cl_ghost := (cl_ghost + 1) % GHOST_MOD;
        endif;
      end;
      next_seq := s0;

      -- store only beats that carry frame segments
      if k0 != K_IDLE | k1 != K_IDLE then
        buffer[wptr] := b;
        wptr := (wptr + 1) % BEATS;
        used := used + 1;
      endif;
      new_out := true;
      new_beat := b;
      new_from := 0;

      -- follow the client frame
      cl_open := next_open(next_open(cl_open, k0), k1);
      cl_len := next_len(next_open(cl_open, k0), next_len(open, cl_len, k0), k1);
    endif;

    -- read one replay beat
    if replaying then
      new_out := true;
      new_beat := buffer[rptr];
      new_from := (first_beat ? first_seg : 0);
      first_beat := false;
      rptr := (rptr + 1) % BEATS;
      if rptr = wptr then
        -- hand back to the client after the newest stored beat
        replaying := false;
        undefine rptr;
        undefine first_seg;
      endif;
    endif;

    -- load the replay pointer from last cycle's table read
    if lookup then
      -- finish the read even if an ACK has since covered the frame
      lookup := false;
      rptr := seq_table[lookup_seq].beat;
      first_seg := seq_table[lookup_seq].seg;
      first_beat := true;
      replaying := true;
      undefine lookup_seq;
    endif;

    -- NACK copies of this cycle: the early one and one corrected one
    early.valid := ev = EV_NACK;
    early.lev := 2;
    early.seq := obs_expect;
    late.valid := true;
    late.lev := (ev = EV_NACK ? 1 : LEV_MOD - 1);
    late.seq := oldest;

    -- take the newest copy that passes, as the retry unit does
    pick.valid := false;
    undefine pick.lev;
    undefine pick.seq;
    if lev_take(early) & !(lev_take(late) & lev_beats(late.lev, early.lev)) then
      pick := early;
    elsif lev_take(late) then
      pick := late;
    endif;
    if ev = EV_NACK then
      assert pick.valid & pick.lev = early.lev "newest NACK copy not taken";
    else
      assert !pick.valid "stale NACK copy taken";
    endif;

    -- take a NACK or timeout
    go := false;
    if pick.valid then
      from := pick.seq;
      go := in_window(from);
    elsif ev = EV_TIMEOUT then
      from := oldest;
      go := oldest != next_seq;
    endif;
    if go then
      -- drop the beat now in flight and start the table read
      lookup := true;
      lookup_seq := from;
      replaying := false;
      undefine rptr;
      undefine first_seg;
      first_beat := false;
      new_out := false;
      out_kill := true;
      obs_rewind := true;
      obs_target := from;
    endif;

    -- move the tail from last cycle's table read of the oldest frame
    if ack_pend & !(go & lookup_seq % 2 = ack_seq % 2) then
      ack_pend := false;
      if ack_seq = next_seq then
        used := 0;
      else
        used := (wptr + BEATS - seq_table[ack_seq].beat) % BEATS;
        if used = 0 then
          used := BEATS;
        endif;
      endif;
      undefine ack_seq;
    endif;

    -- free acknowledged frames and start the table read
    if ack > 0 then
      a := (oldest + ack) % SEQ_MOD;
      for s : seq_t do
        if seq_diff(s, oldest) < ack & !(lookup & s = lookup_seq) &
           !(obs_rewind & s = obs_target) then
          undefine seq_table[s];
          undefine obs_start[s];
        endif;
      end;
      oldest := a;
      ack_pend := true;
      ack_seq := a;
    endif;

    -- retire freed beats once no replay can still read them
    if !lookup & !replaying then
      for i : 0..BEATS-1 do
        if (i + BEATS - wptr) % BEATS < BEATS - used & !isundefined(buffer[i].slot[0].kind) then
          for s : seg_t do
            if !isundefined(buffer[i].slot[s].owner) then
              assert seq_diff(buffer[i].slot[s].owner, oldest) >= seq_diff(next_seq, oldest)
                     "unacknowledged beat freed";
            endif;
          end;
          undefine buffer[i];
        endif;
      end;
    endif;

    out_valid := new_out;
    if new_out then
      out_beat := new_beat;
      out_from := new_from;
    else
      undefine out_beat;
      undefine out_from;
    endif;

    -- renumber segments from the client's next one, a symmetry reduction
    shift_ghosts(cl_ghost);

    -- ready when the next beat fits whatever it holds
    tx_ready := !replaying & !lookup &
                seq_diff(next_seq, oldest) + 2 <= WINDOW &
                used < BEATS;

    -- bound a hold that no ACK can release
    if !tx_ready & !replaying & !lookup & !ack_pend & obs_expect = oldest then
      assert stalled < 2 "client held with nothing left to acknowledge";
      stalled := stalled + 1;
    else
      stalled := 0;
    endif;
  end;
end;

invariant "replay pointer stays inside stored beats"
  replaying -> !isundefined(buffer[rptr].slot[0].kind);
