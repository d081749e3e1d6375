Fixed point
===========

Every value that crosses a unit boundary has the format given here, and every rounding and
saturation point is listed. The bit-true model (``dv/model``) computes exactly these operations on
integers, so the RTL and the model agree bit for bit. Names of widths refer to
``rtl/include/pfd_defs.vh``.

The algorithm is the frequency-domain MMSE turbo detector of the reference thesis
("Frequency-domain MIMO turbo detector"), in the numerically stable form of Appendix A.4: the filter
solves Equation A-56 without the variance factor on the right-hand side, the detector output is
Equation A-57, and the branch metrics use the mean ``q0 SM[d]`` and variance ``q0 (1 - var q0)`` of
Equations A-59 and A-60.

Conventions
-----------

All arithmetic is on two's complement integers. Complex values have independent real and imaginary
parts of the stated width, packed as ``{imag, real}`` wherever they share a bus or a word.

``bitlen(x)``
   The number of bits of the unsigned integer ``x`` (``bitlen(0) = 0``, ``bitlen(1) = 1``,
   ``bitlen(255) = 8``).

``rshr(x, n)``
   Rounding right shift, round half up: ``(x + 2^(n-1)) >> n`` with an arithmetic shift, for
   ``n >= 1``. ``rshr(x, 0) = x``. For a negative ``n`` it is the left shift ``x << -n``.

``sat(x, w)``
   Saturation to ``w``-bit signed: values above ``2^(w-1) - 1`` become ``2^(w-1) - 1`` and values
   below ``-2^(w-1)`` become ``-2^(w-1)``.

``ssat(x, m)``
   Symmetric saturation to ``[-m, m]``.

``peak``
   The peak of a set of complex samples is the largest of ``|re|`` and ``|im|`` over the set, as an
   unsigned integer (so ``-32768`` contributes 32768).

Scale of the block
------------------

The received model is Equation 2-10 with unit-energy symbols (``Es = 1``). On antenna ``a`` and
subcarrier ``k`` the DFT of the raw 16-bit samples is

``R[k, a] = sum_u 2^eh * H[k, u, a] * V[k, u] + W[k, a]``

where ``H`` is the 12-bit estimate, ``eh`` the block's estimate exponent and ``V`` the DFT of user
``u``'s symbols. The time-domain noise variance per complex sample is ``N0 * 2^(2 eh)``, so ``N0``
is in units of the estimate's LSB squared. Both ``eh`` and ``N0`` arrive on the first beat of the
estimates block (see the interface specification).

QPSK symbols use the Gray mapping ``SM[d] = ((1 - 2 d0) + j (1 - 2 d1)) / sqrt(2)``, where ``d0``
is the first of the symbol's two channel bits.

16-QAM symbols use the set-partitioned labels of the thesis (Section 2.1.4, Figure 2-5). A 4-bit
symbol value ``d = c0 + 2 c1 + 4 c2 + 8 c3`` (the figure writes the label as ``c3 c2 c1 c0``) maps to
``SM[d] = (kI[d] + j kQ[d]) / sqrt(10)`` with the grid coordinates below, so ``Es = 1``. Bit ``c0``
splits the constellation into two checkerboards, ``c1`` each of them into two subsets of minimum
distance ``4 / sqrt(10)``, and ``c2`` and ``c3`` choose a point within a subset.

======= ================ ======= ================
``d``   ``(kI, kQ)``     ``d``   ``(kI, kQ)``
======= ================ ======= ================
0       (-1, -1)         8       (3, 3)
1       (1, -1)          9       (-3, 3)
2       (-3, -3)         10      (1, 1)
3       (3, -3)          11      (-1, 1)
4       (3, -1)          12      (-1, 3)
5       (-3, -1)         13      (1, 3)
6       (1, -3)          14      (-3, 1)
7       (-1, -3)         15      (3, 1)
======= ================ ======= ================

Transforms
----------

Both engines compute the same radix-2^2 flow graph on exact integers. Only the twiddle
multiplications round. The engines may be built in any streaming architecture that produces these
values in the stated orders.

Twiddle table
~~~~~~~~~~~~~

``W[m] = (floor(cos(2 pi m / 1024) * 2^14 + 0.5), floor(-sin(2 pi m / 1024) * 2^14 + 0.5))`` for
``m = 0 .. 1023``, 16-bit signed with 14 fractional bits (``W[0] = (16384, 0)``). A twiddle
multiplication of ``x`` by ``W[m]`` is

``re = rshr(xr * wr - xi * wi, 14)``, ``im = rshr(xr * wi + xi * wr, 14)``

and ``W[0]`` leaves ``x`` unchanged. The inverse engine multiplies by the conjugate
``(wr, -wi)`` with the same rounding.

Forward flow graph
~~~~~~~~~~~~~~~~~~

The forward transform works in place on an array ``x[0 .. 1023]`` in five radix-2^2 stages
``t = 1 .. 5``. Stage ``t`` treats every block of ``M = 1024 / 4^(t-1)`` consecutive entries
separately. Within a block, with ``Q = M / 4`` and for ``n = 0 .. Q-1``:

1. First butterfly: ``x[n], x[n + 2Q] <- x[n] + x[n + 2Q], x[n] - x[n + 2Q]``, and the same for
   ``x[n + Q]`` and ``x[n + 3Q]``.
2. Trivial rotation: ``x[n + 3Q] <- -j x[n + 3Q]``, that is ``(re, im) <- (im, -re)``.
3. Second butterfly: ``x[n], x[n + Q] <- x[n] + x[n + Q], x[n] - x[n + Q]``, and the same for
   ``x[n + 2Q]`` and ``x[n + 3Q]``.
4. Twiddles (stages 1 to 4 only): ``x[n + Q]`` by ``W[2n * 4^(t-1)]``, ``x[n + 2Q]`` by
   ``W[n * 4^(t-1)]`` and ``x[n + 3Q]`` by ``W[3n * 4^(t-1)]``, exponents taken modulo 1024.

After stage 5 the array holds the DFT in bit-reversed order: ``x[p] = X[bitrev10(p)]``. Values
never overflow with ``PFD_FWD_ACC_W`` (27) bits from a 16-bit input, so no stage saturates.

Inverse flow graph
~~~~~~~~~~~~~~~~~~

The inverse transform is the conjugate transpose of the forward graph. It takes the array in
bit-reversed order and runs stages ``t = 5`` down to ``1``, each block as above, in this order
within a stage: conjugate twiddles (stages 4 to 1, same positions and exponents), second butterfly,
rotation ``x[n + 3Q] <- +j x[n + 3Q]`` (``(re, im) <- (-im, re)``), first butterfly. The result
is ``1024`` times the inverse DFT, in natural order. ``PFD_INV_ACC_W`` (35) bits hold it from a
24-bit input.

Stream orders
~~~~~~~~~~~~~

Both engines move two samples per cycle.

==================== ==================================================================
stream               beat ``j`` (``j = 0 .. 511``) carries
==================== ==================================================================
forward input        time indices ``j`` (lane 0) and ``j + 512`` (lane 1)
forward output       array positions ``2j`` and ``2j + 1``, that is frequencies
                     ``bitrev10(2j)`` and ``bitrev10(2j) + 512``
inverse input        array positions ``2j`` and ``2j + 1`` (as the forward output)
inverse output       time indices ``j`` and ``j + 512``
==================== ==================================================================

The frequency pass walks subcarriers in forward-output order. The position ``p`` of subcarrier
``k`` is ``bitrev10(k)``, and every frequency-domain buffer is addressed by ``p``.

Forward transform of the antennas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framers record each antenna's peak over the 1,024 samples that follow the prefix. With ``P`` the largest peak over the job's antennas, the
input shift is ``s = 14 - (bitlen(P) - 1)`` for ``1 <= P <= 32767`` and ``s = 0`` for ``P = 0``
or ``P = 32768``. Every sample enters as ``x << s``, which fits 16 bits. The output is

``R = sat(rshr(X, 6), 16)``

stored as 16-bit I and Q. ``R`` represents ``X_raw * 2^(s - 6)`` where ``X_raw`` is the DFT of the
raw samples. All antennas of a block share ``s``.

Forward transform of soft symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Soft symbols ``vbar`` are 16-bit I and Q with 14 fractional bits (Q1.14, symbol units). With ``P``
the user's soft-symbol peak, recorded by ``pfd_map`` in code order before the gather starts, the
input shift ``sv`` follows the same rule as ``s``, and ``Vbar = sat(rshr(X, 8), 16)`` represents
``DFT(vbar) * 2^(sv + 6)`` in symbol units. The output shift is 8 rather than 6 because confident
soft symbols have nearly constant modulus, so their spectrum is about 2 bits larger than that of a
received block of the same peak.

Inverse transform of the combiner output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine takes ``Y`` at 24 bits as it comes and carries full growth. The combiner records each
user's peak ``PY`` while writing. The output shift is

``sh = max(0, bitlen(PY) - 9, bitlen(q0) - 13)``

(``PFD_INV_PEAK_BIAS`` = 9) with ``q0`` the user's gain from the same pass. The second term keeps
room for the bias, which is added at the output's scale and approaches ``q0`` when the residual
is small. The output is

``z = sat(rshr(x_out, sh), 16)``

so that ``z`` represents ``z_mant * 2^(sh - 22)`` in symbol units (``x_out`` is 1024 times the
inverse DFT of ``Y``, and ``Y`` has 12 fractional bits). The shift assumes the growth of a random
signal. A spectrum concentrated on a few bins can saturate, and every saturated output is counted.

Solver
------

One subcarrier at a time, with ``H[u][a]`` the 12-bit estimates, already forced to zero for an
inactive user or antenna.

Hermitian matrix
~~~~~~~~~~~~~~~~

With ``var[u]`` the user's time-averaged variance in Q1.15 (``PFD_VAR_ONE`` = 1.0, exactly 1.0 in
the first iteration, zero for inactive users), the exact integer matrix is

``G[a][b] = sum_u var[u] * conj(H[u][a]) * H[u][b] + (a == b ? N0 * 2^15 : 0)``

(15 fractional bits). This is the conjugate of the matrix of Equation 2-18, because the
coefficients multiply the received spectrum without conjugation in Equation A-57: with it the gain
``sum_a P[s][a] H[s][a]`` is real and below 1 in the first iteration. Only ``a >= b`` is formed. With ``m = max_a G[a][a]`` the normalization is
``r = max(0, bitlen(m) - 17)`` and the normalized matrix is ``A = sat(rshr(G, r), 18)``
element-wise (real and imaginary parts separately). The saturation acts only when rounding carries
an entry to exactly ``2^17``.

Reciprocal
~~~~~~~~~~

``recip(d)`` for ``1 <= d < 2^18`` returns a pair ``(y, e)`` with ``1/d ~ y * 2^-(17 + e)``:

1. ``e = bitlen(d)``, ``dn = d << (18 - e)`` (so ``2^17 <= dn < 2^18``).
2. ``i = (dn >> 10) & 127`` and ``y0 = T[i]`` where ``T[i] = floor(2^35 / (2^17 + 1024 i + 512) + 0.5)``
   (a constant table of 128 18-bit entries).
3. ``t = (dn * y0) >> 17`` and ``y = (y0 * (2^19 - t) + 2^17) >> 18``, a 19-bit unsigned result.

The same ``recip`` serves the solver pivots and the metric scale in ``pfd_map``.

Factorization
~~~~~~~~~~~~~

The LDL factorization ``A = L D L^H`` runs on columns ``j = 1 .. 4`` (antenna order), with
``c[i][j] = l[i][j] d[j]`` kept alongside ``l``. For column ``j``:

1. ``dj = A[j][j] - rshr(sum_{k<j} Re(c[j][k] * conj(l[j][k])), 12)``.
2. Pivot clamp: if ``dj < floor`` then ``dj = floor`` and the subcarrier's pivot flag is set.
   ``floor`` is the programmable pivot floor (``PIVOT_FLOOR`` register, at least
   ``PFD_FLOOR_MIN`` = 16). ``(y[j], e[j]) = recip(dj)``. The flag and the pivot counter
   consider active antennas only, because an inactive antenna's pivot is ``N0`` alone.
3. For ``i > j``: ``c[i][j] = sat(A[i][j] - rshr(sum_{k<j} c[i][k] * conj(l[j][k]), 12), 19)`` and
   ``l[i][j] = sat(rshr(c[i][j] * y[j], 5 + e[j]), 20)``.

``l`` has 12 fractional bits (``PFD_L_FRAC``). Each sum is formed exactly and rounded once.
Products of complex values are exact complex products. Inactive antennas give rows and columns of
``A`` that are zero off the diagonal, so they factor without special cases.

Solve
~~~~~

For each active user ``s`` the right-hand side is ``b[a] = conj(H[s][a])`` (Equation A-56, no
variance factor). With 8 fractional bits on the intermediate values:

1. Forward: ``w1[i] = sat((b[i] << 8) - rshr(sum_{k<i} l[i][k] * w1[k], 12), 24)``.
2. Diagonal: ``w2[i] = sat(rshr(w1[i] * y[i], e[i] + 1), 28)``, now with 24 fractional bits.
3. Back: ``x[i] = sat(w2[i] - rshr(sum_{k>i} conj(l[k][i]) * x[k], 12), 28)`` for ``i = 4 .. 1``.

The filter coefficient of Equation A-56 is ``P[s][a] = x[a] * 2^(15 - r - 24)`` in units of the
inverse estimate LSB. The solver emits ``x`` (28 bits, ``PFD_X_W``) and ``r`` (6 bits) per
subcarrier. Inactive users emit zero.

Gain
~~~~

The gain of Equation A-58 is accumulated from the forward values, which keeps it non-negative:

``t[s] = sum_i rshr(|w1[i]|^2 * y[i], e[i] + r - 4)``

per subcarrier (22 fractional bits), where ``|w1|^2`` is the exact sum of squares. Over the pass,
``acc[s] = sum_k t[s]``, held in 44 bits that saturate at ``2^44 - 1``, and
``q0[s] = min(rshr(acc[s], 10), 2^32 - 1)``, unsigned Q10.22. The accumulator's saturation never
changes ``q0``, which saturates first.
The gain stays below 1 in the first iteration, but it approaches ``1 / var`` in later ones, which
can exceed 100 for a user whose soft symbols are nearly certain.

Combiner
--------

Expected spectrum
~~~~~~~~~~~~~~~~~

With ``Vbar[u]`` and its input shift ``sv[u]`` from the soft-symbol transform, the expected
spectrum in ``R`` units is

``Rhat[a] = sum_u rshr(H[u][a] * Vbar[u], 12 + sv[u] - eh - s)``

over active users that have soft symbols (none in the first iteration). The residual is
``E[a] = sat(R[a] - Rhat[a], 17)``, zero for an inactive antenna.

Combining
~~~~~~~~~

For each active user, ``Y[s] = sat(rshr(sum_a x[s][a] * E[a], r + s + eh - 9), 24)`` with the
exact complex sum, where ``s`` here is the block's antenna input shift (the notation of the
forward transform), ``eh`` the estimate exponent and ``r`` the subcarrier's normalization.
``Y`` has 12 fractional bits in symbol-DFT units. A negative shift count is a left shift before
saturation. The combiner records ``PY[s]``, the peak of ``Y[s]`` over the pass.

Bias
~~~~

After the inverse transform, the detector output of Equation A-57 is

``zt = sat(z + rshr(q0 * vbar, 14 + sh), 16)``

with ``vbar`` the user's previous soft symbol at the same time index (Q1.14), ``q0`` in Q2.22 and
``z`` at the scale ``2^(sh - 22)``. In the first iteration ``vbar = 0`` and ``zt = z``.

Metrics
-------

QPSK LLRs
~~~~~~~~~

For a QPSK user the bit LLRs are ``L0 = 2 sqrt(2) Re(z) / (1 - var q0)`` and
``L1 = 2 sqrt(2) Im(z) / (1 - var q0)``, positive for bit value 0. Per user and iteration,
``pfd_map`` forms:

1. ``den = (2^37 - var * q0) >> 19`` as a signed value, clamped to ``[PFD_DEN_MIN, 2^18 - 1]`` with
   ``PFD_DEN_MIN = 16``.
2. ``(y, e) = recip(den)`` and ``C = rshr(PFD_K2R2 * y, 17)`` (``PFD_K2R2 = 46341``).

Each LLR is then ``ssat(rshr(v * C, e + 16 - sh), 127)`` for ``v`` the real or imaginary part of
``zt``, 8-bit with 2 fractional bits. A user whose ``q0`` is zero gets zero LLRs.

16-QAM metrics
~~~~~~~~~~~~~~

For a 16-QAM user ``pfd_map`` reduces each detector output to two metric values ``MI`` and ``MQ``,
8-bit with 4 fractional bits, which estimate the grid coordinates ``sqrt(10) z / q0`` of the sent
point. Per user and iteration it forms:

1. ``ds = max(0, bitlen(q0) - 18)`` and ``(yq, eq) = recip(q0 >> ds)``.
2. ``Cu = rshr(PFD_K16R10 * yq, 17)`` (``PFD_K16R10 = 103621``, which is ``16 sqrt(10) 2^11``).

Each value is then ``ssat(rshr(v * Cu, eq + ds + 11 - sh), 127)`` for ``v`` the real part of ``zt``
(``MI``) or its imaginary part (``MQ``). A user whose ``q0`` is zero gets ``MI = MQ = 0``.

The per-dimension metrics of a detector output are ``mI(k) = MI k - 8 k^2`` and
``mQ(k) = MQ k - 8 k^2`` for the grid coordinates ``k`` in ``{-3, -1, 1, 3}``, and its 16 symbol
metrics are

``gamma(d) = mI(kI[d]) + mQ(kQ[d])``

for ``d = 0 .. 15``. They are exact (``-906 <= gamma <= 618``), so only ``MI`` and ``MQ`` saturate.
``gamma(d)`` equals ``8 (|u|^2 - |u - k[d]|^2)`` with ``u = (MI + j MQ) / 16``, so it is the
Gaussian metric of Equation 2-22 with the mean and variance of Equations A-59 and A-60, scaled by
``8 / B`` and shifted by a term common to all 16 values, where

``B = q0 / (10 (1 - var q0))``.

Max-log decoding is invariant to that scale and shift, so the decoder works on ``gamma`` and the
soft-symbol step applies ``B``. The metric buffers therefore hold two values per symbol, as many
bits as a QPSK symbol's two LLRs.

Interleaving
~~~~~~~~~~~~

A QPSK user's bit table ``T`` (2,048 entries) maps channel bit position ``m`` to code bit position
``T[m]``. Symbol ``n`` carries channel bits ``2n`` (``d0``, real part) and ``2n + 1`` (``d1``,
imaginary part). The deinterleaved LLR of code position ``i`` is the LLR of the channel position
``m`` with ``T[m] = i``.

A 16-QAM user's symbol table ``T`` (1,024 entries) maps channel symbol ``n`` to code symbol
``T[n]``: symbol ``n`` carries all four code bits of trellis step ``T[n]`` (Section 2.1.3.1). The
deinterleaved metric values of step ``t`` are ``MI`` and ``MQ`` of the channel symbol ``n`` with
``T[n] = t``.

Soft values
~~~~~~~~~~~

From each extrinsic value ``X`` of a QPSK code bit (8 bits, 2 fractional bits), ``pfd_map`` forms
a soft component and a variance term from two constant tables:

* ``c(X) = floor(tanh(X / 8) / sqrt(2) * 2^14 + 0.5)`` for ``X >= 0`` and ``c(X) = -c(-X)``,
  Q1.14,
* ``v(X) = floor((1 - tanh(X / 8)^2) / 2 * 2^15 + 0.5)``.

The gather forms the soft symbol of symbol ``n`` as ``vbar[n] = c(X[T[2n]]) + j c(X[T[2n + 1]])``.

16-QAM soft symbols
~~~~~~~~~~~~~~~~~~~

For a 16-QAM user, ``pfd_map`` forms the soft symbol and variance term of each code symbol from
its 16 a posteriori values ``P(c)`` (see Outputs under Decoder), after Equations 2-46 and 2-20.
Per user and iteration, with ``(y, e)`` the reciprocal of ``den`` of the QPSK LLR scale,

``Bs = min(2^19 - 1, rshr(q0 * rshr(y * PFD_K10TH, 20), e + 9))``

(``PFD_K10TH = 104858``, which is ``2^20 / 10``), so that ``Bs`` is ``B`` with 12 fractional bits.
``Bs`` is zero when ``q0`` is zero. Per code symbol ``t``:

1. ``i(c) = min(63, rshr(P(c) * Bs, 13))`` for ``c = 0 .. 15``, the a posteriori value in units
   of a quarter of a natural log.
2. ``p(c) = E[i(c)]`` from the constant table ``E[i] = floor(2^13 exp(-i / 4) + 0.5)``
   (``E[0] = 8192``).
3. The sums ``S = sum p(c)``, ``NI = sum kI[c] p(c)``, ``NQ = sum kQ[c] p(c)`` and
   ``NE = sum (kI[c]^2 + kQ[c]^2) p(c)``, exact. ``S`` lies in 8,192 to 131,072, because the best
   symbol has ``P(c) = 0``.
4. ``(ys, es) = recip(S)``, ``Cm = rshr(ys * PFD_KR10, 16)`` (``PFD_KR10 = 20724``, which is
   ``2^16 / sqrt(10)``) and ``Cv = rshr(ys * PFD_K10TH, 20)``.
5. Soft symbol, Q1.14: ``sv = rshr(NI * Cm, es + 3) + j rshr(NQ * Cm, es + 3)``.
6. Variance term, Q1.15: ``W = NE S - NI^2 - NQ^2``, ``W1 = rshr(W * ys, es + 17)`` and
   ``v = min(rshr(W1 * Cv, es + 2), 32768)``.

``W`` is never negative, so ``v`` lies within 0 and ``Es``. The bound at ``Es`` acts on symbols
whose probability sits on opposite outer points, whose variance Equation 2-20 puts up to
``1.8 Es``. A user with zero gain gets ``p(c) = 8192`` for every ``c``, hence ``sv = 0`` and
``v = 32767``, one LSB below ``Es`` through the error of ``recip``. The gather forms
``vbar[n] = sv[T[n]]``.

Variance and peak
~~~~~~~~~~~~~~~~~

A user's variance is ``var = min(rshr(sum v, 10), 32768)`` (Q1.15), summed over its 2,048 code bit
terms (QPSK) or 1,024 code symbol terms (16-QAM). Its soft-value peak is the largest ``|c|``
(QPSK), or the largest ``|re|`` or ``|im|`` of its soft symbols ``sv`` (16-QAM).

Decoder
-------

Trellis
~~~~~~~

A trellis table has up to 16 states and 8 branches per state. Each branch has a valid flag, a
next state, a message symbol of up to 3 bits and a code symbol of up to 4 bits. The QPSK table
after reset is the rate-1/2 (5,7) code: the state is ``2 u[t-1] + u[t-2]``, the branch index is
the message bit ``u``, the next state is ``2u + u[t-1]``, and the code bits are
``c0 = u xor u[t-2]`` (5) and ``c1 = u xor u[t-1] xor u[t-2]`` (7). The code symbol value is
``c0 + 2 c1``. A block of 1,024 trellis steps carries 1,022 message bits and 2 tail bits of zero,
so the trellis starts and ends in state 0. Code bit ``i`` of step ``t`` is code position
``2t + i``.

The 16-QAM table after reset is the rate-3/4 four-state code of Section 3.3, the systematic
feedback encoder with parity-check polynomials ``h0 = 5`` and ``h1 = 2`` (octal). Message bit
``x1`` is coded, ``x2`` and ``x3`` pass uncoded, and the parity bit ``y0`` comes from the state:

========================== =========================================================
field                      value, for state ``s`` and branch ``b``
========================== =========================================================
state                      ``s = y0[t] + 2 y0[t-1]``, states 0 to 3
branch, message symbol     ``b = x1 + 2 x2 + 4 x3``, branches 0 to 7
next state                 ``((s >> 1) xor x1) + 2 (s & 1)``
code symbol                ``(s & 1) + 2 b``, that is ``y0 + 2 x1 + 4 x2 + 8 x3``
========================== =========================================================

Code bit ``ci`` of the table is label bit ``ci`` of the mapping, so ``y0`` and ``x1`` choose one of
the four subsets of the second partition level and the uncoded bits choose the point, as in Figure
2-5. Every state has two successors, each reached by four parallel transitions. In the thesis's
notation, ``a(n,0) = x1``, ``a(n,1) = x2``, ``a(n,2) = x3`` and ``c(n,i) = ci``.

Figure 3-15 is hard to read in the available copy. What can be read is three message bits of which
two pass to code bits 2 and 3, two delays and an adder on the path of the third, code bits 0 and 1
from that path, and a constraint length of 3. The code above is the four-state entry of the usual
tables of set-partitioned trellis codes for 16-QAM, and it matches all of these. Its squared free
distance is 16 in grid units (``1.6 Es``), set by the parallel transitions, and no four-state code
with parallel transitions on this mapping can exceed it. It is therefore taken as the thesis's
code, and the reset table of ``pfd_dec`` is kept.

A 16-QAM block of 1,024 steps carries 1,022 message symbols and two tail symbols with
``x2 = x3 = 0`` and ``x1`` chosen to return the encoder to state 0 (``x1 = s >> 1``, then
``x1 = s & 1``), so the trellis starts and ends in state 0. Message bit ``i`` of step ``t``
(``x1`` for ``i = 0``) is message bit ``3t + i``, and code symbol ``t`` is code position ``t``.

Branch metrics
~~~~~~~~~~~~~~

For QPSK the branch metric of a branch with code bits ``(c0, c1)`` at step ``t`` is
``g = (c0 == 0 ? L[2t] : 0) + (c1 == 0 ? L[2t+1] : 0)`` from the deinterleaved channel LLRs.

For 16-QAM the branch metric of a branch with code symbol ``c`` at step ``t`` is the symbol metric
``g = gamma(c)`` formed from the deinterleaved ``MI`` and ``MQ`` of step ``t``. Parallel
transitions carry different code symbols and therefore different metrics.

Recursions
~~~~~~~~~~

Path metrics are 16-bit (``PFD_PM_W``) and wrap around. Every comparison is on the wrapped
difference, which equals the true difference because the spread of path metrics at one step stays
below ``2^15``, so the model may compute them on unbounded integers. Maxima are taken over the
valid branches.

* Forward: ``alpha[0] = 0`` for state 0 and ``-4096`` (``PFD_PM_INIT``) for every other state.
  ``alpha[t+1][s'] = max over branches s -> s' of (alpha[t][s] + g[t](branch))``.
* Backward, in windows of 32 steps (``PFD_WIN``). Window ``w`` covers steps ``32w .. 32w+31``.
  Its recursion starts at ``T = min(32(w+2), 1024)``: at ``T = 1024`` with ``0`` for state 0 and
  ``-4096`` for the others, otherwise with ``0`` for every state. It runs backwards from ``T``,
  ``beta[t][s] = max over branches s -> s' of (g[t](branch) + beta[t+1][s'])``, and the values for
  ``t`` from ``32w + 32`` down to ``32w + 1`` are the ones used by window ``w``. Values between
  ``32(w+1)`` and ``T`` are training only and are computed again by the next window.

Outputs
~~~~~~~

For step ``t`` and branch ``b`` from ``s`` to ``s'`` let ``m(b) = alpha[t][s] + g[t](b) + beta[t+1][s']``.

* Code bit a posteriori value: ``A[2t+i] = max_{b: ci(b) = 0} m(b) - max_{b: ci(b) = 1} m(b)``.
* Extrinsic value: ``X[2t+i] = ssat(A[2t+i] - L[2t+i], 127)``.
* Message bit a posteriori value: ``U[t] = max_{b: u(b) = 0} m(b) - max_{b: u(b) = 1} m(b)``,
  hard decision ``u[t] = (U[t] < 0)``.

A 16-QAM decode has no extrinsic values. Its outputs are:

* Code symbol a posteriori values, for ``c = 0 .. 15``:
  ``P[t](c) = min(1023, max_b m(b) - max_{b: code(b) = c} m(b))``, 10-bit unsigned, and 1023 for a
  code symbol that no valid branch carries. The best code symbol has ``P = 0``.
* Message bit a posteriori values ``Ui[t]`` for bits ``i = 0 .. 2`` of the message symbol, as
  ``U[t]`` above on bit ``i``, and hard decisions ``ui[t] = (Ui[t] < 0)``.

CRC
~~~

The last 16 message bits are the CRC-16 of the preceding message bits: polynomial 0x1021, register
initial value 0xffff, message bits fed in order (first bit first), no reflection and no final XOR.
The CRC field holds the register's bit 15 first. The check passes when the register after all
message bits is zero: 1,022 bits for QPSK, 3,066 for 16-QAM (steps 0 to 1,021). The bit packet
carries the message bits before the CRC field, 1,006 for QPSK and 3,050 for 16-QAM. A user whose
gain ``q0`` is zero fails the check whatever its bits are, because a user with no signal must never
be reported as good.
