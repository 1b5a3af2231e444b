Channel preprocessing
=====================

The Gram and Cholesky unit turns one channel matrix into the triangular
factor that the solver and the tuple-search engines use. For every channel it
reads the A rows of H from the context's H store, forms the scaled and
regularized Gram matrix, picks a block exponent, factorizes the normalized
matrix with symmetric pivoting and publishes one broadcast beat per tree
level. At the start of a job it also derives the job's LLR scale,
sphere-clip distance and a priori weight. Every step below is defined on integers, so you can
write a bit-exact model from this page alone.

Notation
--------

N is the job's layer count and A its antenna count. Layers are the columns of
H (``l`` = 0 to N-1). Levels are positions in the detection tree: level 0 is
the leaf and is factorized first, level N-1 is the root and is factorized
last. ``perm[k]`` is the layer placed at level k.

Unless a step says otherwise, these operators apply to integers:

* ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s > 0 (round half up,
  also for negative x) and ``x * 2^(-s)`` for s <= 0.
* ``sat(x, lo, hi)`` clamps x to the range [lo, hi].
* ``lz(x)`` of a positive integer is the bit position of its leading one
  (``lz(1)`` = 0).
* Complex values are pairs of integers. A complex rounding or saturation acts
  on the real and imaginary parts separately.

Formats
-------

A format ``Qi.f`` holds ``value * 2^f`` as an integer. Signed formats are two's
complement with i integer bits including the sign.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Quantity
     - Format
     - Notes
   * - ``h[a][l]``, I and Q
     - signed Q16.0
     - sample LSB
   * - ``n0``, ``rho``
     - unsigned Q24.8
     - squared sample LSB
   * - ``llr_scale``
     - unsigned Q8.8
     - LLR LSBs per natural-log unit
   * - ``llr_clip``
     - integer 1 to 127
     - LLR LSBs
   * - ``pivot_threshold``
     - unsigned Q0.16
     - normalized units
   * - scale constants ``d``, ``dd``
     - unsigned Q1.16, Q1.24
     - see `Constellation scale`_
   * - Gram sums ``hh``
     - signed, 40 bits
     - exact
   * - working matrix ``S``
     - signed Q20.20, at most 24 bits used
     - normalized units
   * - inverse tracking ``T``
     - signed Q16.16
     - never overflows
   * - inverse row ``X``
     - signed Q6.12, saturating
     -
   * - inverse diagonal ``C``
     - unsigned Q16.16
     - never overflows
   * - R entries, ``r_ll``, ``e_ll``
     - signed Q2.16
     - 18 bits, saturating
   * - weights ``w[l]``, ``w_ll``
     - unsigned Q2.24
     - 26 bits, saturating
   * - pivot reciprocal ``y``
     - unsigned Q8.20
     - 28 bits
   * - ``1/r_ll``
     - unsigned Q8.16
     - 24 bits
   * - block exponent ``exp``
     - signed, 6 bits
     - -8 to 18 in practice
   * - LLR scale
     - 16-bit mantissa, signed 8-bit exponent
     - see `Job constants`_
   * - clip distance
     - unsigned Q8.16, 24 bits
     - normalized metric units

Constellation scale
-------------------

A square M-QAM layer carries ``s = d * x`` with x the odd-integer points
(QPSK +-1, 16-QAM +-1 and +-3, and so on) and ``d = 1/sqrt(2(M-1)/3)``, so the
symbols have unit energy. The table gives ``d`` and ``d^2`` as unsigned Q1.16
integers, each ``floor(65536 * value + 1/2)``. The matched filter uses ``d``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Modulation
     - ``2(M-1)/3``
     - ``d``
     - ``d^2``
   * - QPSK
     - 2
     - 46341
     - 32768
   * - 16-QAM
     - 10
     - 20724
     - 6554
   * - 64-QAM
     - 42
     - 10112
     - 1560
   * - 256-QAM
     - 170
     - 5026
     - 386

The Gram matrix uses the pair constant ``dd(l, m) = rnd(d_l * d_m, 8)``, an
unsigned Q1.24 integer formed from the ``d`` integers of the two layers'
modulations. Because it is the product of the same ``d`` values that the
matched filter uses, the Gram matrix and the matched filter see one D. Rows
and columns follow the modulation order above.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - ``dd``
     - QPSK
     - 16-QAM
     - 64-QAM
     - 256-QAM
   * - QPSK
     - 8388626
     - 3751449
     - 1830470
     - 909804
   * - 16-QAM
     - 3751449
     - 1677673
     - 818598
     - 406870
   * - 64-QAM
     - 1830470
     - 818598
     - 399424
     - 198527
   * - 256-QAM
     - 909804
     - 406870
     - 198527
     - 98675

In downlink D is the identity, so every ``dd`` is 2^24 and ``rho`` holds
alpha.

Gram matrix
-----------

The unit accumulates, for ``0 <= m <= n < N``, the exact sums

.. code-block:: text

   hh[m][n] = sum over a < A of conj(h[a][m]) * h[a][n]

and forms the regularized entries in units of 2^-8 and then the scaled
entries in units of 2^-32:

.. code-block:: text

   q[m][n] = 256 * hh[m][n] + (rho if m == n else 0)
   p[m][n] = dd(m, n) * q[m][n]            (real and imaginary part)

These are exact. The real diagonal ``p[l][l]`` is never negative. Entries of
layers at or above N do not exist for the rest of this page.

Block exponent
--------------

Let ``pmax`` be the largest ``p[l][l]`` over ``l < N``. The block exponent is

.. code-block:: text

   exp = floor((lz(pmax) - 32) / 2)        if pmax > 0
   exp = 0                                 if pmax = 0

so the largest normalized diagonal ``pmax * 2^(-32 - 2 exp)`` lies in [1, 4).
Normalized values are true values times ``2^(-2 exp)``, and R is scaled by
``2^(-exp)``. The normalized Gram matrix, in Q.20, is

.. code-block:: text

   g[l][l] = sat(rnd(p[l][l], 12 + 2 exp), 0, 2^22 - 1)
   g[m][n] = sat(rnd(p[m][n], 12 + 2 exp), -(2^22 - 1), 2^22 - 1)    m < n

and the normalized regularization weight of each layer, in Q2.24, is

.. code-block:: text

   w[l] = sat(rnd(dd(l, l) * rho, 8 + 2 exp), 0, 2^26 - 1)

The weight never exceeds the layer's normalized diagonal, so the saturation
only acts on a diagonal that rounds up to 4. The weight keeps eight more
fraction bits than R because the block exponent follows the strongest layer.
A 256-QAM layer beside QPSK layers then has a weight of a few Q2.16 LSBs, and
the engines multiply its error by up to 224 (``xmax^2 - x^2``).

Reciprocal square root
----------------------

The unit has no divider. Every reciprocal comes from a seed table on a
mantissa ``M``, an unsigned Q2.20 integer in [2^20, 2^22). The table splits
that range into 192 intervals of width 1/64 and takes the offset ``u`` of M
from the middle ``c = (i + 1/2) / 64`` of its interval:

.. code-block:: text

   i  = floor(M / 2^14)                    (64 to 255)
   u  = M - 2^14 i - 2^13                  (-2^13 to 2^13 - 1)

The job constants use the tangent of ``m^(-1/2)`` at c, which is one Newton
step from the seed ``c^(-1/2)``:

.. code-block:: text

   y1 = TA[i] - rnd(TB[i] * M, 18)         (unsigned Q1.20)
   TA[i] = floor(1.5 * c^(-1/2) * 2^20 + 1/2)     (21 bits)
   TB[i] = floor(0.5 * c^(-3/2) * 2^18 + 1/2)     (17 bits)

Its relative error stays below 2.33e-5 over the whole range.

The pivots of the factorization use the second-order Taylor polynomial at
c, because the row of a step and its diagonal both carry the reciprocal's
relative error e. R^H R then differs from the Gram matrix by ``2e`` along
the pivot's row, which moves the smallest eigenvalue of a channel with two
nearly parallel columns of one norm by about ``e K^2 / 2`` at condition
number K.

.. code-block:: text

   y2 = QA[i] - rnd(QB[i] * u, 18) + rnd(QC[i] * rnd(u * u, 14), 14)     (unsigned Q1.24)
   QA[i] = floor(c^(-1/2) * 2^24 + 1/2)           (24 bits, 2^23 < QA[i] < 2^24)
   QB[i] = floor(0.5 * c^(-3/2) * 2^22 + 1/2)     (21 bits)
   QC[i] = floor(0.375 * c^(-5/2) * 2^12 + 1/2)   (11 bits)

Its relative error stays below 2.3e-7 (about 2^-22), and 2^23 < y2 < 2^24.
All five tables live in a generated package, ``rtl/kur_rsqrt_table_pkg.sv``,
written by ``rtl/gen/gen_rsqrt_table.py``.

For a pivot ``x`` (Q.20 integer, 16 <= x < 2^22) the unit normalizes by an
even shift and scales back:

.. code-block:: text

   k  = floor((21 - lz(x)) / 2)            (0 to 8)
   M  = x * 4^k
   y  = rnd(y2(M) * 2^k, 4)                (1/sqrt(x), unsigned Q8.20, y < 2^28)

The rounding to Q8.20 keeps the relative error of y below 1.2e-6.

Cholesky factorization
----------------------

The working matrix S starts as g. Only its upper triangle by layer index is
stored. When a step needs ``S[p][m]`` with ``m < p`` it reads the stored
``S[m][p]`` with its imaginary part negated. Factorization k (k = 1 or 2) runs
N steps. Step ``t`` (t = 0 to N-1) places one layer at level t:

1. Pivot. Among the remaining layers, take the one with the smallest
   ``S[p][p]``, the lowest layer index winning a tie. In factorization 2 the
   held layer ``j`` is not a candidate while another layer remains.
2. Check. If ``S[p][p] < 16 * max(pivot_threshold, 1)`` the channel fails
   (see `Pivot failure`_). The comparison is signed, so a pivot that rounding
   drove below zero also fails.
3. Reciprocal. ``y = rsqrt(S[p][p])`` in Q8.20 as above.
4. Row. For every remaining layer ``m`` other than p,
   ``v[m] = sat(rnd(S[p][m] * y, 24), -2^17, 2^17 - 1)``. For p and for
   layers already placed, ``v[m] = 0``. The level's outputs are

   .. code-block:: text

      r_tt  = sat(rnd(S[p][p] * y, 24), -2^17, 2^17 - 1)
      inv_r = rnd(y, 4)
      c_tt  = sat(rnd(w[p] * y, 28), -2^17, 2^17 - 1)
      e_tt  = sat(r_tt - c_tt, -2^17, 2^17 - 1)
      w_tt  = w[p]
      perm[t] = p

   and ``v[m]`` is R's entry at level t in the column of layer m.
5. Update. For every stored entry ``m <= n``:

   .. code-block:: text

      S[m][n] = S[m][n] - rnd(conj(v[m]) * v[n], 12)

   The complex product is exact, ``re = vr_m vr_n + vi_m vi_n`` and
   ``im = vr_m vi_n - vi_m vr_n``, and each part is rounded once. On the
   diagonal this subtracts ``rnd(|v[m]|^2, 12)``.

Factorization 1 also tracks the diagonal of G^-1. T starts as the identity
(``T[m][j] = 2^16`` if m = j, else 0, for m, j < N) and C as zero. In step 4 and
5 of each step it adds, for every layer j:

.. code-block:: text

   X[j]    = sat(rnd(T[p][j] * y, 24), -2^17, 2^17 - 1)        (Q6.12)
   T[m][j] = T[m][j] - rnd(conj(v[m]) * X[j], 12)              every m
   C[j]    = C[j] + rnd(Xr_j^2 + Xi_j^2, 8)

At the end ``C[j]`` approximates ``(g^-1)[j][j]`` in Q.16, because X builds
up ``R^-H`` one row per level. X saturates at +-32, which affects only a
layer whose inverse diagonal is already large, as every column of T evolves
on its own.

Ordering
--------

The root is the most reliable layer: the one with the smallest ``C[j]``, the
lowest layer index winning a tie. If factorization 1 already placed that
layer at level N-1, its results are published. Otherwise the unit restores
S to g and runs factorization 2 with ``j`` held for last, and publishes that
one. Every other level takes the greedy pivot of step 1. With one layer the
unit runs factorization 1 alone.

A pivot check applies to every step of every factorization that runs. A
failure in factorization 1 ends the channel before factorization 2.

As an example, take g with ``g00 = 1`` (layer 0 orthogonal to the others),
``g11 = g22 = 2`` and ``g12 = 1.8``. Factorization 1 places layer 0, then
layer 1 (tie with layer 2), then layer 2 with pivot 0.38. The inverse
diagonal is 1 for layer 0 and 2.63 for layers 1 and 2, so the unit runs
factorization 2 with layer 0 held, which places layers 1, 2 and 0 with the
root pivot 1.

Job constants
-------------

At ``job_start_i`` the unit computes the job's LLR scale and clip distance
in a small floating-point format: a value is ``m * 2^(x - 15)`` with m in
[2^15, 2^16), or zero with m = 0 and x = 0. The operations are:

.. code-block:: text

   flt(V, f):      V > 0 integer holding V * 2^-f
                   L = lz(V)
                   m = V * 2^(15 - L)            if L <= 15
                   m = rnd(V, L - 15)            otherwise
                   x = L - f
                   if m = 2^16: m = 2^15, x = x + 1
   fmul(a, b):     P = a.m * b.m
                   m = rnd(P, 16), x = a.x + b.x + 1     if P >= 2^31
                   m = rnd(P, 15), x = a.x + b.x         otherwise
                   if m = 2^16: m = 2^15, x = x + 1
   frsqrt(a):      M = a.m * 2^5, j = a.x / 2            if a.x is even
                   M = a.m * 2^6, j = (a.x - 1) / 2      if a.x is odd
                   result = flt(y1(M), 20 + j)

Either operand of fmul being zero gives zero. With these:

.. code-block:: text

   n      = flt(n0, 8)
   l      = flt(llr_scale, 8)
   inv_n0 = fmul(frsqrt(n), frsqrt(n))
   s_job  = fmul(inv_n0, l)                   (llr_scale / N0)
   inv_l  = fmul(frsqrt(l), frsqrt(l))
   w_job  = fmul(n, inv_l)                    (N0 / llr_scale)
   c_job  = fmul(w_job, flt(llr_clip, 0))     (clip * N0 / llr_scale)

If ``n0`` or ``llr_scale`` is zero, ``s_job``, ``w_job`` and ``c_job`` are
zero. ``w_job`` and ``c_job`` are in unnormalized metric units (squared
sample LSB). ``w_job`` is the a priori weight, the metric distance that one
LLR LSB stands for, so that ``w_job * s_job = 1`` up to rounding. The unit
takes no channel while the job constants are being computed.

Each published context then carries the values of its own channel, in
normalized metric units, so that a metric difference Delta of the normalized
R gives ``LLR = Delta * s``:

.. code-block:: text

   scale_mant = s_job.m
   scale_exp  = sat(s_job.x + 2 exp, -128, 127)      s = scale_mant * 2^(scale_exp - 15)
   clip_dist  = sat(rnd(c_job.m, -(c_job.x + 1 - 2 exp)), 0, 2^24 - 1)
   prior_w    = sat(rnd(w_job.m, -(w_job.x + 9 - 2 exp)), 0, 2^32 - 1)

``clip_dist`` is ``c_job * 2^(-2 exp)`` in Q8.16 and ``prior_w`` is
``w_job * 2^(-2 exp)`` in Q8.24. A zero ``s_job`` gives ``scale_mant = 0``
and ``scale_exp = 0``. Note that the block exponent moves ``prior_w`` the
same way as ``clip_dist`` and the opposite way to the scale, so the product
of a context's weight and scale stays 1 on every channel. Every job computes
``prior_w``, and only a priori jobs use it (:doc:`detection`).

Publication
-----------

A channel that passes produces N ``ctx_bcast_t`` beats on ``row_o``, one a
cycle, for levels 0 to N-1 in that order, with ``last`` set on level N-1.
``done_valid_o`` follows one cycle after the last beat with
``done_failed_o`` low.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value at level t
   * - ``ctx``
     - ``start_ctx_i`` of the channel
   * - ``level``, ``last``
     - t, and t = N-1
   * - ``r[u]``
     - ``R[t][u]``: zero for u < t, ``(r_tt, 0)`` for u = t, ``v[perm[u]]``
       of step t for t < u < N, zero for u >= N
   * - ``inv_r``, ``e``, ``w``
     - ``inv_r``, ``e_tt``, ``w_tt`` of step t
   * - ``layer``, ``mod``
     - ``perm[t]`` and its modulation from the job (QPSK in downlink)
   * - ``block_exp``
     - ``exp``
   * - ``scale_mant``, ``scale_exp``, ``clip_dist``, ``prior_w``
     - see `Job constants`_
   * - ``beta``
     - the job's ``beta``, unchanged

The published R satisfies ``R^H R = P^T g P`` up to rounding, with P the
permutation matrix of ``perm``. For the solver and the engines ``R[t][u]`` is
the weight of level u's symbol in the reduced received value of level t.
The metric of a level is ``|z_t - sum over u >= t of R[t][u] x_u|^2``, and
the engines subtract ``w_tt * |x_t|^2`` from it so that uplink
regularization does not bias the metric, because
``||z - R x||^2 = ||y - H D x||^2 + rho ||D x||^2 + const`` in true units.

Pivot failure
-------------

A channel whose pivot fails publishes no beat. A few cycles after the failed
check the unit raises ``err_valid_o`` with ``err_o.code = CodePivot``,
``err_o.stop = start_first_i`` and ``err_o.fault = start_channel_i``, and
``done_valid_o`` with ``done_failed_o`` high.

Stop
----

A factorization whose ``start_first_i`` is at or past ``job_stop_i`` stops
within two cycles of the change. The unit checks in every cycle until
publication begins. It publishes nothing, raises no error, and signals
``done_valid_o`` with ``done_failed_o`` high. Once publication has begun, it
completes. Rows already requested from the H store are still received and
dropped.

Interface and timing
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Use
   * - ``job_i``, ``job_start_i``
     - in
     - job constants, held for the whole job, and a one-cycle start pulse
   * - ``job_stop_i``
     - in
     - the job's fetch limit (``job_fetch_limit_o`` of the job unit): the
       stop position, or one past it while a channel error can still replace
       the kept code (:doc:`interface`, Errors)
   * - ``start_valid_i``, ``start_ready_o``
     - in, out
     - channel start with ``start_ctx_i``, ``start_channel_i`` and
       ``start_first_i``
   * - ``h_rd_valid_o``, ``h_rd_ready_i``, ``h_rd_o``
     - out, in
     - row reads, rows 0 to A-1 of the channel's context
   * - ``h_data_valid_i``, ``h_data_i``
     - in
     - row data in request order, any latency
   * - ``row_valid_o``, ``row_o``
     - out
     - one beat per level
   * - ``done_valid_o``, ``done_failed_o``
     - out
     - one pulse per started channel
   * - ``err_valid_o``, ``err_o``
     - out
     - pivot failure

``h_data_i`` has no ready, so the unit keeps at most four row reads
outstanding or buffered. Entry l of a row lies in bits ``32l`` to ``32l+31``,
I in the lower half. ``start_ready_o`` is high only while the unit is idle
and the job constants are done. The unit handles one channel at a time.

The Gram accumulation takes one cycle per row for N <= 4 and two for N > 4.
Normalization takes about N(N+1)/2 + N + 15 cycles, and each factorization
step takes 11 cycles. With the second factorization, an 8-layer,
32-antenna channel takes about 324 cycles from the start handshake to
``done_valid_o`` and a 4-layer one about 177, against the specification's
limits of 384 and 192. The job constants take about 80 cycles after
``job_start_i``.
