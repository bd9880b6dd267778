Downlink precoder design specification
======================================

The precoder maps eight users' frequency-domain symbols onto 64 antennas with
a regularized zero-forcing precoder per subcarrier, scaled by one common
factor so that no antenna exceeds its own power limit. Per subcarrier ``k``,
with ``Hc = conj(H)`` (64 x 8, ``H`` in the uplink convention ``h[a][u]``)::

    C = Hc^H Hc + alpha I      A = C^-1      W = Hc A      x = beta W s

This document fixes every number format and every rounding step, so that the
bit-accurate model and the RTL compute the same integers. Ports, streams and
registers are in the precoder interface specification, and the units and
their handshakes in the precoder microarchitecture document.

Notation
--------

The notation is that of the detector's design specification (section
Notation). All quantities are integers. ``rnd(X, f)`` is
``floor((X + 2^(f-1)) / 2^f)`` for ``f > 0`` and ``X * 2^-f`` for ``f <= 0``.
``fl(X, f)`` is ``floor(X / 2^f)``, an arithmetic right shift, and a left
shift for ``f < 0``. ``sat(X, W)`` clamps to the signed range of ``W`` bits,
``usat(X, W)`` to ``[0, 2^W - 1]``. Complex ``rnd``, ``fl`` and ``sat`` act on
each part. ``bitlen(X)`` is the number of bits of a non-negative integer
(``bitlen(0) = 0``). Every sum of products is formed exactly, so the order of
additions is free. ``norm`` and ``recip`` are the detector's (design
specification, section Scalar floats and the reciprocal), with the same table.

A user is active when its bit of the slot's user mask is set.

Formats at the ports
--------------------

=============== ========================== ====================================
Quantity        Format                     Meaning
=============== ========================== ====================================
``h[a][u]``     Q11.0 complex (12 bits)    channel estimate, the detector's
                                           channel-stream format
``alpha``       UQ22.2 (24 bits)           regularization, in units of
                                           ``2^-2`` channel LSB squared
``s[u]``        Q15.0 complex (16 bits)    user symbol
``S_ref``       ``2^24``                   reference symbol power, LSB squared
                                           (RMS amplitude 4,096)
``P_a``         UQ16.0 (16 bits), 1 to     antenna power limit, in units of
                65535                      ``2^14`` output LSB squared
``x[a]``        Q15.0 complex (16 bits)    antenna output
=============== ========================== ====================================

Firmware sets ``alpha`` near ``8 sigma^2 / P`` in the channel's LSB squared,
times four. Zero is allowed. Symbols of a masked user are taken as 0 whatever
the stream carries.

Regularized Gram matrix
-----------------------

For users ``u, v``, exactly, in units of ``2^-2`` LSB squared::

    C4[u][v] = 4 * sum over 64 antennas a of h[a][u] * conj(h[a][v])
    C4[u][u] = 4 * sum over a of |h[a][u]|^2 + alpha

``C4`` is ``4 C``, because ``conj(Hc[a][u]) Hc[a][v] = h[a][u] conj(h[a][v])``.
Every diagonal is below ``2^32`` and every off-diagonal part lies within
``+-2^31``. Only ``u < v`` is kept off the diagonal.

Block exponent, from the active users alone. With ``M`` the largest
``C4[u][u]`` over the active users (0 if none)::

    s = max(0, bitlen(M) - 17)                       # 0 to 15

Mantissas::

    cd[u]    = min(rnd(C4[u][u], s), 2^17 - 1)       active u, UQ17.0
    cd[u]    = 2^17 - 1                              masked u
    co[u][v] = sat(rnd(C4[u][v], s), 18)             u < v, both active
    co[u][v] = 0                                     u or v masked

The largest active diagonal lies in ``[2^16, 2^17)``. A masked user's
diagonal takes the full-scale mantissa after ``s`` is set, so it never moves
the exponent, and its row and column are zero. The value of the matrix is
``C = (cd, co) * 2^(s-2)``. The off-diagonal order is the detector's G order
``(0,1) (0,2) ... (0,7) (1,2) ... (6,7)``, index ``o = 7u - u(u-1)/2 + v - u - 1``.

Inverse
-------

The inverse is formed per subcarrier from ``cd``, ``co`` and the user mask.

1. Equilibration. ``Amax`` is the largest ``cd[u]`` over the active users (0
   if none)::

       q[u]    = min(7, fl(bitlen(Amax) - bitlen(cd[u]), 1))   active u
       q[u]    = 0                                             masked u
       B[u][u] = cd[u] * 2^(2 q[u])
       B[u][v] = sat(co[u][v] * 2^(q[u] + q[v]), 18)     u < v
       B[v][u] = conj(B[u][v])

   Every ``B[u][u]`` is below ``2^17``. ``floor = max(1, fl(Amax, 10))``.

2. LDL^H of ``B``, exactly as step 5 of the detector's subcarrier solver
   (design specification, section Subcarrier solver), with ``B`` for ``A``:
   ``uu`` Q17.0, ``l`` Q5.12, ``d`` UQ17.0, the pivot floor, and
   ``(ym[j], ye[j]) = recip(norm(d[j], 0))``. A pivot clamp of an active
   user ``j`` (``dt < floor``) is counted once per subcarrier and user. A
   masked user never counts, because its row is zero and its pivot is
   ``2^17 - 1``.

3. Inverse of the unit triangle, ``Mi = L^-1`` (Q5.12), as step 9 of the
   detector's solver::

       Mi[u][u] = 4096
       Mi[j][u] = sat(rnd(-sum_{k=u}^{j-1} l[j][k] * Mi[k][u], 12), 18)   j > u

4. Scaled rows. ``E = max over k = 0..7 of ye[k]`` (the exponent of the
   largest reciprocal), and for every ``k`` and ``j <= k``::

       b[k][j] = sat(rnd(Mi[k][j] * ym[k], 17 + E - ye[k]), 18)

   ``b[k][j]`` is row ``k`` of ``D^-1 L^-1`` in units of ``2^(E + 5)``. The
   shift lies in 17 to 35.

5. Inverse of ``B``, for ``i <= j``, in units of ``2^(E - 7)``::

       X[i][j] = sum_{k=j}^{7} conj(Mi[k][i]) * b[k][j]

   For ``i = j`` only the real part is kept. ``X`` holds
   ``B^-1 = L^-H D^-1 L^-1``.

6. Undo the equilibration, ``Y[i][j] = X[i][j] * 2^(q[i] + q[j])``, exactly.

7. Block exponent of the inverse, from the active diagonals. With ``Ymax``
   the largest ``Y[u][u]`` over the active users (0 if none)::

       f = max(0, bitlen(Ymax) - 17)
       Am[i][j] = sat(rnd(Y[i][j], f), 18)        i <= j, both active
       Am[i][j] = 0                               i or j masked
       Am[j][i] = conj(Am[i][j])
       ea       = s + 5 - E - f

   ``Am[u][u]`` is real (imaginary part 0), and the largest active diagonal
   lies in ``[2^16, 2^17]`` before the sat. ``ea`` lies in -15 to 49 and is
   kept as a 7-bit two's complement number. The inverse of the slot's ``C``
   is ``A = Am * 2^-ea``, because ``C = Cn 2^(s-2)``, ``Cn^-1 = Q B^-1 Q`` and
   ``B^-1 = X 2^(E-7)``.

The A buffer word of a subcarrier holds the 8 diagonals (18-bit), the 28
off-diagonals in the order of ``co`` (18-bit real and imaginary parts) and
``ea``.

Error bound. For a subcarrier of a slot with at least one active user and no
pivot clamp, the product ``C A`` is ``Cn Am 2^(E + f - 7)`` in the stored
values, with ``Cn`` the full Hermitian ``(cd, co)``. Over the active users::

    |(C A - I)[i][j]| <= 2^(q[j] - q[i]) (2^-8 dmax / dmin + 2^-11)
                         + 2^(E + f - 7) sum_v |Cn[i][v]|

where ``dmax`` and ``dmin`` are the largest and smallest pivots ``d`` of the
active users in step 2. The first term is the error of the factorization and
inverse in the equilibrated frame, where it is bounded relative to the
identity, carried back through ``Q``. The second is the rounding of ``Am`` to
its one block exponent, half an LSB on each part. The model tests check it
on the model's own results, and the inverse unit testbench on the RTL's.

Power pass
----------

The power pass runs once per slot, over the subcarriers in order ``k = 0 ..
N-1`` and, within a subcarrier, over the 64 antennas. For antenna ``a``,
user ``u``, with ``Am`` the full Hermitian matrix::

    w[a][u]  = sum_v conj(h[a][v]) * Am[v][u]        exact, within +-2^34
    sw       = max(0, fl(ea - 16, 1))
    w18[a][u] = sat(rnd(w[a][u], sw), 18)
    pw[a]    = sum_u Re(w18)^2 + Im(w18)^2            exact, below 2^39
    t        = 2 sw - 2 ea                            -98 to 60

The shift ``sw`` comes from the bound ``|w|^2 <= 2^(17 + ea)``, which holds
because ``W^H W <= A`` in the positive semidefinite order, so the sat is only
a guard. Row ``a`` of ``W`` is ``w18 * 2^(sw - ea)`` and
``sum_u |W[a][u]|^2 = pw[a] * 2^t``.

Accumulation across exponents. The 64 antennas share one running exponent
``R``, which starts the slot at -128, and each antenna has an unsigned 56-bit
accumulator ``acc[a]`` that starts at 0. At subcarrier ``k``, with
``R' = max(R, t)``, every antenna is visited once::

    acc[a] = fl(acc[a], R' - R) + fl(pw[a] * 2^8, R' - t)

and ``R = R'`` after the subcarrier. A shift of 56 or more gives 0. The
accumulators never overflow, because every term is below ``2^47`` and there
are at most 256 of them. At the end of the slot, with ``n = log2 N``::

    p[a] = acc[a] * 2^(R - 8 - n)

Masked users add nothing, because their columns of ``Am`` are zero.

The beta step
-------------

The beta step reads the accumulators, ``R`` and the committed limit table
``P[a]``. The table is taken as it stands in the cycle the step starts.

1. Limiting antenna, by cross-multiplication. ``c = 0``, then for
   ``a = 1 .. 63`` in turn: ``c = a`` when ``acc[a] * P[c] > acc[c] * P[a]``.
   Ties keep the lower index, and an antenna with ``acc = 0`` is never chosen
   over one with ``acc > 0``.

2. If ``acc[c] = 0`` (no antenna carries power), beta takes its maximum code,
   ``bm = 65535``, ``be = 127``, and the limiting antenna is 0. Steps 3 to 5
   are skipped.

3. Inverse square root of ``Xp = P[c] * acc[c]`` (exact, below ``2^72``) with
   exponent ``ex = R + 2 - n``::

       p  = bitlen(Xp) - 18
       p  = p + 1 if (ex + p) is odd
       mx = fl(Xp, p)                    # in [2^16, 2^18)
       ev = (ex + p) / 2
       i  = fl(mx, 11) - 32              # 0 to 95
       y0 = RSQRT_TABLE[i]
       t0 = fl(y0 * y0, 17)
       c0 = fl(3 * 2^33 - mx * t0, 18)
       y1 = fl(y0 * c0, 16)

   ``RSQRT_TABLE[i] = floor(2^25 / sqrt((i + 32.5) * 2^11) + 1/2)`` for ``i``
   in 0 to 95. Every entry lies in ``(2^16, 2^17)`` and ``y1`` approximates
   ``2^25 / sqrt(mx)`` within ``2^-13`` relative, from below in nearly all
   cases. Every product is 18 bits by 18 bits.
   The table is generated by ``scripts/gen_pc_rsqrt_table.py``.

4. Beta, rounded down to a 16-bit mantissa. ``beta^2 = P[c] / (S_ref p[c])``
   with the units of the Formats section gives
   ``beta = P[c] * (Xp 2^ex)^(-1/2)``::

       bb = P[c] * y1
       r  = bitlen(bb) - 16
       bm = fl(bb, r)                    # in [2^15, 2^16)
       be = r - 25 - ev

   If ``be > 127`` beta takes its maximum code (``bm = 65535``,
   ``be = 127``). If ``be < -128``, ``bm = 0`` and ``be = -128``. The value is
   ``beta = bm * 2^be``.

5. Check and step down. For every antenna ``a``, with
   ``z = 2 be + R + 2 - n``, the check passes when::

       bm^2 * acc[a] * 2^z <= P[a]

   compared exactly (for ``z < 0`` as ``bm^2 * acc[a] <= P[a] * 2^-z``). This
   is ``beta^2 S_ref p[a] <= P[a] 2^14``. While any antenna fails, beta
   steps down one code (``bm = bm - 1``, and ``bm = 65535, be = be - 1``
   when ``bm`` falls below ``2^15``) and every antenna is checked again. The
   status entry carries the final ``bm``, ``be`` and ``c``.

Because beta is rounded down and then checked by multiplication, the bound
``beta^2 S_ref p[a] <= P[a]`` holds exactly for every antenna, whatever the
errors of the inverse square root. Those errors only decide how many steps
are taken, at most two in practice.

Symbols
-------

Per subcarrier ``k`` of a block, with ``s[u] = 0`` for a masked user and for a
subcarrier that did not arrive::

    sb[u]  = rnd(bm * s[u], 15)                      # within +-2^16
    v[w]   = sum_u Am[w][u] * sb[u]                  # exact, within +-2^38
    Vmax   = largest |Re v[w]|, |Im v[w]| over the 8 users
    g      = max(0, bitlen(Vmax) - 17)
    u18[w] = sat(rnd(v[w], g), 18)
    F      = min(40, max(-16, ea - be - 15 - g))

``u18`` and ``F`` go to the antennas unit. The clamp of ``F`` never changes an
output: a shift of 40 rounds every possible sum to 0, and a left shift of 16
or more saturates every non-zero sum.

Antennas
--------

For antenna ``a`` of group ``g`` at subcarrier ``k``::

    xs[a] = sum_u conj(h[a][u]) * u18[u]              # exact, within +-2^33
    x[a]  = sat(rnd(xs[a], F), 16)

An output part that the sat changes counts once in OUT_SAT (I and Q
separately). The output of a slot is ``x = beta W s``, because
``u18 * 2^(g + be - ea + 15) = beta A s`` up to the roundings.

Erased slots and blocks
-----------------------

An erased slot gives no beta. Every one of its blocks leaves as ``8N``
all-zero beats with the erased flag set. A block of the wrong length is
precoded with zero symbols at the subcarriers that did not arrive, and its
last beat carries the erased flag.

Memory
------

=============== ============================================== ==============
Memory          Contents                                       Size
=============== ============================================== ==============
H planes 0, 1   ``h`` of a slot, 8 banks, bank ``j`` holds     2 x 3,145,728
                antenna ``8g + j``, word ``(k, g)`` = 8 users  bits
                x 24 bits
A buffers 0, 1  one word per subcarrier: 8 x 18 + 28 x 36 + 7  2 x 296,704
                bits                                           bits
=============== ============================================== ==============

The sum, 6.88 Mbit, is within the 7.5 Mbit the specification allows.
