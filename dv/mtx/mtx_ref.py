"""Reference model of the MAC word format and the client TX bus."""
import collections
import os
import random
import re
import zlib

T_IDLE, T_START, T_ERROR, T_ABORT, T_MSG, T_FAULT, T_SLOT, T_TERM0 = 1, 2, 3, 4, 5, 6, 7, 8
CLIENT_MAX = 9212
PAD_LEN = 60
SEGS = 8
SEG = 16
MASK64 = (1 << 64) - 1


def include_constants(*names):
    """Integer localparams of the project include files, by name."""
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'rtl', 'include')
    values = {}
    for name in names:
        with open(os.path.join(root, name)) as fh:
            for m in re.finditer(r'localparam\s+integer\s+(\w+)\s*=\s*([^;]+);', fh.read()):
                try:
                    values[m.group(1)] = int(eval(m.group(2), {}, dict(values)))
                except (NameError, SyntaxError):
                    pass
    return values


def crc8_check(word):
    """Check field over word bits 8..55, MSB-first register."""
    crc = 0xFF
    for i in range(8, 56):
        fb = ((crc >> 7) & 1) ^ ((word >> i) & 1)
        crc = ((crc << 1) & 0xFF) ^ (0x07 if fb else 0)
    return crc


def ctrl_word(wtype, payload=0):
    return (payload << 8 | wtype) & MASK64


def start_word(seq, cls, replay=0, ack=0, ack_valid=0):
    w = ctrl_word(T_START, seq | cls << 12 | replay << 15 | ack << 17 | ack_valid << 29)
    return w | crc8_check(w) << 56


def start_ack(word):
    """ACK valid bit [37] and ACK field [36:25] of a START word."""
    return (word >> 37) & 1, (word >> 25) & 0xFFF


def msg_word(kind, fields):
    w = ctrl_word(T_MSG, kind | fields << 4)
    return w | crc8_check(w) << 56


def line_frame(data):
    """Padded frame with FCS, as the MAC sends it."""
    padded = data + bytes(max(0, PAD_LEN - len(data)))
    return padded + zlib.crc32(padded).to_bytes(4, 'little')


def frame_words(fbytes, seq=0, cls=0, replay=0, ack=0, ack_valid=0):
    """START, data words, TERMn for a frame that already holds its FCS."""
    words = [(start_word(seq, cls, replay, ack, ack_valid), 1)]
    full = len(fbytes) // 8
    for i in range(full):
        words.append((int.from_bytes(fbytes[8 * i:8 * i + 8], 'little'), 0))
    n = len(fbytes) % 8
    tail = int.from_bytes(fbytes[8 * full:], 'little')
    words.append((ctrl_word(T_TERM0 + n, tail), 1))
    return words


class Frame:
    def __init__(self, data, cls=0, err=False, ts=False, tag=0, seq=0, replay=0):
        self.data = data
        self.cls = cls
        self.err = err
        self.ts = ts
        self.tag = tag
        self.seq = seq
        self.replay = replay

    @property
    def oversize(self):
        return len(self.data) > CLIENT_MAX

    def end_kind(self):
        return T_ERROR if (self.err or self.oversize) else T_TERM0

    def dic_len(self):
        """Length the deficit idle count sees for this frame."""
        lc = len(self.data)
        if self.oversize:
            k = CLIENT_MAX // SEG
            lc = min(SEG * (k + 1), lc)
        return max(lc, PAD_LEN) + 4


def random_frames(rng, count, sizes, err_pct=0, ts_pct=0, over_pct=0):
    frames = []
    for i in range(count):
        if rng.randrange(100) < over_pct:
            n = rng.randint(CLIENT_MAX + 1, CLIENT_MAX + 40)
        else:
            n = sizes(rng)
        data = bytes(rng.getrandbits(8) for _ in range(n)) if n < 256 else rng.randbytes(n)
        frames.append(Frame(data, cls=rng.randrange(8), err=rng.randrange(100) < err_pct,
                            ts=rng.randrange(100) < ts_pct, tag=rng.getrandbits(16)))
    return frames


def pack_beats(frames, rng, gap_pct=0):
    """Client beats obeying the bus rules: at most two sop and two eop a beat."""
    beats = []
    cur = None

    def new_beat():
        return {'data': bytearray(128), 'sop': 0, 'eop': 0, 'err': 0, 'empty': 0, 'cls': 0,
                'ts': 0, 'tag': 0, 'seq': 0, 'replay': 0}

    seg = SEGS
    sops = eops = 0
    for f in frames:
        nseg = (len(f.data) + SEG - 1) // SEG
        if seg < SEGS and rng.randrange(100) < gap_pct:
            seg += rng.randint(1, 3)
        for k in range(nseg):
            third_end = eops == 2 and seg + nseg <= SEGS
            if seg >= SEGS or (k == 0 and (sops == 2 or third_end)):
                cur = new_beat()
                beats.append(cur)
                seg = 0
                sops = eops = 0
            chunk = f.data[SEG * k:SEG * k + SEG]
            cur['data'][SEG * seg:SEG * seg + len(chunk)] = chunk
            if k == 0:
                f.beat = len(beats) - 1
                cur['sop'] |= 1 << seg
                cur['cls'] |= f.cls << (3 * seg)
                cur['ts'] |= int(f.ts) << seg
                cur['tag'] |= f.tag << (16 * seg)
                cur['seq'] |= f.seq << (12 * seg)
                cur['replay'] |= f.replay << (2 * seg)
                sops += 1
            if k == nseg - 1:
                cur['eop'] |= 1 << seg
                cur['empty'] |= (SEG - len(chunk)) << (4 * seg)
                cur['err'] |= int(f.err) << seg
                eops += 1
            seg += 1
    return beats


def beat_hex(b, retry=False):
    """Client beat as hex, with the per-segment sequence and replay fields when asked."""
    v = int.from_bytes(bytes(b['data']), 'little')
    v |= b['sop'] << 1024 | b['eop'] << 1032 | b['err'] << 1040 | b['empty'] << 1048
    v |= b['cls'] << 1080 | b['ts'] << 1104 | b['tag'] << 1112
    if not retry:
        return '%0310x' % v
    v |= b['seq'] << 1240 | b['replay'] << 1336
    return '%0338x' % v


def fill_unused_retry(beats, rng):
    """Put noise in the sequence and replay fields of segments without a start."""
    for b in beats:
        for seg in range(SEGS):
            if not (b['sop'] >> seg) & 1:
                b['seq'] |= rng.getrandbits(12) << (12 * seg)
                b['replay'] |= rng.getrandbits(2) << (2 * seg)


def parse_log(path):
    """Split a testbench log into its record kinds."""
    rec = collections.defaultdict(list)
    with open(path) as fh:
        for line in fh:
            parts = line.split()
            if parts:
                rec[parts[0]].append(parts[1:])
    return rec


def beat_words(words_hex, ctrl_hex):
    v = int(words_hex, 16)
    ctrl = int(ctrl_hex, 16)
    return [((v >> (64 * w)) & MASK64, (ctrl >> w) & 1) for w in range(16)]


class LineParser:
    """Frames from a MAC word stream, with the idle count between them."""

    def __init__(self):
        self.frames = []
        self.errors = []
        self.cur = None
        self.gap_idles = 0
        self.inner_idles = 0

    def word(self, cycle, pos, w, c, msgs_ok=False):
        wtype = w & 0xF
        if not c:
            if self.cur is None:
                self.errors.append('data word outside a frame at cycle %d' % cycle)
            else:
                self.cur['bytes'] += w.to_bytes(8, 'little')
            return
        payload = w >> 8
        if wtype == T_IDLE or (msgs_ok and wtype == T_MSG):
            if self.cur is None:
                self.gap_idles += 1
            else:
                self.inner_idles += 1
            return
        if wtype == T_SLOT:
            self.errors.append('SLOT word out of place at cycle %d word %d' % (cycle, pos))
            return
        if wtype == T_START:
            if self.cur is not None:
                self.errors.append('START inside a frame at cycle %d' % cycle)
            if crc8_check(w) != (w >> 56):
                self.errors.append('bad START check at cycle %d' % cycle)
            self.cur = {'start': w, 'bytes': b'', 'cycle': cycle, 'gap': self.gap_idles,
                        'pos': pos}
            self.gap_idles = 0
            return
        if self.cur is None:
            self.errors.append('end word %x outside a frame at cycle %d' % (w, cycle))
            return
        if wtype >= T_TERM0:
            n = wtype - T_TERM0
            if payload >> (8 * n):
                self.errors.append('TERM payload past its bytes at cycle %d' % cycle)
            self.cur['bytes'] += (payload & ((1 << (8 * n)) - 1)).to_bytes(n, 'little')
        elif payload:
            self.errors.append('nonzero payload in type %d at cycle %d' % (wtype, cycle))
        self.cur['end'] = wtype
        self.cur['end_cycle'] = cycle
        self.frames.append(self.cur)
        self.cur = None
