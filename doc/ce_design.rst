Channel estimator design specification
======================================

The channel estimator finds the channel of eight users on 64 antennas from two
pilot blocks per slot. Every user sends the same Zadoff-Chu sequence, made
orthogonal by a cyclic shift and by the sign it carries in the second block.
We multiply each antenna's blocks by the conjugate sequence, which gives a
least-squares estimate of every user's channel at once. The IDFT of that
product puts each user's impulse response in a window of its own. We keep the
first L taps of each window, measure the noise on the taps that follow them,
zero the kept taps that are too weak and transform each user's taps back to
the subcarriers.

This document fixes every number format and rounding step, so that the
bit-accurate model and the RTL compute the same integers. Ports, streams and
registers are in the estimator's interface specification, and the units and
their handshakes in the estimator's microarchitecture document.

Notation
--------

The notation is that of the detector's design specification (section
"Notation"). ``Qa.b`` is a signed integer of ``1+a+b`` bits read as value
times ``2^-b`` and ``UQa.b`` its unsigned form. ``rnd(X, f) = floor((X +
2^(f-1)) / 2^f)`` rounds half up, ``sat(X, W)`` clamps to the signed range of
``W`` bits, and both act on each part of a complex value. ``bitrev_n``
reverses the low ``n = log2 N`` bits of an index. Every sum of products is
formed exactly and rounded once where it is stored.

Antenna samples ``y`` are Q15.0, channel estimates ``h`` Q11.0, in the same
LSBs as the detector uses, and ``noise_var`` is the detector's UQ14.2 noise
variance in LSB squared.

Pilots
------

A slot carries pilot block A (block index 0) and pilot block B (block index
1) of N subcarriers, N being 64, 128 or 256. The base sequence, with an odd
root ``q`` below ``2N``, is::

    X(k) = exp(-j pi q k^2 / N)

User ``u`` sends ``X(k) exp(-j 2 pi (u mod 4) k / 4)``, which is ``X``
shifted cyclically by ``(u mod 4) N/4`` samples. Users 0 to 3 send this in A
and in B. Users 4 to 7 send it in A and its negative in B.

Antenna ``a`` receives::

    yA(k) = sum over u of H_u(k) X_u(k) + noise
    yB(k) = sum over u of H_u(k) s_u X_u(k) + noise,   s_u = +1 for u < 4, -1 otherwise

With ``A = yA conj(X)`` and ``B = yB conj(X)``, the half sum ``S = (A + B)/2``
holds users 0 to 3 and the half difference ``D = (A - B)/2`` users 4 to 7. In
S, user ``u`` appears as ``H_u(k) exp(-j 2 pi u k / 4)``, so after the IDFT
its impulse response starts at tap ``u N/4``. The same holds in D for user
``u`` at tap ``(u - 4) N/4``.

Windows
~~~~~~~

We call ``w = u mod 4`` the window of user ``u`` and ``c`` its frame (0 for S,
1 for D). Window ``w`` covers taps ``w N/4`` to ``(w+1) N/4 - 1`` and a tap's
offset ``o`` counts from the window start. Per slot the descriptor gives:

========== =========================================== ==================
Field      Meaning                                     Range
========== =========================================== ==================
L          kept taps per window, offsets 0 to L-1      1 to 3N/16
m          noise taps ``Q = 2^m`` per window,          0 to 5
           offsets L to L+Q-1
T          threshold factor, UQ4.4                     0 to 255
q          root of the sequence                        odd, below 2N
mask       users that get estimates                    any
========== =========================================== ==================

``L + Q`` must not exceed N/4. The remaining offsets of a window are dropped.

The delay spread that the estimator captures is L - 1 taps. A path at a
larger delay falls on the noise taps, where it raises ``noise_var``, or
beyond them into the next window, where it shows up in the next user's
estimate. A cyclic prefix of N/8 therefore needs ``L >= N/8 + 1``, which
leaves room for Q up to N/8 - 1 (m up to 2 at N = 64). For example, at N = 64
with L = 9 and m = 2, the window of user 1 spans taps 16 to 31, taps 16 to
24 are kept and taps 25 to 28 are noise taps.

Zadoff-Chu generator
--------------------

The phase of ``conj(X(k))`` is ``pi p(k) / N`` with ``p(k) = q k^2 mod 2N``.
The ingress steps it by a recurrence, with no multiplier::

    p(0) = 0,  d(0) = q mod 2N
    p(k+1) = (p(k) + d(k)) mod 2N
    d(k+1) = (d(k) + 2q) mod 2N

A 512-entry table covers the circle. Its index is ``i = p(k) * (256 / N) mod
512``, so ``4p`` at N = 64, ``2p`` at N = 128 and ``p`` at N = 256. The
table is a generated constant of two 18-bit Q1.16 words per entry::

    C[i]  = rnd(cos(2 pi i / 512) * 2^16)
    Sn[i] = rnd(sin(2 pi i / 512) * 2^16)
    conj(X(k)) = C[i] + j Sn[i]

Both are computed in double precision and rounded half up
(``floor(x * 65536 + 0.5)``). Note that ``C[0] = 65536`` needs the 18th bit.
For example, at N = 64 with q = 3 and k = 5, ``p = 75 mod 128 = 75``,
``i = 300`` and ``conj(X(5)) = C[300] + j Sn[300] = -56212 - j 33692``.

Pilot products and S, D
-----------------------

For each antenna and subcarrier, in each block::

    A = sat(rnd(y * conj(X), 15), 18)        # Q16.1
    re = yr C - yi Sn,   im = yr Sn + yi C   # exact before the rounding

B is formed the same way from ``yB``. The IDFT input of frame ``c`` is::

    s = A + B,   d = A - B                   # 19 bits, exact
    x = s * 2^3   (or d * 2^3)               # Q16.5 in 22 bits

``s`` is 2S in Q16.1, which is S in Q16.2, and ``x`` is S in Q16.5. No
saturation is needed in either step. Each part of ``y conj(X)`` stays below
``2^15 sqrt 2`` LSB, so the saturation of A never acts and is kept as a
guard only.

Transforms
----------

The transforms are exactly the detector's (its design specification, section
"Transforms"): a radix-2^2 decimation-in-frequency DFT, natural order in and
bit-reversed order out, and a radix-2^2 decimation-in-time IDFT, bit-reversed
order in and natural order out. Stage order, twiddles (Q1.16 from the same
256-entry table, ``conj(W)`` for the IDFT) and the N = 128 handling are
unchanged. Every width of 18 there is 22 here::

    tw(x, W) = sat(rnd(x * W, 16), 22)
    scale:     sat(rnd(x, 1), 22)
    N = 128, last DFT stage (L = 2):  sat(x0 + x1, 22), sat(x0 - x1, 22), no scale

Samples are Q16.5 complex in 22 bits. The scale factors are:

======= ================== ================== =========
N       IDFT               DFT                product
======= ================== ================== =========
64      ``2^-3`` (unitary) ``2^-3`` (unitary) ``1/N``
128     ``2^-4``           ``2^-3``           ``1/N``
256     ``2^-4`` (unitary) ``2^-4`` (unitary) ``1/N``
======= ================== ================== =========

At N = 128 the IDFT is ``sqrt 2`` below unitary and the DFT ``sqrt 2``
above, so the estimates come out in the same LSBs at every N.

The IDFT of frame ``c`` of antenna ``a`` takes ``x[bitrev_n(i)]`` at input
position ``i`` and gives the taps ``t = 0 .. N-1`` in natural order. The DFT
gives subcarrier ``k = bitrev_n(j)`` at output position ``j``.

Taps
----

Every IDFT output is rounded to a tap::

    tap = sat(rnd(x_out, 3), 19)             # Q16.2

For tap ``t`` of frame ``c`` the window is ``w = t / (N/4)`` (integer
division), the offset ``o = t mod (N/4)`` and the user ``u = w + 4c``.

================== ============================================================
Offset             Use
================== ============================================================
``o < L``          kept, stored as ``{im[18:0], re[18:0]}`` for the user's DFT
``L <= o < L + Q`` noise tap, its power is added to the noise sum
otherwise          dropped
================== ============================================================

A single path of amplitude ``|h|`` LSB gives a tap of ``|h| sqrt N`` at N =
64 and 256 and ``|h| sqrt(N/2)`` at N = 128, so the tap saturates above 8192
LSB at N = 64 and 128 and above 4096 LSB at N = 256. That is more than 20 dB
above the level of the accuracy runs.

Noise estimate
--------------

The noise taps of all 8 windows of all 64 antennas are used, whatever the
user mask, which makes ``2^(9+m)`` taps per slot. Their powers, in units of
``2^-4`` LSB squared, are summed exactly::

    p  = re^2 + im^2                         # 38 bits, unsigned
    Sn = sum of p over the noise taps        # 52 bits, never overflows

The noise on A and B has variance ``sigma^2`` per subcarrier, because
``|X| = 1``. Halving in S and D leaves ``sigma^2 / 2``, which the unitary
IDFT keeps at N = 64 and 256, while N = 128 leaves ``sigma^2 / 4``. The mean
noise tap power in LSB squared is ``Sn / 2^(13+m)``, and in UQ14.2::

    noise_var = min(max(rnd(Sn, 10 + m - h), 1), 65535)    # h = 1 at N = 128, else 0

The clamp at 1 keeps the detector's loading positive on a noiseless slot. For
example, at N = 64 with m = 2 and ``sigma^2 = 160`` LSB squared, each of the
2048 noise taps carries 80 LSB squared, that is 1280 in units of ``2^-4``.
Then ``Sn = 2,621,440`` and ``noise_var = rnd(Sn, 12) = 640``, which is 160 in
UQ14.2.

Threshold
---------

A kept tap whose power is below a level set by T is zeroed before the DFT::

    level = floor(T * Sn / 2^(13 + m))      # unsigned, up to 47 bits

This is ``T/16`` times the mean noise tap power ``Sn / 2^(9+m)``, in the same
``2^-4`` LSB squared as ``p``. A kept tap is zeroed when ``p < level``, with
``p`` from the stored Q16.2 tap. T = 0 gives level 0, which turns the
threshold off. In the example above, T = 0x20 (2.0) gives ``level = 2560``,
twice the mean noise tap power.

Zeroed taps are counted nowhere. They only change the estimate.

Estimates
---------

For each antenna ``a`` and user ``u`` the DFT input is::

    x[t] = tap(a, u, t) * 2^3     for t < L, when user u is in the mask and the tap is not zeroed
    x[t] = 0                      otherwise (t = L .. N-1, and every t of a masked user)

where ``tap(a, u, t)`` is the kept tap at offset ``t`` of the user's window.
Starting at the window start removes the user's cyclic shift. The DFT output
is rounded to the estimate::

    h = sat(rnd(x_out, 5), 12)               # Q11.0

A complex estimate counts once in the user's saturation count when either
part saturated. Masked users get zero estimates and never count.

Erased slots
------------

A slot that the framing rules erase is not estimated. It produces a status
entry with noise_var 0 and the erased flag, and a one-beat channel packet
with TDATA 0. It counts in no saturation count.

Formats
-------

================== =========== ====== ==========================================
Quantity           Format      Bits   Rounding and saturation
================== =========== ====== ==========================================
y                  Q15.0       16     input
conj(X)            Q1.16       18     table, rounded half up
A, B               Q16.1       18     ``sat(rnd(y conj(X), 15), 18)``
s, d (S, D)        Q16.2       19     exact
IDFT and DFT data  Q16.5       22     per stage as in the detector, 22 bits
twiddles           Q1.16       18     the detector's table
tap                Q16.2       19     ``sat(rnd(x_out, 3), 19)``
p                  UQ34.4      38     exact
Sn                 UQ48.4      52     exact
noise_var          UQ14.2      16     ``rnd(Sn, 10 + m - h)``, clamped to 1 .. 65535
level              UQ43.4      47     ``floor(T Sn / 2^(13+m))``
h                  Q11.0       12     ``sat(rnd(x_out, 5), 12)``
================== =========== ====== ==========================================

Accuracy
--------

The accuracy runs compare the model with its double-precision twin and both
with the true channel. The twin takes the same quantized pilot blocks, forms
S and D in floating point, uses unitary transforms at every N and the same
windows, mask and threshold, and estimates the noise as twice the mean noise
tap power.

The input level is the detector's test level. The strongest user has a
channel of 400 LSB rms per antenna, and the others are set below it by the
case's power spread. The noise variance follows from the SNR of the strongest
user. Where that would put ``sigma^2`` above the range of noise_var (65535 in
UQ14.2, 16383.75 LSB squared), the channel level is lowered so that
``sigma^2`` stays at the top of the range. Channels have a few paths with an
exponential power delay profile over at most L - 1 taps, and never more than
the prefix of N/8 taps.

With the delay spread within L - 1 taps and the threshold off, the estimation
error of both model and twin is the noise on the kept taps. Averaging A and B
halves ``sigma^2``, and L of the N taps carry it, so the mean squared error
per estimate is ``sigma^2 L / (2N)``. The model's own rounding adds about
``1/6`` LSB squared on top of the twin.
