"""Radio-unit frames of the distributed build, the combiner and the expected results."""

import numpy as np

from . import arith as A
from . import tlm
from . import vec as V

NRU = 4
ANT_PER_RU = 16
KIND_G = 0
KIND_Z = 1
MANT_W = 16
EXP_MAX = 31

# G word of one subcarrier: exponent, then the diagonals and the off-diagonal
# parts, each at its own width
G_EXP_W = 5
G_DIAG_W = 17
G_OFF_W = 18
G_DIAG_LSB = 8
G_OFF_LSB = G_DIAG_LSB + 8 * G_DIAG_W
G_ENTRIES = 8 + A.NOFF
G_BEATS_PER_K = 18
G_WORD_W = 64 * G_BEATS_PER_K
Z_BEATS_PER_K = 4

OFF_U = np.array([u for u, _ in A.OFF_PAIRS])
OFF_V = np.array([v for _, v in A.OFF_PAIRS])


# Partial sums of one radio unit

def antennas(unit):
    return slice(ANT_PER_RU * unit, ANT_PER_RU * (unit + 1))


def partial_gram(h_re, h_im, unit):
    """The 36 entries of the unit's Gram matrix per subcarrier, [N, 36] each part."""
    hr = np.asarray(h_re, dtype=np.int64)[:, antennas(unit), :]
    hi = np.asarray(h_im, dtype=np.int64)[:, antennas(unit), :]
    g_re = np.einsum("kau,kav->kuv", hr, hr) + np.einsum("kau,kav->kuv", hi, hi)
    g_im = np.einsum("kau,kav->kuv", hr, hi) - np.einsum("kau,kav->kuv", hi, hr)
    diag = np.einsum("kuu->ku", g_re)
    ent_re = np.concatenate([diag, g_re[:, OFF_U, OFF_V]], axis=1)
    ent_im = np.concatenate([np.zeros_like(diag), g_im[:, OFF_U, OFF_V]], axis=1)
    return ent_re, ent_im


def partial_mf(h_re, h_im, y_re, y_im, unit):
    """The unit's z[k][u] = sum over its antennas of conj(h) y, [N, 8] each part."""
    hr = np.asarray(h_re, dtype=np.int64)[:, antennas(unit), :]
    hi = np.asarray(h_im, dtype=np.int64)[:, antennas(unit), :]
    yr = np.asarray(y_re, dtype=np.int64)[:, antennas(unit)]
    yi = np.asarray(y_im, dtype=np.int64)[:, antennas(unit)]
    z_re = np.einsum("kau,ka->ku", hr, yr) + np.einsum("kau,ka->ku", hi, yi)
    z_im = np.einsum("kau,ka->ku", hr, yi) - np.einsum("kau,ka->ku", hi, yr)
    return z_re, z_im


# Frame exponents and mantissas

def mantissas(x, e):
    """rnd(x, e), e a scalar or one exponent per subcarrier (the first axis)."""
    x = np.asarray(x, dtype=np.int64)
    e = np.asarray(e, dtype=np.int64)
    if e.ndim:
        e = e.reshape(e.shape + (1,) * (x.ndim - e.ndim))
    return V.rnd_any(x, e)


def fits(x, e):
    m = mantissas(x, e)
    return bool(np.all((m >= -(1 << (MANT_W - 1))) & (m < (1 << (MANT_W - 1)))))


def check_exponent(e):
    top = int(np.max(e)) if np.size(e) else 0
    if top > EXP_MAX:
        raise tlm.CaseError("frame exponent {} above {}".format(top, EXP_MAX))


def frame_exponent(parts, extra=0):
    """Smallest e_r at which every rounded part of the frame fits in 16 bits, plus extra.

    We start one below the bitlen estimate, because -2^15 still fits, and
    step up, because rnd can carry a value up to 2^15.
    """
    top = max(int(np.max(np.abs(p))) if np.size(p) else 0 for p in parts)
    e = max(0, A.bitlen(top) - MANT_W)
    while not all(fits(p, e) for p in parts):
        e += 1
    e += extra
    check_exponent(e)
    return e


def g_fit(diag, off_re, off_im, e):
    """Subcarriers whose rounded diagonals fit 17 unsigned bits and off-diagonal parts 18 signed bits."""
    d = mantissas(diag, e)
    ok = np.all((d >= 0) & (d < (1 << G_DIAG_W)), axis=1)
    for part in (off_re, off_im):
        m = mantissas(part, e)
        ok &= np.all((m >= -(1 << (G_OFF_W - 1))) & (m < (1 << (G_OFF_W - 1))), axis=1)
    return ok


def g_exponents(ent_re, ent_im, extra=0):
    """Smallest e_r(k) per subcarrier at which the G entries fit their fields, plus extra.

    extra is a scalar or one addition per subcarrier. The bitlen estimate is
    one low at most, so we step up where rnd carries.
    """
    ent_re = np.asarray(ent_re, dtype=np.int64)
    ent_im = np.asarray(ent_im, dtype=np.int64)
    diag, off_re, off_im = ent_re[:, :8], ent_re[:, 8:], ent_im[:, 8:]
    if np.any(diag < 0):
        raise tlm.CaseError("negative partial G diagonal")
    top_d = np.max(diag, axis=1)
    top_o = np.max(np.maximum(np.abs(off_re), np.abs(off_im)), axis=1)
    e = np.maximum(0, np.maximum(V.bitlen(top_d) - G_DIAG_W, V.bitlen(top_o) - G_OFF_W))
    while True:
        ok = g_fit(diag, off_re, off_im, e)
        if np.all(ok):
            break
        e = np.where(ok, e, e + 1)
    e = e + np.asarray(extra, dtype=np.int64)
    check_exponent(e)
    return e


# Frame words

def header(kind, tag, blk, exponent):
    return (kind & 3) | ((tag & 0xF) << 4) | ((blk & 0xF) << 8) | ((exponent & 0x1F) << 16)


def split_header(word):
    return dict(kind=word & 3, tag=(word >> 4) & 0xF, blk=(word >> 8) & 0xF, exp=(word >> 16) & 0x1F,
                zero=word >> 21)


def pack_pairs(m_re, m_im):
    """Payload beats from mantissas [N, V] (V even), two complex values per beat."""
    re = np.asarray(m_re, dtype=np.int64).reshape(-1, 2) & 0xFFFF
    im = np.asarray(m_im, dtype=np.int64).reshape(-1, 2) & 0xFFFF
    words = re[:, 0] | (im[:, 0] << 16) | (re[:, 1] << 32) | (im[:, 1] << 48)
    return [int(w) for w in words.astype(np.uint64)]


def unpack_pairs(words, per_k):
    w = np.array(words, dtype=np.uint64).astype(np.int64) if len(words) else np.zeros(0, dtype=np.int64)

    def field(shift):
        x = (w >> shift) & 0xFFFF
        return np.where(x >= 0x8000, x - 0x10000, x)

    re = np.stack([field(0), field(32)], axis=1).reshape(-1, per_k)
    im = np.stack([field(16), field(48)], axis=1).reshape(-1, per_k)
    return re, im


def g_fields():
    """(first bit, width, signed) of the G word's fields: exponent, 8 diagonals, then re and im of 28 off-diagonals."""
    fields = [(0, G_EXP_W, False)]
    fields += [(G_DIAG_LSB + G_DIAG_W * u, G_DIAG_W, False) for u in range(8)]
    for o in range(A.NOFF):
        fields += [(G_OFF_LSB + 2 * G_OFF_W * o, G_OFF_W, True),
                   (G_OFF_LSB + 2 * G_OFF_W * o + G_OFF_W, G_OFF_W, True)]
    return fields


G_FIELDS = g_fields()


def pack_g(e, m_re, m_im):
    """The 18 beats of each subcarrier's word from its exponent and mantissas."""
    m_re = np.asarray(m_re, dtype=np.int64)
    m_im = np.asarray(m_im, dtype=np.int64)
    n = m_re.shape[0]
    values = [np.asarray(e, dtype=np.int64) + np.zeros(n, dtype=np.int64)]
    values += [m_re[:, u] for u in range(8)]
    for o in range(A.NOFF):
        values += [m_re[:, 8 + o], m_im[:, 8 + o]]
    bits = np.zeros((n, G_WORD_W), dtype=np.uint8)
    for (lsb, width, _), v in zip(G_FIELDS, values):
        shifts = np.arange(width, dtype=np.int64)
        bits[:, lsb:lsb + width] = (v[:, None] >> shifts[None, :]) & 1
    words = np.packbits(bits, axis=1, bitorder="little").reshape(-1).view("<u8")
    return [int(w) for w in words]


def unpack_g(words):
    """Exponents [N] and mantissas [N, 36] of a G payload, as the combiner reads them."""
    w = np.array([int(x) for x in words], dtype="<u8").reshape(-1, G_BEATS_PER_K)
    bits = np.unpackbits(w.view(np.uint8), axis=1, bitorder="little").astype(np.int64)
    values = []
    for lsb, width, signed in G_FIELDS:
        v = np.sum(bits[:, lsb:lsb + width] << np.arange(width, dtype=np.int64)[None, :], axis=1)
        if signed:
            v = np.where(v >= 1 << (width - 1), v - (1 << width), v)
        values.append(v)
    e = values[0]
    diag = np.stack(values[1:9], axis=1)
    off_re = np.stack(values[9::2], axis=1)
    off_im = np.stack(values[10::2], axis=1)
    m_re = np.concatenate([diag, off_re], axis=1)
    m_im = np.concatenate([np.zeros_like(diag), off_im], axis=1)
    return m_re, m_im, e


def g_frame(ent_re, ent_im, tag, extra=0):
    """Header and payload of a G frame, and the exponent of each subcarrier."""
    e = g_exponents(ent_re, ent_im, extra)
    return [header(KIND_G, tag, 0, 0)] + pack_g(e, mantissas(ent_re, e), mantissas(ent_im, e)), e


def z_frame(z_re, z_im, tag, blk, extra=0):
    e = frame_exponent([z_re, z_im], extra)
    return [header(KIND_Z, tag, blk, e)] + pack_pairs(mantissas(z_re, e), mantissas(z_im, e)), e


def payload_beats(kind, n):
    return (G_BEATS_PER_K if kind == KIND_G else Z_BEATS_PER_K) * n


def received(kind, words):
    """Mantissas and exponent of a frame's payload: per subcarrier for G, the header's for z."""
    if kind == KIND_G:
        return unpack_g(words[1:])
    m_re, m_im = unpack_pairs(words[1:], 8)
    return m_re, m_im, split_header(words[0])["exp"]


# Combiner

def combine(frames):
    """Sum four units' mantissas at the largest exponent.

    frames is a list of (m_re, m_im, e_r), e_r a scalar (z) or one exponent
    per subcarrier (G). Returns the sums and the common exponent, a scalar or
    per subcarrier, the value being sum * 2^e.
    """
    top = np.max(np.stack([np.asarray(e, dtype=np.int64) for _, _, e in frames]), axis=0)
    s_re = sum(mantissas(m_re, top - e) for m_re, _, e in frames)
    s_im = sum(mantissas(m_im, top - e) for _, m_im, e in frames)
    return s_re, s_im, top


def normalize_g(c_re, c_im, e, mask):
    """Block exponent and G mantissas of a combined G frame, as the central build's normalize step.

    e is the combined exponent, one for the frame or one per subcarrier.
    """
    c_re = np.asarray(c_re, dtype=np.int64)
    c_im = np.asarray(c_im, dtype=np.int64)
    e = np.asarray(e, dtype=np.int64)
    shift = e[:, None] if e.ndim else e
    g_re = c_re << shift
    g_im = c_im << shift
    act = np.array([(mask >> u) & 1 for u in range(8)], dtype=bool)
    diag = g_re[:, :8]
    top = np.max(np.where(act[None, :], diag, 0), axis=1)
    s = np.minimum(A.S_MAX, np.maximum(0, V.bitlen(top) - A.G_TOP))
    sc = s[:, None]
    gd = V.sat(V.rnd_any(diag, sc), 18)
    go_re = V.sat(V.rnd_any(g_re[:, 8:], sc), 18)
    go_im = V.sat(V.rnd_any(g_im[:, 8:], sc), 18)
    return dict(gd=gd, go_re=go_re, go_im=go_im, s=s)


def scale_z(c_re, c_im, e, s):
    sc = np.asarray(s, dtype=np.int64)[:, None] + A.Z_OFFSET
    z_re = np.asarray(c_re, dtype=np.int64) << e
    z_im = np.asarray(c_im, dtype=np.int64) << e
    return V.sat(V.rnd_any(z_re, sc), 18), V.sat(V.rnd_any(z_im, sc), 18)


# Frames of a received stream

class Frame:
    def __init__(self, unit, index, words):
        self.unit = unit
        self.index = index
        self.words = words
        self.head = split_header(words[0])
        self.payload = words[1:]

    @property
    def kind(self):
        return self.head["kind"]

    def key(self):
        if self.kind == KIND_G:
            return (KIND_G, self.head["tag"], 0)
        return (KIND_Z, self.head["tag"], self.head["blk"])


def split_frames(unit, beats):
    """Frames of one unit's stream of (last, data) beats, cut at TLAST."""
    frames = []
    words = []
    for last, data in beats:
        words.append(int(data))
        if last:
            frames.append(Frame(unit, len(frames), words))
            words = []
    if words:
        raise tlm.CaseError("stream of unit {} ends without TLAST".format(unit))
    return frames


# Whole distributed build

def run(pushes, streams, late=()):
    """Model one distributed case.

    pushes are four-word descriptor tuples, streams four lists of (last,
    data) beats, and late the set of (unit, frame index) that the timing of
    the case makes late (held back or stalled beyond LATE_TIMEOUT). Every
    other frame is taken as in time.
    """
    res = tlm.Result()
    cnt = dict(ERR_DESC=0, ERR_ANT=0, ERR_CHAN=0, SLOTS_DONE=0)
    for name in ("RU_LATE", "RU_FRAME"):
        for r in range(NRU):
            cnt["{}{}".format(name, r)] = 0
    for name in ("LLR_SAT", "PIVOT"):
        for u in range(8):
            cnt["{}{}".format(name, u)] = 0

    def bump(name, inc=1):
        cnt[name] = min(tlm.CNT_MAX, cnt[name] + inc)

    slots = []
    for words in pushes:
        desc = tlm.Descriptor.from_words(*words)
        if desc.valid():
            desc.tag = len(slots) % 16
            slots.append(desc)
            res.rejected.append(False)
        else:
            bump("ERR_DESC")
            res.rejected.append(True)
    res.slots = slots
    if len(slots) > 16:
        raise tlm.CaseError("the combiner model tells slots apart by tag, so at most 16 slots")

    # expected frame order
    order = []
    for si, desc in enumerate(slots):
        order.append((KIND_G, desc.tag, 0, si))
        for b in range(desc.nblk):
            order.append((KIND_Z, desc.tag, b, si))
    position = {entry[:3]: i for i, entry in enumerate(order)}
    late = set(late)

    frames = [split_frames(r, streams[r]) for r in range(NRU)]
    head = [0] * NRU
    gram = [None] * len(slots)
    zms = [dict() for _ in slots]
    erased_blocks = set()
    frame_log = []

    def header_ok(frame, si):
        if frame.kind not in (KIND_G, KIND_Z):
            return False
        if frame.kind == KIND_Z:
            tag_slot = next((i for i in range(si, len(slots)) if slots[i].tag == frame.head["tag"]), si)
            return frame.head["blk"] < slots[tag_slot].nblk
        return True

    for pos, (kind, tag, blk, si) in enumerate(order):
        desc = slots[si]
        here = [None] * NRU
        for r in range(NRU):
            while head[r] < len(frames[r]):
                frame = frames[r][head[r]]
                if not header_ok(frame, si):
                    bump("RU_FRAME{}".format(r))
                    frame_log.append((r, frame.index, "bad header"))
                    head[r] += 1
                    continue
                where = position.get(frame.key())
                if where is None:
                    raise tlm.CaseError("unit {} frame {} names no queued slot".format(r, frame.index))
                if where < pos:
                    frame_log.append((r, frame.index, "stale, discarded"))
                    head[r] += 1
                    continue
                if where == pos:
                    here[r] = frame
                break

        # The z frames of an erased slot are still checked, and a unit that
        # misses one of them is counted late again.
        failed = kind == KIND_Z and gram[si] is None
        for r in range(NRU):
            if here[r] is None or (r, here[r].index) in late:
                bump("RU_LATE{}".format(r))
                failed = True
                frame_log.append((r, here[r].index if here[r] else -1, "late"))
            elif len(here[r].payload) != payload_beats(kind, desc.n):
                bump("RU_FRAME{}".format(r))
                failed = True
                frame_log.append((r, here[r].index, "length"))
        for r in range(NRU):
            if here[r] is not None:
                head[r] += 1
        if failed:
            if kind == KIND_Z:
                erased_blocks.add((si, blk))
            continue

        parts = [received(kind, here[r].words) for r in range(NRU)]
        c_re, c_im, e = combine(parts)
        if kind == KIND_G:
            gram[si] = normalize_g(c_re, c_im, e, desc.mask)
        else:
            zms[si][blk] = scale_z(c_re, c_im, e, gram[si]["s"])

    for r in range(NRU):
        for frame in frames[r][head[r]:]:
            where = position.get(frame.key()) if header_ok(frame, len(slots) - 1) else None
            if where is None:
                raise tlm.CaseError("unit {} frame {} after the last slot".format(r, frame.index))
            frame_log.append((r, frame.index, "stale, discarded"))

    # blocks in order, with detection per slot
    blocks = []
    for si, desc in enumerate(slots):
        live = [b for b in range(desc.nblk) if (si, b) not in erased_blocks]
        out = None
        if live:
            zr = np.stack([zms[si][b][0] for b in live])
            zi = np.stack([zms[si][b][1] for b in live])
            out = tlm.detect(desc, gram[si], zr, zi)
        for b in range(desc.nblk):
            entry = dict(slot=si, tag=desc.tag, blk=b, erased=b not in live)
            if b in live:
                i = live.index(b)
                entry["llr"] = out["llr"][i]
                entry["gamma"] = [int(v) for v in out["gamma"][i]]
                entry["rho"] = [int(v) for v in out["rho"][i]]
                entry["pivots"] = [int(v) for v in out["pivots"][i]]
                entry["sat"] = [int(v) for v in out["sat"][i]]
                entry["s"] = [int(v) for v in gram[si]["s"]]
            blocks.append(entry)

    for b in blocks:
        desc = slots[b["slot"]]
        tuser = (int(b["erased"]) << 8) | (b["tag"] << 4) | b["blk"]
        for u in range(8):
            if not (desc.mask >> u) & 1:
                continue
            nbeats = desc.n * 2 * (desc.mods[u] + 1) // 8
            if b["erased"]:
                words = np.zeros(nbeats, dtype=np.uint64)
            else:
                words = tlm.llr_words(b["llr"][u])
            for j, w in enumerate(words):
                res.llr.append((u, tuser, int(j == nbeats - 1), int(w)))
        if not b["erased"]:
            res.status.append((b["tag"], b["blk"], b["gamma"], b["rho"]))
            for u in range(8):
                bump("LLR_SAT{}".format(u), b["sat"][u])
                bump("PIVOT{}".format(u), b["pivots"][u])
    bump("SLOTS_DONE", len(slots))
    res.blocks = blocks
    res.counters = cnt
    res.frame_log = frame_log
    res.gram = gram
    return res
