"""Formats, descriptor fields, register map and stream beat packing."""

from dataclasses import dataclass

import numpy as np

NANT = 64
NUSR = 8
NGRP = 8
NLANE = 8
NOFF = 28
SIZES = (64, 128, 256)
QUEUE_DEPTH = 4
STATUS_DEPTH = 4
TAGS = 16
BLOCKS_MAX = 14

H_W = 12
SYM_W = 16
OUT_W = 16
MANT_W = 18
ALPHA_W = 24
LIMIT_RESET = 0xFFFF
COUNT_MAX = 0xFFFF
S_REF = 1 << 24
LIMIT_UNIT = 1 << 14

ID_VALUE = 0x50430100

# Register offsets
R_ID = 0x000
R_DESC_SIZE = 0x010
R_DESC_ALPHA = 0x014
R_DESC_PUSH = 0x020
R_QUEUE = 0x024
R_STATUS = 0x030
R_STATUS_BETA = 0x034
R_STATUS_POP = 0x038
R_IRQ_STATUS = 0x040
R_IRQ_ENABLE = 0x044
R_ERR_DESC = 0x050
R_ERR_CHN = 0x054
R_ERR_SYM = 0x058
R_BLK_SKIP = 0x05C
R_STATUS_OVF = 0x060
R_CLAMP = 0x064
R_OUT_SAT = 0x068
R_BLOCKS_DONE = 0x06C
R_LIMIT_COMMIT = 0x070
R_LIMIT_STATE = 0x074
R_LIMIT = 0x100
R_LIMIT_CUR = 0x200

COUNTERS = {R_ERR_DESC: "err_desc", R_ERR_CHN: "err_chn", R_ERR_SYM: "err_sym", R_BLK_SKIP: "blk_skip",
            R_STATUS_OVF: "status_ovf", R_CLAMP: "clamp", R_OUT_SAT: "out_sat", R_BLOCKS_DONE: "blocks_done"}

# Interrupt bits
IRQ_STATUS = 0
IRQ_DESC_ERR = 1
IRQ_CHN_ERR = 2
IRQ_SYM_ERR = 3
IRQ_STATUS_OVF = 4
IRQ_CLAMP = 5
IRQ_OUT_SAT = 6
IRQ_CNT_SAT = 7
IRQ_STICKY = 0xFE

COUNTER_IRQ = {"err_desc": IRQ_DESC_ERR, "err_chn": IRQ_CHN_ERR, "err_sym": IRQ_SYM_ERR, "blk_skip": IRQ_SYM_ERR,
               "status_ovf": IRQ_STATUS_OVF, "clamp": IRQ_CLAMP, "out_sat": IRQ_OUT_SAT, "blocks_done": None}


@dataclass(frozen=True)
class Desc:
    """Slot descriptor as staged in DESC_SIZE and DESC_ALPHA."""

    ncode: int = 0
    blocks: int = 1
    mask: int = 0xFF
    alpha: int = 0

    @property
    def n(self):
        return SIZES[self.ncode]

    @property
    def nlog(self):
        return self.n.bit_length() - 1

    def size_word(self):
        return (self.ncode & 0x3) | ((self.blocks & 0xF) << 8) | ((self.mask & 0xFF) << 16)

    def alpha_word(self):
        return self.alpha & 0xFFFFFF

    def valid(self):
        """Field check of a push; the queue-full refusal is the control model's."""
        return self.ncode != 3 and 1 <= self.blocks <= BLOCKS_MAX

    @staticmethod
    def from_words(size, alpha):
        return Desc(ncode=size & 0x3, blocks=(size >> 8) & 0xF, mask=(size >> 16) & 0xFF, alpha=alpha & 0xFFFFFF)


def active(mask):
    return [bool((mask >> u) & 1) for u in range(NUSR)]


def _field(values, width):
    return np.asarray(values, dtype=np.int64) & ((1 << width) - 1)


def pack_lanes(re, im, width):
    """Beat words from [beats, 8] I and Q arrays, lane a at bits 32a, Q at 32a + 16."""
    re = _field(re, width)
    im = _field(im, width)
    words = []
    for row_re, row_im in zip(re.tolist(), im.tolist()):
        word = 0
        for a in range(NLANE):
            word |= (row_re[a] | (row_im[a] << 16)) << (32 * a)
        words.append(word)
    return words


def unpack_lanes(words, width):
    """Inverse of pack_lanes, signed I and Q arrays [beats, 8]."""
    out = np.zeros((len(words), 2, NLANE), dtype=np.int64)
    for b, word in enumerate(words):
        for a in range(NLANE):
            lane = (word >> (32 * a)) & 0xFFFFFFFF
            out[b, 0, a] = lane & ((1 << width) - 1)
            out[b, 1, a] = (lane >> 16) & ((1 << width) - 1)
    out = np.where(out >= (1 << (width - 1)), out - (1 << width), out)
    return out[:, 0, :], out[:, 1, :]


def channel_beats(h_re, h_im):
    """Channel packet beats from h [64 antennas, 8 users, N], beat 64k + 8g + u."""
    n = h_re.shape[2]
    re = np.asarray(h_re).reshape(NGRP, NLANE, NUSR, n).transpose(3, 0, 2, 1).reshape(n * NGRP * NUSR, NLANE)
    im = np.asarray(h_im).reshape(NGRP, NLANE, NUSR, n).transpose(3, 0, 2, 1).reshape(n * NGRP * NUSR, NLANE)
    return pack_lanes(re, im, H_W)


def channel_of(words, n):
    """h [64, 8, N] from the 64N beat words of a channel packet."""
    re, im = unpack_lanes(words, H_W)
    re = re.reshape(n, NGRP, NUSR, NLANE).transpose(1, 3, 2, 0).reshape(NANT, NUSR, n)
    im = im.reshape(n, NGRP, NUSR, NLANE).transpose(1, 3, 2, 0).reshape(NANT, NUSR, n)
    return re, im


def symbol_beats(s_re, s_im):
    """Symbol block beats from s [N, 8 users], beat k, lane u."""
    return pack_lanes(s_re, s_im, SYM_W)


def symbols_of(words):
    return unpack_lanes(words, SYM_W)


def antenna_beats(x_re, x_im):
    """Antenna packet beats from x [N, 64 antennas], beat 8k + g, lane a = antenna 8g + a."""
    n = x_re.shape[0]
    return pack_lanes(np.asarray(x_re).reshape(n * NGRP, NLANE), np.asarray(x_im).reshape(n * NGRP, NLANE), OUT_W)


def antennas_of(words, n):
    re, im = unpack_lanes(words, OUT_W)
    return re.reshape(n, NANT), im.reshape(n, NANT)
