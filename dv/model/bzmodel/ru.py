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
G_ENTRIES = 8 + A.NOFF
G_BEATS_PER_K = G_ENTRIES // 2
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


# Frame exponent and mantissas

def mantissas(x, e):
    return V.rnd_any(np.asarray(x, dtype=np.int64), e)


def fits(x, e):
    m = mantissas(x, e)
    return bool(np.all((m >= -(1 << (MANT_W - 1))) & (m < (1 << (MANT_W - 1)))))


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
    if e > EXP_MAX:
        raise tlm.CaseError("frame exponent {} above {}".format(e, EXP_MAX))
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


def g_frame(ent_re, ent_im, tag, extra=0):
    e = frame_exponent([ent_re, ent_im], extra)
    return [header(KIND_G, tag, 0, e)] + pack_pairs(mantissas(ent_re, e), mantissas(ent_im, e)), e


def z_frame(z_re, z_im, tag, blk, extra=0):
    e = frame_exponent([z_re, z_im], extra)
    return [header(KIND_Z, tag, blk, e)] + pack_pairs(mantissas(z_re, e), mantissas(z_im, e)), e


def payload_beats(kind, n):
    return (G_BEATS_PER_K if kind == KIND_G else Z_BEATS_PER_K) * n


# Combiner

def combine(frames):
    """Sum four units' mantissas at the largest exponent.

    frames is a list of (m_re, m_im, e_r). Returns the sums and the common
    exponent, the value being sum * 2^e.
    """
    top = max(e for _, _, e in frames)
    s_re = sum(mantissas(m_re, top - e) for m_re, _, e in frames)
    s_im = sum(mantissas(m_im, top - e) for _, m_im, e in frames)
    return s_re, s_im, top


def normalize_g(c_re, c_im, e, mask):
    """Block exponent and G mantissas of a combined G frame, as the central build's normalize step."""
    g_re = np.asarray(c_re, dtype=np.int64) << e
    g_im = np.asarray(c_im, dtype=np.int64) << e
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

        parts = []
        per_k = G_ENTRIES if kind == KIND_G else 8
        for r in range(NRU):
            m_re, m_im = unpack_pairs(here[r].payload, per_k)
            parts.append((m_re, m_im, here[r].head["exp"]))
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
