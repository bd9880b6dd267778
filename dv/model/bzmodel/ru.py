"""Radio-unit frames of the distributed build, the combiner and the expected results."""

import numpy as np

from . import arith as A
from . import tlm
from . import vec as V

NRU = 4
ANT_PER_RU = 16
KIND_G = 0
KIND_Z = 1
EXP_W = 5
EXP_MAX = 31

# Word of one subcarrier in a frame: the exponent in bits 4:0, then the
# entries from bit 8 on. G has the diagonals and the off-diagonal parts, z the
# real and imaginary part of each user.
MANT_LSB = 8
G_DIAG_W = 17
G_OFF_W = 18
Z_PART_W = 18
G_BEATS_PER_K = 18
Z_BEATS_PER_K = 5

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


def fit(parts, e):
    """Subcarriers whose rounded parts all fit, parts being (values [N, V], width, signed)."""
    ok = np.ones(np.shape(parts[0][0])[0], dtype=bool)
    for x, width, signed in parts:
        m = mantissas(x, e)
        low, high = (-(1 << (width - 1)), 1 << (width - 1)) if signed else (0, 1 << width)
        ok &= np.all((m >= low) & (m < high), axis=1)
    return ok


def exponents(parts, extra=0):
    """Smallest exponent per subcarrier at which every rounded part fits its field, plus extra.

    We start from the bitlen estimate, which can be low by one for a signed
    field and where rnd carries out of the field, and step up. extra is a
    scalar or one addition per subcarrier.
    """
    e = 0
    for x, width, _ in parts:
        top = np.max(np.abs(np.asarray(x, dtype=np.int64)), axis=1)
        e = np.maximum(e, V.bitlen(top) - width)
    e = np.maximum(e, 0)
    while True:
        ok = fit(parts, e)
        if np.all(ok):
            break
        e = np.where(ok, e, e + 1)
    e = e + np.asarray(extra, dtype=np.int64)
    if np.size(e) and int(np.max(e)) > EXP_MAX:
        raise tlm.CaseError("frame exponent {} above {}".format(int(np.max(e)), EXP_MAX))
    return e


def g_parts(ent_re, ent_im):
    ent_re = np.asarray(ent_re, dtype=np.int64)
    ent_im = np.asarray(ent_im, dtype=np.int64)
    if np.any(ent_re[:, :8] < 0):
        raise tlm.CaseError("negative partial G diagonal")
    return [(ent_re[:, :8], G_DIAG_W, False), (ent_re[:, 8:], G_OFF_W, True), (ent_im[:, 8:], G_OFF_W, True)]


def g_exponents(ent_re, ent_im, extra=0):
    return exponents(g_parts(ent_re, ent_im), extra)


def z_exponents(z_re, z_im, extra=0):
    return exponents([(z_re, Z_PART_W, True), (z_im, Z_PART_W, True)], extra)


# Frame words

def header(kind, tag, blk, exponent=0):
    return (kind & 3) | ((tag & 0xF) << 4) | ((blk & 0xF) << 8) | ((exponent & 0x1F) << 16)


def split_header(word):
    return dict(kind=word & 3, tag=(word >> 4) & 0xF, blk=(word >> 8) & 0xF, exp=(word >> 16) & 0x1F,
                zero=word >> 21)


def word_fields(kind):
    """(first bit, width, signed) of each field of a subcarrier's word, the exponent first.

    G: eight diagonals, then real and imaginary part of the 28 off-diagonals.
    z: real and imaginary part of the eight users.
    """
    fields = [(0, EXP_W, False)]
    if kind == KIND_G:
        fields += [(MANT_LSB + G_DIAG_W * u, G_DIAG_W, False) for u in range(8)]
        base = MANT_LSB + 8 * G_DIAG_W
        for o in range(A.NOFF):
            fields += [(base + 2 * G_OFF_W * o, G_OFF_W, True), (base + 2 * G_OFF_W * o + G_OFF_W, G_OFF_W, True)]
    else:
        for u in range(8):
            fields += [(MANT_LSB + 2 * Z_PART_W * u, Z_PART_W, True),
                       (MANT_LSB + 2 * Z_PART_W * u + Z_PART_W, Z_PART_W, True)]
    return fields


FIELDS = {KIND_G: word_fields(KIND_G), KIND_Z: word_fields(KIND_Z)}
BEATS_PER_K = {KIND_G: G_BEATS_PER_K, KIND_Z: Z_BEATS_PER_K}


def field_values(kind, m_re, m_im):
    """Mantissas [N, V] in the order of the word's fields, without the exponent."""
    if kind == KIND_G:
        values = [m_re[:, u] for u in range(8)]
        for o in range(A.NOFF):
            values += [m_re[:, 8 + o], m_im[:, 8 + o]]
        return values
    values = []
    for u in range(8):
        values += [m_re[:, u], m_im[:, u]]
    return values


def pack_words(kind, e, m_re, m_im):
    """Payload beats of a frame from its exponents [N] and mantissas [N, V]."""
    m_re = np.asarray(m_re, dtype=np.int64)
    m_im = np.asarray(m_im, dtype=np.int64)
    n = m_re.shape[0]
    values = [np.asarray(e, dtype=np.int64) + np.zeros(n, dtype=np.int64)] + field_values(kind, m_re, m_im)
    bits = np.zeros((n, 64 * BEATS_PER_K[kind]), dtype=np.uint8)
    for (lsb, width, _), v in zip(FIELDS[kind], values):
        shifts = np.arange(width, dtype=np.int64)
        bits[:, lsb:lsb + width] = (v[:, None] >> shifts[None, :]) & 1
    words = np.packbits(bits, axis=1, bitorder="little").reshape(-1).view("<u8")
    return [int(w) for w in words]


def unpack_words(kind, words):
    """Mantissas [N, V] and exponents [N] of a payload, as the combiner reads them."""
    w = np.array([int(x) for x in words], dtype="<u8").reshape(-1, BEATS_PER_K[kind])
    bits = np.unpackbits(w.view(np.uint8), axis=1, bitorder="little").astype(np.int64)
    values = []
    for lsb, width, signed in FIELDS[kind]:
        v = np.sum(bits[:, lsb:lsb + width] << np.arange(width, dtype=np.int64)[None, :], axis=1)
        if signed:
            v = np.where(v >= 1 << (width - 1), v - (1 << width), v)
        values.append(v)
    e = values[0]
    if kind == KIND_G:
        diag = np.stack(values[1:9], axis=1)
        m_re = np.concatenate([diag, np.stack(values[9::2], axis=1)], axis=1)
        m_im = np.concatenate([np.zeros_like(diag), np.stack(values[10::2], axis=1)], axis=1)
    else:
        m_re = np.stack(values[1::2], axis=1)
        m_im = np.stack(values[2::2], axis=1)
    return m_re, m_im, e


def g_frame(ent_re, ent_im, tag, extra=0):
    """Header and payload of a G frame, and the exponent of each subcarrier."""
    e = g_exponents(ent_re, ent_im, extra)
    return [header(KIND_G, tag, 0)] + pack_words(KIND_G, e, mantissas(ent_re, e), mantissas(ent_im, e)), e


def z_frame(z_re, z_im, tag, blk, extra=0):
    """Header and payload of a z frame, and the exponent of each subcarrier."""
    e = z_exponents(z_re, z_im, extra)
    return [header(KIND_Z, tag, blk)] + pack_words(KIND_Z, e, mantissas(z_re, e), mantissas(z_im, e)), e


def payload_beats(kind, n):
    return BEATS_PER_K[kind] * n


def received(kind, words):
    """Mantissas and exponents of a frame, header first, as the combiner reads them."""
    return unpack_words(kind, words[1:])


# Combiner

def combine(frames):
    """Sum four units' mantissas at the largest exponent.

    frames is a list of (m_re, m_im, e_r), e_r one exponent per subcarrier.
    Returns the sums and the common exponent of each subcarrier, the value
    being sum * 2^e.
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
    """z mantissas of a combined z frame, e one exponent per subcarrier."""
    sc = np.asarray(s, dtype=np.int64)[:, None] + A.Z_OFFSET
    e = np.asarray(e, dtype=np.int64)
    shift = e[:, None] if e.ndim else e
    z_re = np.asarray(c_re, dtype=np.int64) << shift
    z_im = np.asarray(c_im, dtype=np.int64) << shift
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

    # A header is checked against the slot its tag names from the awaited
    # slot si on. A tag behind si makes the frame stale, whatever its block.
    def classify(frame, si):
        if frame.kind not in (KIND_G, KIND_Z):
            return "bad"
        tag_slot = next((i for i in range(si, len(slots)) if slots[i].tag == frame.head["tag"]), None)
        if tag_slot is None:
            if any(slots[i].tag == frame.head["tag"] for i in range(si)):
                return "stale"
            raise tlm.CaseError("unit {} frame {} names no queued slot".format(frame.unit, frame.index))
        if frame.kind == KIND_Z and frame.head["blk"] >= slots[tag_slot].nblk:
            return "bad"
        return position[frame.key()]

    for pos, (kind, tag, blk, si) in enumerate(order):
        desc = slots[si]
        here = [None] * NRU
        for r in range(NRU):
            while head[r] < len(frames[r]):
                frame = frames[r][head[r]]
                where = classify(frame, si)
                if where == "bad":
                    bump("RU_FRAME{}".format(r))
                    frame_log.append((r, frame.index, "bad header"))
                    head[r] += 1
                    continue
                if where == "stale" or where < pos:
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
            if classify(frame, len(slots) - 1) == "bad":
                raise tlm.CaseError("unit {} frame {} has a bad header after the last slot".format(r, frame.index))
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
