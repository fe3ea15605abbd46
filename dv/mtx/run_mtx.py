#!/usr/bin/env python3
"""Run the MAC transmit cases against the reference model."""
import bisect
import collections
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'scripts'))
import bd_case_runner  # noqa: E402
import mtx_ref as ref  # noqa: E402

TIME0 = 0x1234_0000_0000_0000_0000
# ACK input of the testbench before its first change, and the cycles from its drive to the
# beat output that carries it: one to form the beat, one to register it
ACK_RESET = (1, 0x5A0)
ACK_TO_BEAT = 2
# Cycles in which the link is down in the linkdown case
DOWN_FROM = 4000
DOWN_TO = 6000
INCR = 0x0002_5A5A
LANE_TX_LAT = ref.include_constants('bd_lane.vh')['BD_LANE_TX_LAT']
BITS_PER_CYCLE = 400e9 / 425e6
# Slot beats that one NACK forces: 32 copies, one in each block
NACK_SLOT_BEATS = 8
# Slot beats further apart than this belong to separate bursts
SLOT_GAP = 12
# Cycles of notice that the PCS gives before the slot request of a NACK rises
SLOT_NOTICE = ref.include_constants('bd_pcs.vh')['BD_PCS_NACK_NOTICE']


def sizes_uniform(lo, hi):
    return lambda rng: rng.randint(lo, hi)


def sizes_mixed(rng):
    r = rng.randrange(10)
    if r < 5:
        return rng.randint(1, 200)
    if r < 8:
        return rng.randint(200, 1600)
    return rng.randint(1600, ref.CLIENT_MAX)


def sizes_mixed_1518(rng):
    if rng.randrange(2):
        return ref.PAD_LEN
    return rng.randint(ref.PAD_LEN, 1514)


def sizes_short_pad(rng):
    r = rng.randrange(10)
    if r < 4:
        return ref.PAD_LEN
    if r < 8:
        return rng.randint(1, ref.PAD_LEN - 1)
    return rng.randint(ref.PAD_LEN + 1, 200)


CASES = {
    'random': dict(count=900, sizes=sizes_mixed, err=5, ts=20, over=2, valid=70, slot=3,
                   gap=20, mk=4, cycles=400000),
    'small': dict(count=2500, sizes=sizes_uniform(1, 130), err=5, ts=30, over=0, valid=90,
                  slot=0, gap=10, mk=6, cycles=200000),
    'shortpad': dict(count=3000, sizes=sizes_short_pad, err=0, ts=10, over=0, valid=100,
                     slot=0, gap=0, mk=6, cycles=200000),
    'slots': dict(count=600, sizes=sizes_mixed, err=0, ts=10, over=0, valid=100, slot=20,
                  gap=0, mk=5, cycles=400000),
    'reset': dict(count=800, sizes=sizes_mixed, err=2, ts=0, over=1, valid=80, slot=2, gap=5,
                  mk=4, cycles=400000, reset=True),
    'linkdown': dict(count=800, sizes=sizes_mixed, err=0, ts=0, over=0, valid=80, slot=0,
                     gap=5, mk=13, cycles=400000, down=True),
    'abort': dict(count=300, sizes=sizes_uniform(2000, 9212), err=0, ts=0, over=0, valid=100,
                  slot=0, gap=0, mk=13, cycles=200000, abort=True),
    'rate64': dict(count=4, sizes=sizes_uniform(60, 60), valid=100, mk=13, cycles=100000,
                   repeat=True),
    'rate9216': dict(count=2, sizes=sizes_uniform(9212, 9212), valid=100, mk=13,
                     cycles=100000, repeat=True),
    'ratemix': dict(count=300, sizes=sizes_mixed, valid=100, mk=13, cycles=100000,
                    repeat=True),
    'rate64_n16': dict(count=4, sizes=sizes_uniform(60, 60), valid=100, mk=4, cycles=40000,
                       repeat=True),
    'rate64_wait': dict(count=4, sizes=sizes_uniform(60, 60), valid=100, mk=4, cycles=40000,
                        repeat=True, wait=100),
    'rate9216_wait': dict(count=2, sizes=sizes_uniform(9212, 9212), valid=100, mk=10,
                          cycles=100000, repeat=True, wait=100),
    'rate64_slots': dict(count=4, sizes=sizes_uniform(60, 60), valid=100, mk=4, cycles=40000,
                         repeat=True, wait=50, slot_mille=10),
    'abort_replay': dict(count=300, sizes=sizes_uniform(2000, 9212), err=0, ts=0, over=0,
                         valid=100, slot=0, gap=0, mk=13, cycles=200000, abort=True,
                         replay=True),
    'timechange': dict(count=900, sizes=sizes_mixed, err=0, ts=60, over=0, valid=80, slot=2,
                       gap=10, mk=6, cycles=400000, time_events=150),
    # Mixed sizes on a seed whose runs of short frames drained the word buffer into
    # filler words while the admission still counted the words read in the same cycle
    'ratemix_short_runs': dict(count=300, sizes=sizes_mixed, valid=100, mk=13,
                               cycles=100000, repeat=True, seed=1010),
    # No frames at all: marker beats and bursts of eight slot beats, as a NACK forces, with messages
    # waiting through the middle burst. The filler IDLE words alone must pay the debt.
    'idle_debt': dict(count=0, sizes=sizes_uniform(60, 60), valid=0, mk=4, cycles=20000,
                      idle=dict(burst_at=1000, burst_len=9, burst_every=2500, wait_from=3000,
                                wait_to=5000, until=7000)),
    # Two whole 60-byte frames a beat at full rate, and link falls of 90 cycles that the MAC
    # first sees just after it passed a beat on, or 1, 2 or 3 cycles after it took the beat
    # held at its input
    'link_fall_held': dict(count=40000, sizes=sizes_uniform(60, 60), valid=100, mk=4,
                           cycles=80000, falls=dict(at=2000, gap=400, length=90, count=16)),
}

# Cases that run alone under their own target (make test-mtx-nack_latency)
ALONE_CASES = {
    # Full rate while messages wait and a NACK forces eight slot beats every 234 cycles, as on a
    # line that keeps losing codewords
    'nack_latency': dict(count=20000, sizes=sizes_uniform(60, 60), valid=100, wait=100, mk=4,
                         cycles=60000, bursts=dict(at=500, every=234), seed=1018),
    'nack_latency_mixed': dict(count=4000, sizes=sizes_mixed_1518, valid=100, wait=100, mk=4,
                               cycles=80000, bursts=dict(at=500, every=234), seed=1019),
    # Frames back to back at marker period 1,024 over eight classes, and a NACK resent every
    # 604 cycles with its notice, while no message waits: 60-byte frames, then 60 to 1,514
    # bytes. The slot words are paid back, so the line between notices carries only the words
    # of the frames and their deficit IDLE words.
    'nack_rate': dict(count=4, sizes=sizes_uniform(60, 60), valid=100, mk=10, cycles=72000,
                      repeat=True, bursts=dict(at=1000, every=604), rate=True, seed=1020),
    'nack_rate_mixed': dict(count=600, sizes=sizes_mixed_1518, valid=100, mk=10, cycles=72000,
                            repeat=True, bursts=dict(at=1000, every=604), rate=True, seed=1021),
}


def run_case(name, cfg, simv, workdir, seed, lat_out=None):
    seed = cfg.get('seed', seed)
    rng = random.Random(seed)
    frames = ref.random_frames(rng, cfg['count'], cfg['sizes'], cfg.get('err', 0),
                               cfg.get('ts', 0), cfg.get('over', 0))
    # Give each frame its own sequence number and replay count from a separate stream
    retry_rng = random.Random(seed * 7 + 3)
    for f in frames:
        f.seq = retry_rng.getrandbits(12)
        f.replay = retry_rng.randrange(4)
    beats = ref.pack_beats(frames, rng, cfg.get('gap', 0))
    ref.fill_unused_retry(beats, retry_rng)
    stim = os.path.join(workdir, name + '.hex')
    log = os.path.join(workdir, name + '.log')
    with open(stim, 'w') as fh:
        for b in beats:
            fh.write(ref.beat_hex(b, retry=True) + '\n')
    args = [simv, '+stim=' + stim, '+out=' + log, '+beats=%d' % len(beats),
            '+valid_pct=%d' % cfg['valid'], '+slot_pct=%d' % cfg.get('slot', 0),
            '+wait_pct=%d' % cfg.get('wait', 0), '+slot_per_mille=%d' % cfg.get('slot_mille', 0),
            '+mk_log2=%d' % cfg['mk'], '+max_cycles=%d' % cfg['cycles'],
            '+verilator+rand+reset+2', '+verilator+seed+%d' % (seed % 1000 + 1)]
    resume = 0
    reset_at = -1
    if cfg.get('repeat'):
        args.append('+repeat=1')
    if cfg.get('reset'):
        # Restart the client at a frame start after the reset
        resume_frame = len(frames) // 2
        resume = frames[resume_frame].beat
        reset_at = 3000
        args += ['+reset_at=%d' % reset_at, '+resume=%d' % resume]
    if cfg.get('down'):
        args += ['+down_from=%d' % DOWN_FROM, '+down_to=%d' % DOWN_TO]
    falls = cfg.get('falls')
    if falls:
        args += ['+falls=%d' % falls['count'], '+fall_from=%d' % falls['at'],
                 '+fall_gap=%d' % falls['gap'], '+fall_len=%d' % falls['length']]
    if cfg.get('abort'):
        args += ['+abort_at=3000']
    if cfg.get('replay'):
        args += ['+abort_replay=1']
    if cfg.get('time_events'):
        args += ['+time_events=%d' % cfg['time_events']]
    idle = cfg.get('idle')
    if idle:
        args += ['+slot_burst_at=%d' % idle['burst_at'], '+slot_burst_len=%d' % idle['burst_len'],
                 '+slot_burst_every=%d' % idle['burst_every'], '+wait_from=%d' % idle['wait_from'],
                 '+wait_to=%d' % idle['wait_to'], '+idle_until=%d' % idle['until']]
    bursts = cfg.get('bursts')
    if bursts:
        args += ['+slot_burst_at=%d' % bursts['at'], '+slot_burst_every=%d' % bursts['every'],
                 '+slot_burst_beats=%d' % NACK_SLOT_BEATS, '+slot_notice=%d' % SLOT_NOTICE]
    errors, rec = bd_case_runner.simulate(args, log, ref.parse_log)
    if rec is None:
        return errors, 'stopped early'
    for x in rec['X']:
        errors.append('pacing: ' + ' '.join(x))

    # Decode the line
    parser = ref.LineParser()
    epoch_of = []
    reset_cycle = int(rec['R'][0][0]) if rec['R'] else None
    epoch_frames = [0]
    beat_list = []
    slot_words = 0
    for b in rec['B']:
        cycle, slot, ctrl, mark, words = int(b[0]), int(b[1]), b[2], int(b[3], 16), b[4]
        if reset_cycle is not None and cycle > reset_cycle and len(epoch_frames) == 1:
            epoch_frames.append(len(parser.frames))
            parser.cur = None
        ws = ref.beat_words(words, ctrl)
        beat_list.append((cycle, ws, mark))
        for q, (w, c) in enumerate(ws):
            is_slot = c and (w & 0xF) == ref.T_SLOT
            if slot and q % 4 == 1 and (cfg.get('slot_mille') or cfg.get('rate')):
                if not is_slot or w >> 4:
                    errors.append('missing SLOT at cycle %d word %d' % (cycle, q))
                slot_words += 1
                continue
            if slot and q % 4 == 1:
                if not is_slot or w >> 4:
                    errors.append('missing SLOT at cycle %d word %d' % (cycle, q))
                continue
            before = len(parser.frames)
            starting = c and (w & 0xF) == ref.T_START
            parser.word(cycle, q, w, c)
            if starting:
                parser.cur['mark'] = (mark >> (q // 4)) & 1
    errors += parser.errors

    # Expected frame order
    def expected_seq():
        if cfg.get('repeat'):
            i = 0
            while True:
                yield frames[i % len(frames)]
                i += 1
        else:
            for f in frames:
                yield f

    got = parser.frames
    matched = []
    if cfg.get('reset'):
        # Before the reset a prefix must match; after it the resumed frames
        first = got[:epoch_frames[1]] if len(epoch_frames) > 1 else got
        second = got[epoch_frames[1]:] if len(epoch_frames) > 1 else []
        pairs = list(zip(first, frames)) + list(zip(second, frames[resume_frame_of(frames, resume):]))
        if len(second) != len(frames) - resume_frame_of(frames, resume):
            errors.append('after reset %d frames, expected %d' %
                          (len(second), len(frames) - resume_frame_of(frames, resume)))
    elif cfg.get('abort'):
        # One frame is cut by ABORT. A replay sends it again whole right after the cut, and
        # without one the next client frame follows.
        resent = 1 if cfg.get('replay') else 0
        aborted = [i for i, g in enumerate(got) if g['end'] == ref.T_ABORT]
        if len(aborted) != 1:
            errors.append('%d frames ended by ABORT, expected 1' % len(aborted))
            pairs = []
        else:
            a = aborted[0]
            cut = got[a]
            if cut['bytes'] != frames[a].data[:len(cut['bytes'])]:
                errors.append('aborted frame data differs')
            pairs = list(zip(got[:a], frames[:a])) + list(zip(got[a + 1:], frames[a + 1 - resent:]))
            # The replayed copy carries the E of its own START, which moved at the abort
            if resent and a + 1 < len(got) and \
                    ref.start_ack(got[a + 1]['start'])[1] == ref.start_ack(cut['start'])[1]:
                errors.append('replayed START carries the ACK %03x of its first copy' %
                              ref.start_ack(cut['start'])[1])
            if len(got) != len(frames) + resent:
                errors.append('%d frames with the aborted one, expected %d' %
                              (len(got), len(frames) + resent))
    elif falls:
        pairs = []
        fall_info = link_fall_check(rec, frames, beats, falls, got, errors)
    elif cfg.get('down'):
        # Frames cut or dropped while down must not appear as good frames
        pairs = []
        exp = list(frames)
        j = 0
        for g in got:
            while j < len(exp) and exp[j].data[:16] != g['bytes'][:min(16, len(exp[j].data))]:
                j += 1
            if j == len(exp):
                errors.append('frame at cycle %d not in the client order' % g['cycle'])
                break
            if g['end'] == ref.T_ERROR and g['end_cycle'] >= DOWN_FROM:
                j += 1
                continue
            pairs.append((g, exp[j]))
            j += 1
        dropped = len(frames) - len(got)
        if dropped <= 0:
            errors.append('no frame was dropped while the link was down')

        # While the link is down the client may only finish the frame it had open. Beats up to
        # the first one with an end are taken, none after it. The link state takes two
        # registers to reach tx_ready.
        taken = [(int(a[0]), int(a[1])) for a in rec['A'] if DOWN_FROM + 2 < int(a[0]) < DOWN_TO]
        ended = next((c for c, i in taken if beats[i]['eop']), None)
        late = [c for c, _ in taken if ended is None or c > ended]
        if late:
            errors.append('%d client beats taken while the link was down after the open frame, '
                          'first at cycle %d' % (len(late), late[0]))
    else:
        pairs = list(zip(got, expected_seq()))
        if not cfg.get('repeat') and len(got) != len(frames):
            errors.append('%d frames on the line, expected %d' % (len(got), len(frames)))
    ack_at = AckHistory(rec)
    acks_valid = sum(1 for g in got if ref.start_ack(g['start'])[0])
    for g in got:
        exp_valid, exp_ack = ack_at.before(g['cycle'] - ACK_TO_BEAT + 1)
        if ref.start_ack(g['start']) != (exp_valid, exp_ack if exp_valid else 0):
            errors.append('START ACK %s, expected %s from the E of the cycle its beat was formed, '
                          'at cycle %d' % (ref.start_ack(g['start']), (exp_valid, exp_ack),
                                           g['cycle']))
    for g, f in pairs:
        if (g['start'] >> 8) & 0xFFF != f.seq or (g['start'] >> 20) & 7 != f.cls or \
                (g['start'] >> 23) & 3 != f.replay or (g['start'] >> 38) & ((1 << 18) - 1):
            errors.append('START fields %x, expected sequence %d class %d replay %d at cycle %d'
                          % (g['start'], f.seq, f.cls, f.replay, g['cycle']))
        if g['end'] == ref.T_ERROR:
            if f.end_kind() != ref.T_ERROR:
                errors.append('unexpected ERROR end at cycle %d' % g['end_cycle'])
            n = min(len(f.data), len(g['bytes']), ref.CLIENT_MAX)
            if g['bytes'][:n] != f.data[:n]:
                errors.append('errored frame data differs at cycle %d' % g['cycle'])
        elif g['end'] >= ref.T_TERM0:
            if f.end_kind() != ref.T_TERM0:
                errors.append('frame with error mark ended by TERM at cycle %d' % g['cycle'])
            elif g['bytes'] != ref.line_frame(f.data):
                errors.append('frame bytes or FCS differ at cycle %d (len %d)' %
                              (g['cycle'], len(f.data)))
        else:
            errors.append('unexpected end type %d' % g['end'])
        if g.get('mark', 0) != int(f.ts):
            errors.append('time stamp mark wrong at cycle %d' % g['cycle'])
        if len(errors) > 20:
            break

    # Time stamps: tags in order, the counter of the cycle in which the START leaves the lanes
    ts_info = ''
    if not (cfg.get('reset') or cfg.get('down') or cfg.get('repeat') or cfg.get('abort') or falls):
        ts_frames = [f for f in frames if f.ts]
        counter = TimeCounter(rec)
        exp_ts = []
        fi = 0
        near = 0
        for fire in rec['F']:
            cycle, count, tnow = int(fire[0]), int(fire[1]), int(fire[2], 16)
            leave, changed = counter.advance(cycle, tnow, LANE_TX_LAT)
            near += count if changed else 0
            for _ in range(count):
                if fi < len(ts_frames):
                    exp_ts.append((ts_frames[fi].tag, leave, ts_frames[fi].replay))
                fi += 1
        if cfg.get('time_events'):
            ts_info = ' %d stamps across a counter change' % near
            if near == 0:
                errors.append('no stamp crossed a load or an increment change')
        got_ts = [(int(t[1], 16), int(t[2], 16), int(t[3])) for t in rec['T']]
        if fi != len(ts_frames):
            errors.append('%d fires for %d stamped frames' % (fi, len(ts_frames)))
        if got_ts != exp_ts:
            first = next((i for i, (g, e) in enumerate(zip(got_ts, exp_ts)) if g != e),
                         min(len(got_ts), len(exp_ts)))
            errors.append('TX stamps differ: %d got, %d expected, first at stamp %d: %s vs %s' %
                          (len(got_ts), len(exp_ts), first, got_ts[first:first + 1],
                           exp_ts[first:first + 1]))

    # Statistics events
    if not (cfg.get('reset') or cfg.get('down') or cfg.get('repeat') or cfg.get('abort') or falls):
        ev = [sum(int(s[1]) for s in rec['S']), sum(int(s[2]) for s in rec['S']),
              sum(int(s[3]) for s in rec['S']), sum(int(s[4]) for s in rec['S'])]
        good = [f for f in frames if f.end_kind() == ref.T_TERM0]
        exp = [len(good), sum(max(len(f.data), 60) + 4 for f in good),
               sum(1 for f in frames if f.err and not f.oversize),
               sum(1 for f in frames if f.oversize)]
        if ev != exp:
            errors.append('statistics events %s, expected %s' % (ev, exp))
        # Every frame that ends takes a size bin, whatever its status
        got_bins = [sum((int(s[6], 16) >> (2 * b)) & 3 for s in rec['S']) for b in range(7)]
        exp_bins = size_bins([f.dic_len() for f in frames])
        if got_bins != exp_bins:
            errors.append('size bins %s, expected %s' % (got_bins, exp_bins))

    # Latency from accept to the START word
    acc = {}
    for a in rec['A']:
        acc.setdefault(int(a[1]), int(a[0]))
    lat = []
    if not (cfg.get('reset') or cfg.get('down') or cfg.get('repeat') or cfg.get('abort') or falls):
        for g, f in pairs:
            if f.beat in acc:
                lat.append(g['cycle'] - acc[f.beat])
    info = ts_info + (fall_info if falls else '')
    if lat:
        info += ' START latency min %d max %d' % (min(lat), max(lat))
        if min(lat) < ref_lat_floor():
            errors.append('latency below the pipeline depth')
    if lat_out is not None:
        lat_out.extend(lat)
    if bursts and lat:
        quiet_cfg = dict(cfg)
        del quiet_cfg['bursts']
        quiet = []
        quiet_errors, _ = run_case(name + '_quiet', quiet_cfg, simv, workdir, seed, quiet)
        errors.extend('without slots: ' + e for e in quiet_errors)
        info += slot_latency_check(rec, lat, quiet, errors)

    # Rate and idle accounting at minimum gap
    if cfg.get('repeat'):
        ends = [(g['end_cycle'], f) for g, f in pairs]
        lo, hi = len(ends) // 10, len(ends) - len(ends) // 20
        bits = sum((len(ref.line_frame(f.data)) + 20) * 8 for _, f in ends[lo + 1:hi + 1])
        cycles = ends[hi][0] - ends[lo][0]
        rate = bits / cycles * 425e6 / 1e9
        slack = 2 * (ref.CLIENT_MAX + 24) * 8 / cycles * 0.425 if cfg['sizes'](
            random.Random(0)) > 1000 else 2 * 200 * 8 / cycles * 0.425
        info += ' MAC rate %.4f Gb/s over %d cycles (%d frames)' % (rate, cycles, hi - lo)
        if abs(rate - 400.0) > slack:
            errors.append('MAC rate %.4f Gb/s, tolerance %.4f' % (rate, slack))

        # Wait from a new E to the first START word that carries it. With frames back to back
        # it is at most one frame F plus 8 cycles: the bound of the message budget, F + 20,
        # less the retry unit's register (1) and the 11 cycles from the MAC to the lanes.
        frame_cycles = max((len(ref.line_frame(f.data)) + 20) / 117.65 for f in frames)
        ack_bound = math.ceil(frame_cycles) + 8
        starts = [g['cycle'] for g in got]
        ack_wait = 0
        for change, valid, _ in ack_at.changes[len(ack_at.changes) // 10:]:
            i = bisect.bisect_left(starts, change + ACK_TO_BEAT)
            if valid and i < len(starts) and ack_at.before(starts[i] - ACK_TO_BEAT + 1)[0]:
                ack_wait = max(ack_wait, starts[i] - change)
        info += ' ACK wait %d of %d cycles' % (ack_wait, ack_bound)
        if ack_wait > ack_bound:
            errors.append('a new E waited %d cycles for a START word, bound %d' % (ack_wait, ack_bound))
        # Idle words: each gap holds at most the deficit count, the rest paid the debt
        dic = 0
        expected_idles = 0
        observed = 0
        over = 0
        for i, (g, f) in enumerate(pairs[:-1]):
            s = dic + 4 + len(ref.line_frame(f.data)) % 8
            dic = s % 8
            expected_idles += s // 8
            gap = pairs[i + 1][0]['gap']
            observed += gap
            if gap > s // 8:
                over += 1
        debts = len(rec['M'])
        info += ' idles %d of %d, debt pulses %d, slot words %d' % (observed, expected_idles, debts,
                                                                    slot_words)
        if over:
            errors.append('%d gaps longer than the deficit idle count' % over)
        # Every marker and slot word is paid back, except what the share level and the
        # last beats leave owed at the end of the run
        paid = expected_idles - observed
        owed = 16 * debts + slot_words
        slack = 16 + (40 if cfg.get('wait') else 0) + (16 if slot_words else 0)
        if not (owed - slack <= paid <= owed + 2):
            errors.append('debt paid %d words for %d marker pulses and %d slot words' % (paid, debts,
                                                                                       slot_words))
        if parser.inner_idles:
            errors.append('%d filler idles at minimum gap' % parser.inner_idles)
    if idle:
        if got:
            errors.append('%d frames on a line without client frames' % len(got))
        info += idle_debt_check(rec, errors)
    if cfg.get('rate'):
        info += notice_rate_check(rec, pairs, bursts, errors)
    return errors, '%d frames, %d with an ACK%s' % (len(got), acks_valid, info)


# Words of debt that the share phase can leave between the model and the design
SHARE_SLACK = 2


def idle_debt_check(rec, errors):
    """Follow the debt of a line without frames against the share rule, cycle by cycle.

    A marker beat adds 16 words and a slot beat 4, both in the cycle after the testbench sees
    them. Every IDLE word of a beat pays one word in that same cycle while no message waits.
    While one waits, the words at every fourth count pay while 16 words or less are owed, and
    the words at every second count above that.
    """
    added = collections.Counter()
    idles = collections.Counter()
    for m in rec['M']:
        added[int(m[0])] += 16
    slot_beats = 0
    for b in rec['B']:
        cycle = int(b[0])
        ws = ref.beat_words(b[4], b[2])
        idles[cycle] += sum(1 for w, c in ws if c and (w & 0xF) == ref.T_IDLE)
        if int(b[1]):
            added[cycle] += 4
            slot_beats += 1
    waits = {int(w[0]): int(w[1]) for w in rec['Q']}
    logged = {int(d[0]): int(d[1]) for d in rec['D']}
    if not rec['B'] or not rec['M'] or not slot_beats:
        errors.append('no marker or slot debt on the idle line')
        return ''
    first, last = int(rec['B'][0][0]), int(rec['E'][0][0])
    model = dut = share = 0
    waiting = False
    worst = 0
    owed_since = None
    longest = 0
    off = 0
    for cycle in range(first, last + 1):
        dut = logged.get(cycle, dut)
        waiting = bool(waits.get(cycle, waiting))
        worst = max(worst, abs(dut - model))
        if abs(dut - model) > SHARE_SLACK:
            if not off:
                errors.append('debt %d words at cycle %d, the share rule leaves %d' % (dut, cycle, model))
            off += 1
        if model and owed_since is None:
            owed_since = cycle
        if not model and owed_since is not None:
            longest = max(longest, cycle - owed_since)
            owed_since = None
        n = idles[cycle]
        if waiting:
            step = 2 if model > 16 else 4
            pay = sum(1 for k in range(n) if (share + k) % step == step - 1)
            share = (share + n) % 4
        else:
            pay = n
        model = model - min(model, pay) + added[cycle]
    if off:
        errors.append('debt off the share rule by more than %d words in %d cycles' % (SHARE_SLACK, off))
    if dut:
        errors.append('%d words of debt still owed at the end of the idle line' % dut)
    return ' idle line: %d marker beats, %d slot beats, debt within %d words of the rule, ' \
           'longest debt %d cycles' % (len(rec['M']), slot_beats, worst, longest)


class AckHistory:
    """ACK input of the testbench in every cycle, from its change records."""

    def __init__(self, rec):
        self.changes = [(int(k[0]), int(k[1]), int(k[2], 16)) for k in rec['K']]
        self.at = [c for c, _, _ in self.changes]

    def before(self, cycle):
        """Value driven in the last change before the given cycle."""
        i = bisect.bisect_left(self.at, cycle)
        if i == 0:
            return ACK_RESET
        return self.changes[i - 1][1], self.changes[i - 1][2]


class TimeCounter:
    """Counter of the testbench: T(c+1) = T(c) + I(c), or the loaded value after a load in cycle c."""

    def __init__(self, rec):
        self.loads = {int(r[0]): int(r[1], 16) for r in rec['L']}
        self.steps = sorted((int(r[0]), int(r[1], 16)) for r in rec['I'])

    def incr(self, cycle):
        # A change logged in cycle c applies from cycle c + 1
        value = INCR
        for at, step in self.steps:
            if at >= cycle:
                break
            value = step
        return value

    def advance(self, cycle, value, count):
        """Counter value count cycles after cycle, and whether a load or an increment change fell in between."""
        changed = False
        for c in range(cycle, cycle + count):
            if c in self.loads:
                value = self.loads[c]
                changed = True
            else:
                value = (value + self.incr(c)) % (1 << 80)
            changed |= self.incr(c + 1) != self.incr(c)
        return value, changed


def link_fall_check(rec, frames, beats, falls, got, errors):
    """Frames taken before each link fall are sent whole, and frames that start after it dropped.

    Every frame of a beat taken while no client frame was open must be on the line, whole and
    in order, because tx_ready is high then only while the link is up. A frame that starts in
    a beat that ends an open frame is sent if the link was up at its take and dropped and
    counted otherwise. The MAC registers its link input, so a beat taken in cycle k is judged
    by the link input sampled in cycle k - 1.
    """
    changes = sorted((int(n[0]), int(n[1])) for n in rec['N'])
    edges = [c for c, _ in changes]

    def up(cycle):
        i = bisect.bisect_right(edges, cycle)
        return True if i == 0 else bool(changes[i - 1][1])

    # Client frame open ahead of each beat
    open_before = []
    is_open = False
    for b in beats:
        open_before.append(is_open)
        for s in range(8):
            if b['sop'] >> s & 1:
                is_open = True
            if b['eop'] >> s & 1:
                is_open = False

    taken = {}
    for a in rec['A']:
        taken.setdefault(int(a[1]), int(a[0]))
    missing = [f for f in frames if f.beat not in taken]
    if missing:
        errors.append('%d frames never taken' % len(missing))
    sent = [f for f in frames if f.beat in taken and
            (not open_before[f.beat] or up(taken[f.beat] - 1))]
    dropped = len(frames) - len(missing) - len(sent)
    if len(got) != len(sent):
        errors.append('%d frames on the line, expected %d' % (len(got), len(sent)))
    for g, f in zip(got, sent):
        if g['end'] < ref.T_TERM0 or g['bytes'] != ref.line_frame(f.data):
            errors.append('frame at cycle %d is not the frame of the beat taken in cycle %d' %
                          (g['cycle'], taken[f.beat]))
            break
    counted = sum(int(s[5]) for s in rec['S'])
    if counted != dropped:
        errors.append('%d frames counted as dropped, expected %d' % (counted, dropped))

    # Phase of each fall against the last take before the MAC first sees it: 0 for a beat
    # passed straight on in the cycle before, else the cycles since the take of the beat held
    held = {int(h[0]) for h in rec['H']}
    takes = sorted(taken.values())
    phases = collections.Counter()
    for cycle, value in changes:
        judged = cycle + 1
        i = bisect.bisect_left(takes, judged)
        if value or not i:
            continue
        if judged in held:
            phases[judged - takes[i - 1]] += 1
        elif takes[i - 1] == cycle and cycle + 1 not in held:
            phases[0] += 1
    made = len([c for c, value in changes if not value])
    if made != falls['count']:
        errors.append('%d link falls made, expected %d' % (made, falls['count']))
    absent = [d for d in range(4) if not phases[d]]
    if absent:
        errors.append('no link fall at phase %s' % ' or '.join(str(d) for d in absent))
    return ' %d falls, %d frames dropped, falls at phases %s' % (
        made, dropped, ', '.join('%d: %d' % (d, phases[d]) for d in sorted(phases)))


def slot_latency_check(rec, lat, quiet, errors):
    """Frames taken while NACK slot beats are placed must leave no later than without them.

    The word buffer is sized so that the frames of the same run without slot beats meet the TX
    latency, waiting behind a full buffer and a marker beat.
    """
    bursts = 0
    last = None
    for b in rec['B']:
        cycle, slot = int(b[0]), int(b[1])
        if not slot:
            continue
        if last is None or cycle - last > SLOT_GAP:
            bursts += 1
        last = cycle
    if not bursts or not quiet:
        errors.append('no slot burst, or no run without them')
        return ''
    bound = max(quiet)
    late = [n for n in lat if n > bound]
    if late:
        errors.append('%d frames waited up to %d cycles with slot bursts, at most %d without' %
                      (len(late), max(late), bound))
    return ', %d slot bursts, max %d cycles without them' % (bursts, bound)


# Cycles after a marker pulse within which its debt may still be owed
MARKER_CLEAR = 150


def notice_rate_check(rec, pairs, bursts, errors):
    """Line words between notices against the words of the frames sent and their gaps.

    Each window runs from the START word of the last frame sent before one notice to that of
    the last frame sent before the next one. The line carries 16 words in every beat, marker
    beats included. By the debt rule every marker and slot word is repaid from the IDLE words
    of the deficit idle count. At minimum gap 60-byte frames leave an IDLE word every 1.4
    cycles and the mix one about every 6 cycles, so the 32 words of a NACK are repaid long
    before the next notice, 592 cycles on, and a marker's 16 words within MARKER_CLEAR cycles. A window therefore holds exactly the
    words of its frames and their deficit IDLE words, and every word more is MAC rate lost.
    """
    # Line position of each beat, with a marker beat in the request slot of each pulse
    slots = sorted([int(b[0]) for b in rec['B']] + [int(m[0]) + 2 for m in rec['M']])
    if len(set(slots)) != len(slots):
        errors.append('a marker pulse and a beat share a line slot')
        return ''
    slot_of = {c: i for i, c in enumerate(slots)}
    markers = sorted(int(m[0]) for m in rec['M'])

    # Words of each frame and its deficit IDLE words, from the start of the run
    dic = 0
    before = [0]
    for _, f in pairs:
        n = len(ref.line_frame(f.data))
        total = dic + 4 + n % 8
        dic = total % 8
        before.append(before[-1] + n // 8 + 2 + total // 8)
    starts = [g['cycle'] for g, _ in pairs]

    def position(i):
        g = pairs[i][0]
        return 16 * slot_of[g['cycle']] + g['pos']

    # Window ends ahead of each notice and clear of a marker debt, from the second notice on
    ends = []
    notice = bursts['at'] - SLOT_NOTICE + bursts['every']
    last = int(rec['E'][0][0]) - 100
    while notice < last:
        i = bisect.bisect_left(starts, notice) - 1
        m = bisect.bisect_right(markers, notice) - 1
        if i > 0 and (m < 0 or notice - markers[m] > MARKER_CLEAR):
            ends.append(i)
        notice += bursts['every']
    if len(ends) < 2:
        errors.append('no two window ends between notices')
        return ''
    lost = []
    for a, b in zip(ends, ends[1:]):
        lost.append(position(b) - position(a) - (before[b] - before[a]))
    a, b = ends[0], ends[-1]
    words = position(b) - position(a)
    rate = 400.0 * (before[b] - before[a]) / words
    worse = [n for n in lost if n]
    if worse:
        errors.append('%d of %d windows carried %d line words more than their frames and gaps, '
                      'most %d; MAC rate %.3f Gb/s' % (len(worse), len(lost), sum(worse),
                                                       max(worse, key=abs), rate))
    return ', %d windows between notices over %d frames and %d line words: MAC rate %.3f Gb/s, ' \
           '%d words lost' % (len(lost), b - a, words, rate, sum(lost))


def size_bins(lengths):
    edges = [64, 127, 255, 511, 1023, 1518, 1 << 20]
    bins = [0] * 7
    for n in lengths:
        bins[next(i for i, e in enumerate(edges) if n <= e)] += 1
    return bins


def resume_frame_of(frames, beat):
    for i, f in enumerate(frames):
        if f.beat == beat:
            return i
    return len(frames)


def ref_lat_floor():
    return 5


def main():
    cases = dict(CASES)
    if len(sys.argv) > 3:
        cases.update(ALONE_CASES)
    bd_case_runner.main_for('mtx', cases, run_case, 1000)


if __name__ == '__main__':
    main()
