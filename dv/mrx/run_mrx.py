#!/usr/bin/env python3
"""Run the MAC receive cases against the reference model."""
import os
import random
import sys
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'scripts'))
import bd_case_runner  # noqa: E402
import mrx_ref as mref  # noqa: E402
from mrx_ref import ref  # noqa: E402

INCR = 0x0002_5A5A
T = ref


def good_frame(rng, n):
    body = rng.randbytes(n - 4)
    return body + zlib.crc32(body).to_bytes(4, 'little')


def frame_stream(rng, count, kinds):
    """Line words for a list of frame kinds, with idles and messages between and inside."""
    words = []
    for i in range(count):
        kind = rng.choice(kinds)
        if kind == 'small':
            fb = good_frame(rng, rng.randint(64, 200))
        elif kind == 'mixed':
            fb = good_frame(rng, rng.choice([rng.randint(64, 300), rng.randint(300, 9216)]))
        elif kind == 'fcs':
            fb = bytearray(good_frame(rng, rng.randint(64, 130)))
            fb[rng.randrange(len(fb))] ^= 1 << rng.randrange(8)
            fb = bytes(fb)
        elif kind == 'runt':
            fb = rng.randbytes(rng.randint(1, 63))
        elif kind == 'over':
            fb = rng.randbytes(rng.randint(9217, 9300))
        elif kind == 'long':
            fb = good_frame(rng, rng.randint(9217, 9516))
        elif kind == 'max':
            fb = good_frame(rng, 9216)
        else:
            fb = good_frame(rng, rng.randint(64, 400))
        # Most START words carry an ACK; the others leave the valid bit clear, some of them
        # over a nonzero field, which must not count
        fw = T.frame_words(fb, seq=rng.getrandbits(12), cls=rng.randrange(8),
                           replay=rng.randrange(4), ack=rng.getrandbits(12),
                           ack_valid=int(rng.randrange(4) != 0))
        if kind == 'abort':
            cut = rng.randint(1, len(fw) - 1)
            fw = fw[:cut] + [(T.ctrl_word(T.T_ABORT), 1)]
        elif kind == 'error':
            cut = rng.randint(1, len(fw) - 1)
            fw = fw[:cut] + [(T.ctrl_word(T.T_ERROR), 1)]
        elif kind == 'noend':
            fw = fw[:rng.randint(1, len(fw) - 1)]
        elif kind == 'empty':
            fw = [fw[0], (T.ctrl_word(T.T_TERM0), 1)]
        elif kind == 'badcheck':
            # The PCS turns a START whose check failed into an ERROR word in a poisoned block
            fw = [(T.ctrl_word(T.T_ERROR), 1, 'poison')] + fw[1:]
        # Scatter idles and messages through the frame
        out = []
        for wd in fw:
            while rng.randrange(100) < 8:
                if rng.randrange(2):
                    out.append((T.ctrl_word(T.T_IDLE), 1))
                else:
                    out.append((T.msg_word(rng.randint(1, 4), rng.getrandbits(44)), 1))
            out.append(wd)
        words += out
        words += [(T.ctrl_word(T.T_IDLE), 1)] * rng.choice([0, 0, 1, 2])
    return words


def burst_stream(rng, bursts):
    """Stretches of good frames, each followed by a burst of short frames at minimum gaps.

    Runts of 1 to 15 bytes take two or three words, so up to eight frames start in a line
    beat. Runts and 64-byte frames carry their number in the first byte and in the START
    sequence field, so a repeated, reordered or spliced frame cannot pass for another.
    """
    words = []
    number = 0
    for _ in range(bursts):
        words += frame_stream(rng, rng.randint(10, 30), ['small', 'mixed', 'mixed'])
        for _ in range(rng.randint(50, 60)):
            kind = rng.choice(['runt', 'runt', 'runt', 'empty', 'min'])
            if kind == 'runt':
                fb = bytes([number & 0xFF]) + rng.randbytes(rng.randint(0, 14))
            elif kind == 'min':
                body = bytes([number & 0xFF]) + rng.randbytes(59)
                fb = body + zlib.crc32(body).to_bytes(4, 'little')
            else:
                fb = b''
            words += T.frame_words(fb, seq=number & 0xFFF, cls=rng.randrange(8),
                                   replay=rng.randrange(4), ack=rng.getrandbits(12),
                                   ack_valid=int(rng.randrange(4) != 0))
            number += 1
    return words


def dense_lines(rng, beats):
    """Beats packed with empty frames, back-to-back STARTs and message words.

    A beat holds up to sixteen empty frames (each START ends the one before it), or up to
    three dropped message words in each of its four blocks.
    """
    lines = []
    for _ in range(beats):
        pick = rng.randrange(4)
        if pick == 0:
            ws = [(T.start_word(rng.getrandbits(12), rng.randrange(8)), 1),
                  (T.ctrl_word(T.T_TERM0), 1)] * 8
        elif pick == 1:
            ws = [(T.start_word(rng.getrandbits(12), rng.randrange(8)), 1)] * 16
        elif pick == 2:
            ws = [(T.msg_word(rng.randint(1, 4), rng.getrandbits(44)), 1) for _ in range(16)]
        else:
            ws = []
            for _ in range(16):
                if rng.randrange(3):
                    ws.append((T.msg_word(rng.randint(1, 4), rng.getrandbits(44)), 1))
                elif rng.randrange(4) == 0:
                    ws.append((T.start_word(rng.getrandbits(12), rng.randrange(8)), 1))
                else:
                    ws.append((T.ctrl_word(T.T_TERM0 + rng.randrange(8), rng.getrandbits(56)), 1))
        lines.append(dict(valid=1, words=ws, poison=0, first=0, byp=0, age=rng.getrandbits(12)))
        if rng.randrange(3) == 0:
            lines.append(dict(valid=0))
    return lines


def match_lossy(got, expect):
    """Pair the delivered frames with the sent ones when whole frames may be lost.

    Every delivered frame must be the next sent frame still unmatched, exact, or cut short
    with length error status. Returns the errors and the counts of exact, cut and lost
    frames.
    """
    errors = []
    whole = cut = lost = 0
    e = 0
    for g in got:
        while e < len(expect):
            x = expect[e]
            same = (g['cls'], g['seq'], g['replay']) == (x['cls'], x['seq'], x['replay'])
            if same and g['bytes'] == x['bytes'] and g['status'] == x['status']:
                whole += 1
                break
            if same and g['status'] == mref.ST_LENGTH and len(g['bytes']) < len(x['bytes']) \
                    and x['bytes'].startswith(g['bytes']):
                cut += 1
                break
            lost += 1
            e += 1
        if e == len(expect):
            errors.append('frame of %d bytes at cycle %d is repeated, out of order or mixed' %
                          (len(g['bytes']), g['cycle']))
            return errors, whole, cut, lost
        x = expect[e]
        if x.get('stamp') and g['stamp'] != x['time'] & ((1 << 80) - 1):
            errors.append('RX stamp %s, expected %x at cycle %d' %
                          (g['stamp'] and hex(g['stamp']), x['time'], g['cycle']))
        if len(errors) > 20:
            break
        e += 1
    lost += len(expect) - e
    return errors, whole, cut, lost


def pack_lines(rng, words, valid_pct, poison_pct, byp_section):
    """Beats of sixteen words, at most one message a block, with poison and verdicts."""
    lines = []
    i = 0
    beat_no = 0
    while i < len(words):
        if rng.randrange(100) >= valid_pct:
            lines.append(dict(valid=0))
            continue
        ws = []
        msg_blocks = set()
        poison_words = set()
        while len(ws) < 16:
            if i < len(words):
                wd = words[i]
                if len(wd) > 2:
                    poison_words.add(len(ws) // 4)
                    wd = wd[:2]
                if wd[1] and wd[0] & 0xF == T.T_MSG and len(ws) // 4 in msg_blocks:
                    wd = (T.ctrl_word(T.T_IDLE), 1)
                if wd[1] and wd[0] & 0xF == T.T_MSG:
                    msg_blocks.add(len(ws) // 4)
                ws.append(wd)
                i += 1
            else:
                ws.append((T.ctrl_word(T.T_IDLE), 1))
        poison = sum(1 << q for q in range(4) if rng.randrange(1000) < poison_pct or
                     q in poison_words)
        byp = byp_section[0] <= beat_no < byp_section[1]
        first = beat_no % 5 == 0
        if byp and first:
            lines.append(dict(valid=0, vvalid=1, vbad=int(rng.randrange(100) < 15)))
        lines.append(dict(valid=1, words=ws, poison=poison, first=int(first), byp=int(byp),
                          age=rng.getrandbits(12)))
        beat_no += 1
    return lines


def line_hex(ln):
    v = ln.get('valid', 0) << 1063 | ln.get('vvalid', 0) << 1062 | ln.get('vbad', 0) << 1061
    if ln.get('valid'):
        words = sum(w << (64 * k) for k, (w, c) in enumerate(ln['words']))
        ctrl = sum(c << k for k, (w, c) in enumerate(ln['words']))
        v |= words << 37 | ctrl << 21 | ln['poison'] << 17 | ln['first'] << 16 | ln['byp'] << 15
        v |= ln['age'] << 3
    return '%0266x' % v


CASES = {
    'directed': dict(count=1500, kinds=['small', 'mixed', 'fcs', 'runt', 'over', 'max', 'abort',
                                        'error', 'noend', 'empty', 'badcheck'], valid=85,
                     poison=10, byp=(400, 900)),
    'twofcs': dict(count=800, kinds=['fcs'], valid=100, poison=0, byp=(0, 0)),
    'poison': dict(count=600, kinds=['small', 'mixed'], valid=90, poison=60, byp=(100, 700)),
    'reset': dict(count=1200, kinds=['small', 'mixed', 'fcs', 'runt'], valid=90, poison=5,
                  byp=(0, 0), reset=1500),
    'loop': dict(loop=True, count=900, valid=90, slot=5, msg=20, mk=5),
    'loopfull': dict(loop=True, count=3000, valid=100, slot=2, msg=30, mk=13, small=True),
    'burst': dict(bursts=30, lossy=True),
    'burstpoison': dict(bursts=20, lossy=True, poison=20, byp=(200, 800)),
    'oversize': dict(count=120, kinds=['long', 'max', 'small'], valid=95, poison=0, byp=(0, 0)),
    'dense': dict(dense=400),
}


# Cycles from a beat at the MAC input to its last segment on the client bus: the word classes
# are registered (1), delineation writes the segment buffer (1), the buffer forms the output
# beat (1), the FCS check takes two stages (2) and the bus is registered (1).
PIPE_DEPTH = 6


def in_flight(frames, reset_cycle):
    """Frames whose end entered before the reset but cannot have left the bus by then.

    A reset loses every frame whose end has not reached the client bus. A frame ends on the bus
    no earlier than PIPE_DEPTH cycles after its end word entered, and no earlier than the cycle
    after the frame two ahead of it, because a bus cycle carries at most two frame ends. The
    testbench asserts the reset at the start of the reset cycle, so the last cycle that can
    deliver is the one before it.
    """
    leave = []
    for i, f in enumerate(frames):
        t = f['end_cycle'] + PIPE_DEPTH
        if i >= 2:
            t = max(t, leave[i - 2] + 1)
        leave.append(t)
    return sum(1 for t in leave if t >= reset_cycle)


def run_case(name, cfg, simv, workdir, seed):
    rng = random.Random(seed)
    stim = os.path.join(workdir, name + '.hex')
    log = os.path.join(workdir, name + '.log')
    args = [simv, '+stim=' + stim, '+out=' + log, '+max_cycles=400000',
            '+verilator+rand+reset+2', '+verilator+seed+%d' % (seed % 1000 + 1)]
    frames = None
    if cfg.get('loop'):
        sizes = (lambda r: r.randint(1, 130)) if cfg.get('small') else \
            (lambda r: r.choice([r.randint(1, 200), r.randint(200, 9212)]))
        frames = ref.random_frames(rng, cfg['count'], sizes, err_pct=3, over_pct=1)
        beats = ref.pack_beats(frames, rng, 5)
        with open(stim, 'w') as fh:
            for b in beats:
                fh.write(ref.beat_hex(b) + '\n')
        args += ['+loop=1', '+lines=%d' % len(beats), '+valid_pct=%d' % cfg['valid'],
                 '+slot_pct=%d' % cfg['slot'], '+msg_pct=%d' % cfg['msg'],
                 '+mk_log2=%d' % cfg['mk']]
    else:
        if cfg.get('dense'):
            lines = dense_lines(rng, cfg['dense'])
        elif cfg.get('lossy'):
            lines = pack_lines(rng, burst_stream(rng, cfg['bursts']), 100, cfg.get('poison', 0),
                               cfg.get('byp', (0, 0)))
        else:
            words = frame_stream(rng, cfg['count'], cfg['kinds'])
            lines = pack_lines(rng, words, cfg['valid'], cfg['poison'], cfg['byp'])
        with open(stim, 'w') as fh:
            for ln in lines:
                fh.write(line_hex(ln) + '\n')
        args += ['+lines=%d' % len(lines)]
        if cfg.get('reset'):
            args += ['+reset_at=%d' % cfg['reset']]
    errors, rec = bd_case_runner.simulate(args, log, ref.parse_log)
    if rec is None:
        return errors, 'stopped early'
    overflows = len(rec['X'])
    if not cfg.get('lossy'):
        for x in rec['X']:
            errors.append('buffer ' + ' '.join(x))

    # Reference from the logged input stream, restarted at a reset
    reset_cycle = int(rec['R'][0][0]) if rec['R'] else None
    model = mref.Model(INCR)
    pre = None
    for b in mref.parse_input(rec['I']):
        if reset_cycle is not None and pre is None and b['cycle'] > reset_cycle:
            pre = (model.frames, model.msgs)
            model.reset()
        model.beat(b)
    got, bus_err = mref.parse_output(rec, reset_cycle)
    errors += bus_err
    expect = model.frames
    if pre is not None:
        got_pre = [g for g in got if g['cycle'] <= reset_cycle]
        got = [g for g in got if g['cycle'] > reset_cycle]
        for g, e in zip(got_pre, pre[0]):
            if g['bytes'] != e['bytes'] or g['status'] != e['status']:
                errors.append('frame before the reset differs at cycle %d' % g['cycle'])
                break
        may_lose = in_flight(pre[0], reset_cycle)
        if len(pre[0]) - len(got_pre) > may_lose or len(got_pre) > len(pre[0]):
            errors.append('%d frames before the reset, expected %d less up to %d in flight' %
                          (len(got_pre), len(pre[0]), may_lose))
    if cfg.get('lossy'):
        # Frames may be lost whole to overflow, so the statistics follow the delivered frames
        lossy_errors, whole, cut, lost = match_lossy(got, expect)
        errors += lossy_errors
        print('  %s: %d frames exact, %d cut, %d lost, %d overflow cycles' %
              (name, whole, cut, lost, overflows), flush=True)
        if not lost or not overflows:
            errors.append('the bursts lost no frame to overflow (%d overflow cycles)' % overflows)
        expect = got
    elif len(got) != len(expect):
        errors.append('%d frames out, expected %d' % (len(got), len(expect)))
    lat = []
    for g, e in zip(got, expect if not cfg.get('lossy') else []):
        if g['bytes'] != e['bytes']:
            errors.append('frame bytes differ at cycle %d (%d vs %d bytes)' %
                          (g['cycle'], len(g['bytes']), len(e['bytes'])))
        if g['status'] != e['status']:
            errors.append('status %d, expected %d at cycle %d' %
                          (g['status'], e['status'], g['end_cycle']))
        if g['cls'] != e['cls'] or g['seq'] != e['seq'] or g['replay'] != e['replay']:
            errors.append('class, sequence or replay count differs at cycle %d' % g['cycle'])
        if e.get('stamp'):
            if g['stamp'] != e['time'] & ((1 << 80) - 1):
                errors.append('RX stamp %s, expected %x at cycle %d' %
                              (g['stamp'] and hex(g['stamp']), e['time'], g['cycle']))
        lat.append(g['end_cycle'] - e['end_cycle'])
        if len(errors) > 20:
            break

    # Messages, statistics and dropped empty frames
    last = int(rec['E'][0][0]) if rec['E'] else 1 << 40
    got_msgs = [int(m[2], 16) for m in rec['M'] if (reset_cycle is None or
                int(m[0]) > reset_cycle + 1) and int(m[0]) <= last - 2]
    exp_msgs = [m for c, m in model.msgs if c <= last - 3]
    if got_msgs != exp_msgs:
        errors.append('%d messages out, expected %d' % (len(got_msgs), len(exp_msgs)))

    # START ACKs, one a beat, leave in the same cycle as the messages of their beat
    acks_out = [(int(k[0]), int(k[1], 16)) for k in rec['K'] if (reset_cycle is None or
                int(k[0]) > reset_cycle + 1) and int(k[0]) <= last - 2]
    acks_in = [(c, a) for c, a in model.acks if c <= last - 3]
    got_acks = [a for _, a in acks_out]
    if got_acks != [a for _, a in acks_in]:
        first = next((i for i, (g, e) in enumerate(zip(acks_out, acks_in)) if g[1] != e[1]),
                     min(len(acks_out), len(acks_in)))
        errors.append('%d START ACKs out, expected %d, first difference at %d: %s vs %s' %
                      (len(acks_out), len(acks_in), first, acks_out[first:first + 1],
                       acks_in[first:first + 1]))
    elif got_msgs == exp_msgs:
        msg_out = {}
        msgs_out = [int(m[0]) for m in rec['M'] if (reset_cycle is None or
                    int(m[0]) > reset_cycle + 1) and int(m[0]) <= last - 2]
        for (c, _), out in zip([m for m in model.msgs if m[0] <= last - 3], msgs_out):
            msg_out[c] = out
        together = 0
        for (c, _), (out, _) in zip(acks_in, acks_out):
            if c in msg_out:
                together += 1
                if msg_out[c] != out:
                    errors.append('START ACK of the beat at cycle %d left at %d, its messages at %d'
                                  % (c, out, msg_out[c]))
                    break
        if exp_msgs and acks_in and not together:
            errors.append('no beat carried both a message and a START ACK')
    if pre is None:
        st = [0] * 6
        for s in rec['S']:
            st[0] += int(s[1])
            for k in range(1, 6):
                st[k] += int(s[2 + k])
        ex = [sum(1 for e in expect if e['status'] == k) for k in range(6)]
        if st != ex:
            errors.append('status events %s, expected %s' % (st, ex))
        good = [len(e['bytes']) for e in expect if e['status'] == mref.ST_OK]
        got_bytes = sum(int(s[2]) for s in rec['S'])
        got_bins = [sum((int(s[8]) >> (2 * b)) & 3 for s in rec['S']) for b in range(7)]
        edges = [64, 127, 255, 511, 1023, 1518, 1 << 20]
        exp_bins = [0] * 7
        # Every frame that ends is binned by size, except an aborted one and a runt or oversize one
        for e in expect:
            n = len(e['bytes'])
            if e['status'] != mref.ST_RETRY and mref.FRAME_MIN <= n <= mref.FRAME_MAX:
                exp_bins[next(i for i, edge in enumerate(edges) if n <= edge)] += 1
        if got_bytes != sum(good) or got_bins != exp_bins:
            errors.append('good bytes %d and bins %s, expected %d and %s' %
                          (got_bytes, got_bins, sum(good), exp_bins))
        # Length errors split into undersize and oversize frames
        got_split = [sum(int(x[k]) for x in rec['L']) for k in (1, 2)]
        lens = [len(e['bytes']) for e in expect if e['status'] == mref.ST_LENGTH]
        exp_split = [sum(1 for n in lens if n < mref.FRAME_MIN),
                     sum(1 for e in expect if e.get('cut'))]
        if got_split != exp_split:
            errors.append('undersize and oversize events %s, expected %s' % (got_split, exp_split))
        empties = sum(int(d[2]) for d in rec['D'])
        if empties != model.empty:
            errors.append('%d empty frames counted, expected %d' % (empties, model.empty))
        # Drops count in the cycle after their beat, like the messages
        drops = sum(int(d[1]) for d in rec['D'] if int(d[0]) <= last - 2)
        exp_drops = sum(1 for c in model.msg_drop_at if c <= last - 3)
        if drops != exp_drops:
            errors.append('%d message words dropped, expected %d' % (drops, exp_drops))
    two_fcs = 0
    for o in rec['O']:
        eop, status = int(o[2], 16), int(o[5], 16)
        if sum(1 for s in range(8) if (eop >> s) & 1 and (status >> (3 * s)) & 7 == 1) == 2:
            two_fcs += 1

    # End to end against the client frames
    if frames is not None:
        sent = [f for f in frames]
        if len(got) != len(sent):
            errors.append('loopback delivered %d of %d frames' % (len(got), len(sent)))
        for g, f in zip(got, sent):
            if f.end_kind() == T.T_TERM0:
                if g['bytes'] != T.line_frame(f.data) or g['status'] != mref.ST_OK:
                    errors.append('loopback frame differs at cycle %d' % g['cycle'])
            elif g['status'] != mref.ST_ERROR:
                errors.append('loopback errored frame status %d' % g['status'])
            if g['cls'] != f.cls:
                errors.append('loopback class differs')
            if len(errors) > 20:
                break
    status_mix = [sum(1 for e in expect if e['status'] == k) for k in range(6)]
    info = '%d frames (ok %d fcs %d len %d poison %d retry %d error %d), %d msgs, %d ACKs' % (
        len(got), *status_mix, len(got_msgs), len(got_acks))
    if lat:
        info += ', end latency min %d max %d' % (min(lat), max(lat))
    if two_fcs:
        info += ', %d beats with two FCS errors' % two_fcs
    return errors, info


def main():
    bd_case_runner.main_for('mrx', CASES, run_case, 2000)


if __name__ == '__main__':
    main()
