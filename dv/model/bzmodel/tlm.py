"""Transaction-level model of the whole block, from pushes and stream beats."""

import numpy as np

from . import arith as A
from . import vec as V

CNT_MAX = 0xFFFF
N_OF_CODE = {0: 64, 1: 128, 2: 256}


class CaseError(Exception):
    """The stimulus would leave the block waiting forever."""


# Descriptors

class Descriptor:
    def __init__(self, ncode, cp, passes, nblk, mask, mods, noise_var):
        self.ncode = ncode
        self.cp = cp
        self.passes = passes
        self.nblk = nblk
        self.mask = mask
        self.mods = list(mods)
        self.noise_var = noise_var
        self.tag = None

    @property
    def n(self):
        return N_OF_CODE[self.ncode]

    @property
    def nlog(self):
        return self.n.bit_length() - 1

    def active(self):
        return [bool((self.mask >> u) & 1) for u in range(8)]

    def words(self):
        mod = 0
        for u, m in enumerate(self.mods):
            mod |= (m & 3) << (2 * u)
        return [
            (self.ncode & 3) | ((self.cp & 0x1FF) << 8),
            (self.passes & 7) | ((self.nblk & 0xF) << 8) | ((self.mask & 0xFF) << 16),
            mod,
            self.noise_var & 0xFFFF,
        ]

    @classmethod
    def from_words(cls, size, iter_, mod, noise):
        return cls(
            ncode=size & 3,
            cp=(size >> 8) & 0x1FF,
            passes=iter_ & 7,
            nblk=(iter_ >> 8) & 0xF,
            mask=(iter_ >> 16) & 0xFF,
            mods=[(mod >> (2 * u)) & 3 for u in range(8)],
            noise_var=noise & 0xFFFF,
        )

    def valid(self):
        if self.ncode == 3:
            return False
        if self.cp > self.n // 2:
            return False
        if not 1 <= self.passes <= 4:
            return False
        if not 1 <= self.nblk <= 14:
            return False
        return self.noise_var != 0


# Streams

class Stream:
    """Beats of one AXI4-Stream port: TLAST, TUSER and eight 32-bit lanes."""

    def __init__(self, last=None, user=None, lanes=None):
        self.last = np.zeros(0, dtype=bool) if last is None else np.asarray(last, dtype=bool)
        self.user = np.zeros(0, dtype=np.int64) if user is None else np.asarray(user, dtype=np.int64)
        self.lanes = np.zeros((0, 8), dtype=np.uint32) if lanes is None else np.asarray(lanes, dtype=np.uint32)

    def __len__(self):
        return self.last.size

    @staticmethod
    def concat(parts):
        parts = [p for p in parts if len(p)]
        if not parts:
            return Stream()
        return Stream(np.concatenate([p.last for p in parts]), np.concatenate([p.user for p in parts]),
                      np.concatenate([p.lanes for p in parts]))


def _sext(x, w):
    x = x.astype(np.int64) & ((1 << w) - 1)
    return np.where(x >> (w - 1), x - (1 << w), x)


def decode_channel(lanes, n):
    """h[k, antenna, user] from the 64 N beats of a channel packet."""
    words = lanes.reshape(n, 8, 8, 8)  # k, g, u, lane
    h_re = _sext(words & 0xFFF, 12)
    h_im = _sext((words >> 16) & 0xFFF, 12)
    # to [k, g, lane, u] then antenna = 8 g + lane
    h_re = h_re.transpose(0, 1, 3, 2).reshape(n, 64, 8)
    h_im = h_im.transpose(0, 1, 3, 2).reshape(n, 64, 8)
    return h_re, h_im


def encode_channel(h_re, h_im, junk=None):
    n = h_re.shape[0]
    re = (h_re.reshape(n, 8, 8, 8).transpose(0, 1, 3, 2).astype(np.int64) & 0xFFF)
    im = (h_im.reshape(n, 8, 8, 8).transpose(0, 1, 3, 2).astype(np.int64) & 0xFFF)
    words = re | (im << 16)
    if junk is not None:
        words |= junk.reshape(words.shape).astype(np.int64) & 0xF000F000
    return words.reshape(n * 64, 8).astype(np.uint32)


def decode_antenna(lanes, n):
    words = lanes.reshape(n, 8, 8)  # k, g, lane
    y_re = _sext(words & 0xFFFF, 16).reshape(n, 64)
    y_im = _sext(words >> 16, 16).reshape(n, 64)
    return y_re, y_im


def encode_antenna(y_re, y_im):
    n = y_re.shape[0]
    words = (y_re.astype(np.int64) & 0xFFFF) | ((y_im.astype(np.int64) & 0xFFFF) << 16)
    return words.reshape(n * 8, 8).astype(np.uint32)


# Detection of blocks that share one slot

class SlotChannel:
    """Normalized G of a loaded slot."""

    def __init__(self, desc, h_re, h_im):
        self.desc = desc
        self.h_re = h_re
        self.h_im = h_im
        self.gram = V.gram_and_mf(h_re, h_im, None, None, desc.mask)

    def zm(self, y_re, y_im):
        return V.matched_filter(self.h_re, self.h_im, y_re, y_im, self.gram["s"])


def detect(desc, gram, zm_re, zm_im, keep_xt=False):
    """Run every pass of B blocks of one slot.

    zm_re, zm_im are [B, N, 8]. Returns per-block LLRs, status values and
    event counts. With keep_xt the bias-removed estimates of every pass are
    kept as well (for the accuracy measurement).
    """
    zm_re = np.asarray(zm_re, dtype=np.int64)
    zm_im = np.asarray(zm_im, dtype=np.int64)
    nb, n, _ = zm_re.shape
    nlog = desc.nlog
    ncode = desc.ncode
    act = np.array(desc.active())
    perm = V.bitrev_perm(n)

    gd = np.tile(gram["gd"], (nb, 1))
    go_re = np.tile(gram["go_re"], (nb, 1))
    go_im = np.tile(gram["go_im"], (nb, 1))
    s = np.tile(gram["s"], nb)

    rho = np.zeros((nb, 8), dtype=np.int64)
    sbar_re = np.zeros((nb, 8, n), dtype=np.int64)
    sbar_im = np.zeros((nb, 8, n), dtype=np.int64)
    xb_re = np.zeros((nb * n, 8), dtype=np.int64)
    xb_im = np.zeros((nb * n, 8), dtype=np.int64)
    pivots = np.zeros((nb, 8), dtype=np.int64)
    sat_final = np.zeros((nb, 8), dtype=np.int64)
    sat_all = np.zeros((nb, 8), dtype=np.int64)
    llr = [[None] * 8 for _ in range(nb)]
    gm_final = np.zeros((nb, 8), dtype=np.int64)
    rho_final = np.zeros((nb, 8), dtype=np.int64)
    xt_passes = []
    scalars = []

    for p in range(1, desc.passes + 1):
        pass1 = p == 1
        final = p == desc.passes

        # loading
        lu = np.zeros((nb, 8), dtype=np.int64)
        for b in range(nb):
            for u in range(8):
                lu[b, u] = A.loading(desc.noise_var, int(rho[b, u]), pass1)
        lu_k = np.repeat(lu, n, axis=0)

        # solver
        e_re, e_im, t, piv = V.solve(gd, go_re, go_im, s, zm_re.reshape(nb * n, 8), zm_im.reshape(nb * n, 8),
                                     xb_re, xb_im, lu_k, act, False, pass1)
        pivots += piv.reshape(nb, n, 8).sum(axis=1)
        tsum = t.reshape(nb, n, 8).sum(axis=1)

        # scalars of the pass
        gm = np.zeros((nb, 8), dtype=np.int64)
        ig = np.zeros((nb, 8, 2), dtype=np.int64)
        bb = np.zeros((nb, 8, 2), dtype=np.int64)
        for b in range(nb):
            for u in range(8):
                gm[b, u] = A.gamma_from_sum(int(tsum[b, u]), nlog)
                ig[b, u] = A.ig_from_gamma(int(gm[b, u]), ncode)
                bb[b, u] = A.b_from(int(gm[b, u]), int(rho[b, u]), desc.mods[u])
        scalars.append(dict(lu=lu, tsum=tsum, gm=gm, ig=ig, b=bb, rho=rho.copy(),
                            pivots=piv.reshape(nb, n, 8).sum(axis=1)))

        # IDFT, input position p holds subcarrier bitrev(p)
        er = e_re.reshape(nb, n, 8).transpose(0, 2, 1)[:, :, perm]
        ei = e_im.reshape(nb, n, 8).transpose(0, 2, 1)[:, :, perm]
        y_re, y_im = V.idft(er, ei)

        # demapper
        new_rho = np.zeros((nb, 8), dtype=np.int64)
        din_re = np.zeros((nb, 8, n), dtype=np.int64)
        din_im = np.zeros((nb, 8, n), dtype=np.int64)
        new_sb_re = np.zeros((nb, 8, n), dtype=np.int64)
        new_sb_im = np.zeros((nb, 8, n), dtype=np.int64)
        xt = np.zeros((nb, 8, n), dtype=complex) if keep_xt else None
        for u in range(8):
            if not act[u]:
                continue
            mod = desc.mods[u]
            out = V.demap(y_re[:, u], y_im[:, u], sbar_re[:, u], sbar_im[:, u],
                          (ig[:, u, 0:1], ig[:, u, 1:2]), (bb[:, u, 0:1], bb[:, u, 1:2]), mod, ncode, pass1)
            sat_all[:, u] += out["sat"].sum(axis=1)
            if keep_xt:
                xt[:, u] = (out["xt_re"] + 1j * out["xt_im"]) / 2.0 ** 14
            if final:
                sat_final[:, u] += out["sat"].sum(axis=1)
                for b in range(nb):
                    llr[b][u] = out["llr"][b]
            else:
                new_sb_re[:, u] = out["sbar_re"]
                new_sb_im[:, u] = out["sbar_im"]
                din_re[:, u] = out["dft_re"]
                din_im[:, u] = out["dft_im"]
                racc = out["rho_term"].sum(axis=1)
                for b in range(nb):
                    new_rho[b, u] = A.rho_from_acc(int(racc[b]), mod, nlog)
        if keep_xt:
            xt_passes.append(xt)

        if final:
            gm_final = np.where(act[None, :], gm, 0)
            rho_final = np.where(act[None, :], rho, 0)
        else:
            # DFT back to subcarriers, output position p holds bitrev(p)
            fr, fi = V.dft(din_re, din_im)
            xb_re = fr[:, :, perm].transpose(0, 2, 1).reshape(nb * n, 8)
            xb_im = fi[:, :, perm].transpose(0, 2, 1).reshape(nb * n, 8)
            sbar_re, sbar_im = new_sb_re, new_sb_im
            rho = new_rho

    return dict(llr=llr, gamma=gm_final, rho=rho_final, pivots=pivots, sat=sat_final, sat_all=sat_all,
                xt=xt_passes, scalars=scalars)


def llr_words(llr):
    """Pack one user-block's LLRs [N, 2 mb] into 64-bit beat values."""
    flat = np.asarray(llr, dtype=np.int64).reshape(-1).astype(np.int8).view(np.uint8)
    return flat.reshape(-1, 8).copy().view("<u8").reshape(-1)


# Whole-block model

class Result:
    def __init__(self):
        self.slots = []
        self.blocks = []
        self.llr = []
        self.status = []
        self.counters = {}
        self.rejected = []


def _sat_add(x, inc):
    return min(CNT_MAX, x + inc)


def run(pushes, chn, ant, keep_xt=False):
    """Model one case.

    pushes is a list of four-word register tuples in push order. chn and ant
    are Stream objects. Raises CaseError when the stimulus would hang the
    block.
    """
    res = Result()
    cnt = dict(ERR_DESC=0, ERR_ANT=0, ERR_CHAN=0, SLOTS_DONE=0)
    for u in range(8):
        cnt["LLR_SAT{}".format(u)] = 0
    for u in range(8):
        cnt["PIVOT{}".format(u)] = 0

    # descriptor queue
    slots = []
    for words in pushes:
        desc = Descriptor.from_words(*words)
        if desc.valid():
            desc.tag = len(slots) % 16
            slots.append(desc)
            res.rejected.append(False)
        else:
            cnt["ERR_DESC"] = _sat_add(cnt["ERR_DESC"], 1)
            res.rejected.append(True)
    res.slots = slots
    nslots = len(slots)

    # channel loader
    state = [None] * nslots
    chans = [None] * nslots
    pos = 0
    cur = 0
    nb = len(chn)

    def to_tlast(start):
        idx = np.flatnonzero(chn.last[start:])
        if idx.size == 0:
            raise CaseError("channel stream ends inside a discarded packet")
        return start + int(idx[0]) + 1

    while pos < nb:
        if cur >= nslots:
            raise CaseError("channel packet at beat {} with no descriptor waiting".format(pos))
        tag = int(chn.user[pos]) & 0xF
        dist = (tag - slots[cur].tag) % 16
        if dist >= 8:
            cnt["ERR_CHAN"] = _sat_add(cnt["ERR_CHAN"], 1)
            pos = to_tlast(pos)
            continue
        if dist > 0:
            if cur + dist >= nslots:
                raise CaseError("channel tag {} ahead of every queued slot".format(tag))
            for i in range(cur, cur + dist):
                state[i] = "erased"
            cnt["ERR_CHAN"] = _sat_add(cnt["ERR_CHAN"], 1)
            cur += dist
        length = 64 * slots[cur].n
        window = chn.last[pos:pos + length]
        idx = np.flatnonzero(window)
        if idx.size and idx[0] == length - 1:
            state[cur] = "loaded"
            h_re, h_im = decode_channel(chn.lanes[pos:pos + length], slots[cur].n)
            chans[cur] = SlotChannel(slots[cur], h_re, h_im)
            pos += length
        elif idx.size:
            state[cur] = "erased"
            cnt["ERR_CHAN"] = _sat_add(cnt["ERR_CHAN"], 1)
            pos += int(idx[0]) + 1
        else:
            if pos + length > nb:
                raise CaseError("channel stream ends inside slot {}".format(cur))
            state[cur] = "erased"
            cnt["ERR_CHAN"] = _sat_add(cnt["ERR_CHAN"], 1)
            pos = to_tlast(pos + length)
        cur += 1
    if cur < nslots:
        raise CaseError("slot {} never receives its channel".format(cur))

    # ingress
    blocks = []
    slot_idx = 0
    blk = 0
    pos = 0
    nb = len(ant)

    def ant_to_tlast(start):
        idx = np.flatnonzero(ant.last[start:])
        if idx.size == 0:
            raise CaseError("antenna stream ends inside a discarded packet")
        return start + int(idx[0]) + 1

    def emit(si, b, erased, y=None):
        blocks.append(dict(slot=si, tag=slots[si].tag, blk=b, erased=erased or state[si] == "erased", y=y))

    while pos < nb:
        if slot_idx >= nslots:
            raise CaseError("antenna packet at beat {} after the last queued block".format(pos))
        tuser = int(ant.user[pos])
        tag, bidx = (tuser >> 4) & 0xF, tuser & 0xF
        dist = (tag - slots[slot_idx].tag) % 16
        if dist >= 8 or (dist == 0 and bidx < blk):
            cnt["ERR_ANT"] = _sat_add(cnt["ERR_ANT"], 1)
            pos = ant_to_tlast(pos)
            continue
        target = slot_idx + dist
        if target >= nslots:
            raise CaseError("antenna tag {} ahead of every queued slot".format(tag))
        if bidx >= slots[target].nblk:
            cnt["ERR_ANT"] = _sat_add(cnt["ERR_ANT"], 1)
            pos = ant_to_tlast(pos)
            continue
        if dist > 0 or bidx > blk:
            while (slot_idx, blk) != (target, bidx):
                emit(slot_idx, blk, True)
                blk += 1
                if blk == slots[slot_idx].nblk:
                    slot_idx += 1
                    blk = 0
            cnt["ERR_ANT"] = _sat_add(cnt["ERR_ANT"], 1)
        n = slots[slot_idx].n
        length = 8 * n
        idx = np.flatnonzero(ant.last[pos:pos + length])
        if idx.size and idx[0] == length - 1:
            emit(slot_idx, blk, False, decode_antenna(ant.lanes[pos:pos + length], n))
            pos += length
        elif idx.size:
            emit(slot_idx, blk, True)
            cnt["ERR_ANT"] = _sat_add(cnt["ERR_ANT"], 1)
            pos += int(idx[0]) + 1
        else:
            if pos + length > nb:
                raise CaseError("antenna stream ends inside slot {} block {}".format(slot_idx, blk))
            emit(slot_idx, blk, True)
            cnt["ERR_ANT"] = _sat_add(cnt["ERR_ANT"], 1)
            pos = ant_to_tlast(pos + length)
        blk += 1
        if blk == slots[slot_idx].nblk:
            slot_idx += 1
            blk = 0
    if slot_idx < nslots:
        raise CaseError("slot {} block {} never arrives".format(slot_idx, blk))

    # detection, slot by slot
    for si, desc in enumerate(slots):
        live = [b for b in blocks if b["slot"] == si and not b["erased"]]
        if not live:
            continue
        ch = chans[si]
        zr, zi = [], []
        for b in live:
            z_re, z_im = ch.zm(*b["y"])
            zr.append(z_re)
            zi.append(z_im)
        out = detect(desc, ch.gram, np.stack(zr), np.stack(zi), keep_xt=keep_xt)
        for i, b in enumerate(live):
            b["llr"] = out["llr"][i]
            b["gamma"] = [int(v) for v in out["gamma"][i]]
            b["rho"] = [int(v) for v in out["rho"][i]]
            b["pivots"] = [int(v) for v in out["pivots"][i]]
            b["sat"] = [int(v) for v in out["sat"][i]]
            b["sat_all"] = [int(v) for v in out["sat_all"][i]]
            b["scalars"] = [{key: np.asarray(val[i]).tolist() for key, val in sc.items()} for sc in out["scalars"]]
            if keep_xt:
                b["xt"] = [x[i] for x in out["xt"]]

    # outputs in block order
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
                words = llr_words(b["llr"][u])
            for j, w in enumerate(words):
                res.llr.append((u, tuser, int(j == nbeats - 1), int(w)))
        if not b["erased"]:
            res.status.append((b["tag"], b["blk"], b["gamma"], b["rho"]))
            for u in range(8):
                cnt["LLR_SAT{}".format(u)] = _sat_add(cnt["LLR_SAT{}".format(u)], b["sat"][u])
                cnt["PIVOT{}".format(u)] = _sat_add(cnt["PIVOT{}".format(u)], b["pivots"][u])
    cnt["SLOTS_DONE"] = min(CNT_MAX, nslots)
    res.blocks = blocks
    res.counters = cnt
    return res
