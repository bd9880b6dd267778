"""Formats, descriptor fields, the Zadoff-Chu table and stream beat packing."""

import math
from dataclasses import dataclass

import numpy as np

NANT = 64
NUSR = 8
NGRP = 8
NLANE = 8
SIZES = (64, 128, 256)
QUEUE_DEPTH = 4
STATUS_DEPTH = 4
TAGS = 16

PIL_W = 16
PROD_W = 18
TAP_W = 19
EST_W = 12
NV_MAX = 65535
COUNT_MAX = 0xFFFF
M_MAX = 5

ID_VALUE = 0x43450100

# Register offsets
R_ID = 0x000
R_DESC_SIZE = 0x010
R_DESC_ROOT = 0x014
R_DESC_WIN = 0x018
R_DESC_PUSH = 0x020
R_QUEUE = 0x024
R_STATUS = 0x030
R_STATUS_POP = 0x034
R_IRQ_STATUS = 0x040
R_IRQ_ENABLE = 0x044
R_ERR_DESC = 0x050
R_ERR_PIL = 0x054
R_SLOTS_DONE = 0x058
R_EST_SAT = 0x060

# Interrupt bits
IRQ_STATUS = 0
IRQ_DESC_ERR = 1
IRQ_PIL_ERR = 2
IRQ_EST_SAT = 3
IRQ_SLOT_DONE = 4
IRQ_CNT_SAT = 5


def rnd_real(x):
    return int(math.floor(x + 0.5))


ZC_COS = np.array([rnd_real(math.cos(2 * math.pi * i / 512) * 65536) for i in range(512)], dtype=np.int64)
ZC_SIN = np.array([rnd_real(math.sin(2 * math.pi * i / 512) * 65536) for i in range(512)], dtype=np.int64)


@dataclass(frozen=True)
class Desc:
    """Slot descriptor as staged in DESC_SIZE, DESC_ROOT and DESC_WIN."""

    ncode: int = 0
    mask: int = 0xFF
    q: int = 1
    taps: int = 8
    m: int = 2
    t: int = 0

    @property
    def n(self):
        return SIZES[self.ncode]

    @property
    def noise_taps(self):
        return 1 << self.m

    def size_word(self):
        return (self.ncode & 0x3) | ((self.mask & 0xFF) << 16)

    def root_word(self):
        return self.q & 0x1FF

    def win_word(self):
        return (self.taps & 0x3F) | ((self.m & 0x7) << 8) | ((self.t & 0xFF) << 16)

    def valid(self):
        """Field check of a push; the queue-full refusal is the control model's."""
        if self.ncode == 3:
            return False
        n = self.n
        if self.taps == 0 or 16 * self.taps > 3 * n:
            return False
        if self.m > M_MAX or self.taps + (1 << self.m) > n // 4:
            return False
        return self.q % 2 == 1 and self.q < 2 * n

    @staticmethod
    def from_words(size, root, win):
        return Desc(ncode=size & 0x3, mask=(size >> 16) & 0xFF, q=root & 0x1FF, taps=win & 0x3F,
                    m=(win >> 8) & 0x7, t=(win >> 16) & 0xFF)


def zc_phase(q, n):
    """Phase index p(k) = q k^2 mod 2N by the recurrence of the ingress."""
    p = np.zeros(n, dtype=np.int64)
    d = q % (2 * n)
    for k in range(1, n):
        p[k] = (p[k - 1] + d) % (2 * n)
        d = (d + 2 * q) % (2 * n)
    return p


def zc_rom_index(q, n):
    return (zc_phase(q, n) * (256 // n)) % 512


def zc_conj(q, n):
    """conj(X(k)) as the table gives it: (C, S) Q1.16 integer arrays over k."""
    i = zc_rom_index(q, n)
    return ZC_COS[i], ZC_SIN[i]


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


def pilot_beats(y_re, y_im):
    """Pilot block beats from y [64 antennas, N], beat 8k + g, lane a = antenna 8g + a."""
    n = y_re.shape[1]
    re = y_re.reshape(NGRP, NLANE, n).transpose(2, 0, 1).reshape(n * NGRP, NLANE)
    im = y_im.reshape(NGRP, NLANE, n).transpose(2, 0, 1).reshape(n * NGRP, NLANE)
    return pack_lanes(re, im, PIL_W)


def pilot_block(words, n):
    """y [64, N] from the 8N beat words of a pilot block."""
    re, im = unpack_lanes(words, PIL_W)
    re = re.reshape(n, NGRP, NLANE).transpose(1, 2, 0).reshape(NANT, n)
    im = im.reshape(n, NGRP, NLANE).transpose(1, 2, 0).reshape(NANT, n)
    return re, im


def channel_beats(h_re, h_im):
    """Channel packet beats from h [64 antennas, 8 users, N], beat 64k + 8g + u."""
    n = h_re.shape[2]
    re = h_re.reshape(NGRP, NLANE, NUSR, n).transpose(3, 0, 2, 1).reshape(n * NGRP * NUSR, NLANE)
    im = h_im.reshape(NGRP, NLANE, NUSR, n).transpose(3, 0, 2, 1).reshape(n * NGRP * NUSR, NLANE)
    return pack_lanes(re, im, EST_W)
