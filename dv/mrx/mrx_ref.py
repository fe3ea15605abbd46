"""Reference model of MAC receive, from the word stream it is given."""
import collections
import os
import sys
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'mtx'))
import mtx_ref as ref  # noqa: E402

ST_OK, ST_FCS, ST_LENGTH, ST_POISON, ST_RETRY, ST_ERROR = range(6)
FRAME_MIN = 64
FRAME_MAX = 9216
_C = ref.include_constants('bd_defs.vh', 'bd_lane.vh', 'bd_fcor.vh', 'bd_pcs.vh', 'bd_cdc.vh',
                           'bd_mrx.vh')
PATH_LAT = _C['BD_LANE_RX_LAT'] + _C['BD_FCOR_AGE_BASE'] + _C['BD_PCS_RX_LAT'] + _C['BD_CDC_LAT']
PATH_LAT_BYP = (_C['BD_LANE_RX_LAT'] + _C['BD_FCOR_AGE_BASE_BYP'] + _C['BD_PCS_RX_LAT'] +
                _C['BD_CDC_LAT'])
GOOD_RESIDUE = 0x2144DF1C


def parse_input(rec):
    beats = []
    for r in rec:
        beats.append(dict(cycle=int(r[0]), valid=int(r[1]), first=int(r[4]), byp=int(r[5]),
                          poison=int(r[6]), age=int(r[7], 16), time=int(r[8], 16),
                          words=ref.beat_words(r[10], r[9]), verdicts=[]))

    # A bypass beat is held for a fixed delay, so a verdict counts for a first beat that came
    # up to that delay before it
    hold = _C['BD_MRX_BYP_DELAY']
    j = 0
    for r in rec:
        if int(r[2]):
            cyc = int(r[0])
            while beats[j]['cycle'] < cyc - hold:
                j += 1
            beats[j]['verdicts'].append(int(r[3]))
    return beats


class Model:
    def __init__(self, incr):
        self.incr = incr
        self.reset()

    def reset(self):
        self.frames = []
        self.msgs = []
        self.acks = []
        self.verdicts = collections.deque()
        self.cw_bad = False
        self.cur = None
        self.empty = 0
        self.msg_drop = 0
        self.msg_drop_at = []

    def end(self, status, cycle):
        f = self.cur
        self.cur = None
        if not f['bytes']:
            self.empty += 1
            return
        if status == ST_OK:
            if len(f['bytes']) < FRAME_MIN:
                status = ST_LENGTH
            elif zlib.crc32(f['bytes']) != GOOD_RESIDUE:
                status = ST_FCS
        f['status'] = status
        f['end_cycle'] = cycle
        self.frames.append(f)

    def add(self, data, cycle, sofs):
        f = self.cur
        if not f['bytes']:
            f['stamp'] = sofs[0] < 2
            sofs[0] += 1
        # A frame is cut at the maximum length, before the first byte past it
        if len(f['bytes']) >= FRAME_MAX:
            f['cut'] = True
            self.end(ST_LENGTH, cycle)
            return
        f['bytes'] += data

    def beat(self, b):
        self.verdicts.extend(b['verdicts'])
        if not b['valid']:
            return
        if b['byp'] and b['first']:
            self.cw_bad = bool(self.verdicts.popleft()) if self.verdicts else False
        cyc = b['cycle']
        sofs = [0]
        ack = None
        for q in range(4):
            poisoned = (b['poison'] >> q) & 1 or (b['byp'] and self.cw_bad)
            got_msg = False
            for w, c in b['words'][4 * q:4 * q + 4]:
                t = w & 0xF
                if poisoned:
                    if self.cur is not None:
                        self.end(ST_POISON, cyc)
                    continue
                if not c:
                    if self.cur is not None:
                        self.add(w.to_bytes(8, 'little'), cyc, sofs)
                elif t == ref.T_START:
                    if self.cur is not None:
                        self.end(ST_LENGTH, cyc)
                    if ref.start_ack(w)[0]:
                        ack = ref.start_ack(w)[1]
                    age = (b['age'] >> (3 * q)) & 7
                    self.cur = {'bytes': b'', 'cls': (w >> 20) & 7, 'seq': (w >> 8) & 0xFFF,
                                'replay': (w >> 23) & 3,
                                'time': b['time'] - ((PATH_LAT_BYP if b['byp'] else PATH_LAT) +
                                                     age) * self.incr,
                                'start_cycle': cyc}
                elif t >= ref.T_TERM0:
                    if self.cur is not None:
                        n = t - ref.T_TERM0
                        if n:
                            self.add(((w >> 8) & ((1 << (8 * n)) - 1)).to_bytes(n, 'little'),
                                     cyc, sofs)
                        if self.cur is not None:
                            self.end(ST_OK, cyc)
                elif t == ref.T_ABORT:
                    if self.cur is not None:
                        self.end(ST_RETRY, cyc)
                elif t == ref.T_MSG:
                    if got_msg:
                        self.msg_drop += 1
                        self.msg_drop_at.append(cyc)
                    else:
                        got_msg = True
                        self.msgs.append((cyc, (w >> 8) & ((1 << 48) - 1)))
                elif t in (ref.T_IDLE, ref.T_SLOT):
                    pass
                elif self.cur is not None:
                    self.end(ST_ERROR, cyc)
        # The last accepted START word with its valid bit set passes its ACK on
        if ack is not None:
            self.acks.append((cyc, ack))


def parse_output(rec, reset_cycle=None):
    """Frames on the RX client bus, with bus rule violations."""
    frames = []
    errors = []
    cur = None
    stamps = {}
    for t in rec['T']:
        cyc = int(t[0])
        for i in range(2):
            if int(t[1 + 3 * i]):
                stamps[(cyc, int(t[2 + 3 * i]))] = int(t[3 + 3 * i], 16)
    for o in rec['O']:
        cyc = int(o[0])
        if reset_cycle is not None and cyc > reset_cycle and cur is not None and \
                cur['cycle'] <= reset_cycle:
            cur = None
        sop, eop, empty = int(o[1], 16), int(o[2], 16), int(o[3], 16)
        cls, status, seq, data = int(o[4], 16), int(o[5], 16), int(o[6], 16), int(o[7], 16)
        replay = int(o[8], 16)
        if bin(sop).count('1') > 2 or bin(eop).count('1') > 2:
            errors.append('more than two sop or eop at cycle %d' % cyc)
        for s in range(8):
            seg = ((data >> (128 * s)) & ((1 << 128) - 1)).to_bytes(16, 'little')
            if (sop >> s) & 1:
                if cur is not None:
                    errors.append('sop inside a frame at cycle %d' % cyc)
                cur = {'bytes': b'', 'cls': (cls >> (3 * s)) & 7, 'seq': (seq >> (12 * s)) & 0xFFF,
                       'replay': (replay >> (2 * s)) & 3,
                       'cycle': cyc, 'stamp': stamps.pop((cyc, s), None)}
            if cur is None:
                continue
            if (eop >> s) & 1:
                cur['bytes'] += seg[:16 - ((empty >> (4 * s)) & 0xF)]
                cur['status'] = (status >> (3 * s)) & 7
                cur['end_cycle'] = cyc
                frames.append(cur)
                cur = None
            else:
                cur['bytes'] += seg
    if stamps:
        errors.append('%d stamps without a frame start' % len(stamps))
    return frames, errors
