"""The estimator's 22-bit transforms, the detector's algorithms at a wider sample."""

import numpy as np

from bzmodel import arith as A
from bzmodel import vec as V

SAMPLE_W = 22
SIZES = (64, 128, 256)


def size_of(n):
    """N from either N (64, 128, 256) or the N code (0, 1, 2)."""
    if n in SIZES:
        return n
    if n in (0, 1, 2):
        return SIZES[n]
    raise ValueError("unsupported transform size {}".format(n))


def log_size(n):
    return size_of(n).bit_length() - 1


def bitrev_order(n):
    """Index array p with p[i] = bitrev_n(i)."""
    return V.bitrev_perm(size_of(n))


def _pairs(x, size):
    x = [(int(re), int(im)) for re, im in x]
    if len(x) != size:
        raise ValueError("expected {} samples, got {}".format(size, len(x)))
    return x


def dft_lane(x, n):
    """Forward DFT as the lane computes it.

    x holds N (re, im) Q16.5 pairs in natural order. Position j of the result
    holds subcarrier bitrev_n(j).
    """
    size = size_of(n)
    return A.dft_fixed(_pairs(x, size), size, width=SAMPLE_W)


def idft_lane(x_rev, n):
    """Inverse DFT as the lane computes it.

    Input position i must carry x[bitrev_n(i)]. The result holds the N taps in
    natural order.
    """
    size = size_of(n)
    return A.idft_fixed(_pairs(x_rev, size), size, width=SAMPLE_W)


def forward_dft(x, n):
    """Forward DFT, natural order in and out: out[k] for subcarrier k."""
    size = size_of(n)
    lane = dft_lane(x, size)
    return [lane[p] for p in bitrev_order(size)]


def inverse_dft(x, n):
    """Inverse DFT, natural order in and out: out[t] for tap t."""
    size = size_of(n)
    x = _pairs(x, size)
    return idft_lane([x[p] for p in bitrev_order(size)], size)


def forward_dft_array(re, im):
    """forward_dft over the last axis of int arrays, natural order in and out."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    perm = bitrev_order(re.shape[-1])
    out_re, out_im = V.dft(re, im, width=SAMPLE_W)
    return out_re[..., perm], out_im[..., perm]


def inverse_dft_array(re, im):
    """inverse_dft over the last axis of int arrays, natural order in and out."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    perm = bitrev_order(re.shape[-1])
    return V.idft(re[..., perm], im[..., perm], width=SAMPLE_W)


def dft_gain(n):
    """Factor of forward_dft against numpy.fft.fft."""
    size = size_of(n)
    return 2.0 ** -3 if size == 128 else size ** -0.5


def idft_gain(n):
    """Factor of inverse_dft against numpy.fft.ifft times N."""
    size = size_of(n)
    return 2.0 ** -4 if size == 128 else size ** -0.5
