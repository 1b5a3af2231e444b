Linear datapath
===============

The linear datapath sits between admission and the detectors. In uplink the
MAC array (``kur_mac_array``) forms the matched-filter vector ``b`` of each
received vector and the triangular solver (``kur_trisolve``) turns it into
the reduced received vector ``z`` that the tuple-search engines take. In
downlink the solver solves for the precoder weights ``w`` of each layer
vector and the MAC array multiplies them by the channel. The context store
(``kur_context``) fetches each channel, keeps its rows in the H store, starts
its preprocessing and publishes the result to both units and to the engines.

Every step below is defined on integers, so you can write a bit-exact model
from this page and :doc:`preprocessing`. The operators ``rnd`` (round half
up by a power of two, a left shift for a shift of zero or less) and ``sat``
(clamp) are those of :doc:`preprocessing`. A complex rounding or saturation
acts on the real and imaginary parts separately, and a fixed-point value is
written as the integer that holds it.

Formats
-------

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Quantity
     - Format
     - Notes
   * - ``h[a][k]``, ``y[a]``, ``s[k]``
     - signed Q16.0
     - sample LSB, as in the channel matrices and streams
   * - ``d``
     - unsigned Q1.16
     - constellation scale of :doc:`preprocessing`
   * - ``R[t][u]``
     - signed Q2.16
     - row t of the broadcast for level t
   * - ``inv_r[t]``
     - unsigned Q8.16
     - ``1/r_tt`` of level t
   * - ``b[t]``
     - signed Q16.16, 32 bits
     - matched filter, saturating
   * - ``z[t]``, ``u[t]``, ``w[t]``
     - signed Q8.16, 24 bits
     - solver outputs, saturating
   * - solver residual ``q[t]``
     - signed Q11.16, 27 bits
     - saturating
   * - ``beta``
     - unsigned Q2.14
     - from the descriptor
   * - ``x[a]``
     - signed Q16.0
     - precoder output, saturating

N is the job's layer count, A its antenna count, ``exp`` the channel's block
exponent and ``perm[t]`` the layer at level t, all as published by the
preprocessing. Values of levels at or above N are zero wherever they appear
in a vector.

Uplink matched filter
---------------------

The normalized R of a context satisfies ``R^H R = 2^(-2 exp) P^T D (H^H H +
rho I) D P`` in sample units, up to rounding. With ``b = 2^(-2 exp) P^T D H^H
y`` and ``z = R^-H b``, the detector metric ``||z - R x||^2`` equals ``2^(-2
exp) (||y - H D x||^2 + rho ||D x||^2)`` plus a constant, for x the odd
integer points of each level. For each level ``t < N`` with layer ``k =
perm[t]`` and constellation scale ``d`` of that layer's modulation:

.. code-block:: text

   acc[t] = sum over a < A of conj(h[a][k]) * y[a]            (exact)
   b[t]   = sat(rnd(d * acc[t], 2 exp), -2^31, 2^31 - 1)

``conj(h) * y`` has the real part ``hr yr + hi yi`` and the imaginary part
``hr yi - hi yr``. ``acc`` needs 38 bits. Lanes of the last ingress beat at
or past A take no part, whatever they hold.

Forward substitution
--------------------

The solver computes ``z = R^-H b`` level by level, from ``t = 0`` upwards.
Each residual is rounded and saturated once, and each ``z[t]`` once:

.. code-block:: text

   acc  = 2^16 * b[t] - sum over m < t of conj(R[m][t]) * z[m]     (exact)
   q[t] = sat(rnd(acc, 16), -2^26, 2^26 - 1)
   z[t] = sat(rnd(q[t] * inv_r[t], 16), -2^23, 2^23 - 1)

``conj(R) * z`` has the real part ``Rr zr + Ri zi`` and the imaginary part
``Rr zi - Ri zr``. Because ``r_tt`` is below 2, ``inv_r[t]`` is above 1/2, so
a residual large enough to saturate q also saturates z. The saturation of q
therefore never changes a result. For ``t >= N``, ``z[t] = 0``.

Downlink precoder
-----------------

A downlink job computes ``x = beta H (H^H H + alpha I)^-1 s`` as though H, s
and x were Q1.15 fractions. In sample units this is ``x = beta 2^15 H (H^H H
+ alpha I)^-1 s``. The preprocessing runs with D the identity and rho equal
to alpha, so ``R^H R = 2^(-2 exp) P^T (H^H H + alpha I) P``, and the weight
matrix is never formed:

1. Take the layer symbols into tree order and scale them down by 8 to
   leave headroom for channels with a condition number up to 30:
   ``v[t] = rnd(s[perm[t]], 3)`` for ``t < N``. The Q8.16 integer ``v[t]``
   holds ``s * 2^-19``.
2. Solve ``R^H u = v`` by forward substitution exactly as in uplink, with
   ``v[t]`` in place of ``b[t]``, giving ``u[t]``.
3. Solve ``R w = u`` by backward substitution, from ``t = N - 1`` down to 0:

   .. code-block:: text

      acc  = 2^16 * u[t] - sum over t < m < N of R[t][m] * w[m]      (exact)
      q[t] = sat(rnd(acc, 16), -2^26, 2^26 - 1)
      w[t] = sat(rnd(q[t] * inv_r[t], 16), -2^23, 2^23 - 1)

4. Multiply by the channel in tree order and scale. The block exponent and
   the factor ``2^(15 + 3 - 16 - 14)`` of the formats fold into one shift:

   .. code-block:: text

      acc[a] = sum over t < N of h[a][perm[t]] * w[t]                (exact)
      x[a]   = sat(rnd(beta * acc[a], 2 exp - 4), -2^15, 2^15 - 1)

A sample is saturated when its I part, its Q part or both were clamped in
step 4. The MAC array reports the number of saturated samples of each
vector (0 to A) with the vector, and the job adds them up.

Note that the downlink is not yet built in the MAC array or the solver. Both
raise an assertion error in simulation if a downlink vector reaches them.

Context store
-------------

The store holds four contexts. Channel c of a job (``c = 0`` to
``ceil(vectors/G) - 1``) uses context ``c mod 4``. Channels are allocated
in order, each once its context is free. The store counts channels and their
first vectors (``c * G``) by accumulation, so it needs no divider, and stops
at the first channel whose first vector is at or past ``vectors`` or the
job's stop position. Such a channel is never fetched.

Each context moves through these states:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Left when
   * - free
     - the context is allocated to the next channel and its fetch is issued
   * - fetching
     - the last beat of the fetch has been written
   * - fetched
     - the Gram and Cholesky unit accepts the channel's start (a channel past
       the stop by then is dropped and the context freed)
   * - factorizing
     - the last broadcast beat (published) or a failed done pulse (failed)
   * - published
     - every vector of the channel has been admitted and released
   * - failed
     - the next job starts

A fetch reads ``A`` beats from ``chan_base + c * chan_stride`` (the address
is accumulated as well) and writes beat a into row a of the context's H
store. One fetch is outstanding at a time, which takes well under one
channel period. A beat with its error flag set raises the channel read error
once, with stop ``c * G`` and fault c, and the context becomes failed after
its last beat. From then on the store allocates no later channel, because
admission stops at that channel.

The store forwards every broadcast beat of the Gram and Cholesky unit on
``bcast_o`` one cycle later and marks the context published with the last
beat. A context is released once its channel has no vector left to admit,
which means that the channel's next vector is at or past its last vector
(``min(c * G + G, vectors)``) or at or past the job's stop position, and its
reference count is zero. The count rises with each admission and falls with
each release. At ``job_start_i`` every context becomes free.

The H store is one 128 by 256-bit array, row ``32 * ctx + a``. Its read port
serves the Gram and Cholesky unit and the MAC array bank loader, the two
alternating when both request. Read data returns one cycle after the grant
with a valid for the requester. ``idle_o`` is high when no fetch is
outstanding, no channel waits to start or is being factorized and no read
is in flight.

MAC array
---------

The array holds 64 complex multipliers in eight rows (layers) of eight
columns (antennas), and two banks of weights. Each bank holds one channel's
H in layer order, so the loader needs nothing but the rows of the H store
and can start as soon as the channel has been published. The permutation
into tree order and the constellation scale are applied to the eight sums at
the end of each vector.

Uplink vectors use the array in one of two shapes. With N above 4, each
cycle takes 8 antennas for all 8 layers. With N of 4 or less, the lower and
upper rows take different 8-antenna halves of one beat, so each cycle takes
16 antennas for 4 layers. Because one ingress beat carries 16 antennas, the
array never needs more than one beat a cycle.

.. list-table:: Uplink cycles per vector
   :header-rows: 1
   :widths: 30 35 35

   * - Layers
     - Cycles per vector
     - A = 32
   * - 1 to 4
     - ``ceil(A/16)``
     - 2
   * - 5 to 8
     - ``ceil(A/8)``
     - 4

At 5 and 6 layers this is more than ``ceil(N A / 64)``. The shadow bank is
loaded from the H store while the active bank serves the current channel,
and the banks swap with the first vector of the next channel without a lost
cycle. A bank is reloaded once no vector that uses it remains in the array.

Triangular solver
-----------------

The solver keeps its own copy of ``R`` and ``inv_r`` of every context,
written from the broadcast, so vectors of different channels follow each
other without a gap. It is a pipeline with one stage group per level, and
every group takes the vector's earlier results at once. The solver takes one
vector a cycle, whatever N, so it meets one 8-layer vector every 4 cycles
and one 4-layer vector every 2 cycles with room to spare.

Measured results
----------------

The unit testbench in ``dv/unit/linear`` drives the MAC array and the solver
together and checks every ``b`` and ``z`` against a Python model of this page
(``linear_ref.py``), over sizes from 1 to 8 layers and 8 to 32 antennas,
saturating channels and negative block exponents, with random input gaps and
output backpressure. Run ``dv/unit/linear/run_linear.sh``. The rate runs
use six channels of 96 vectors with no gaps and no backpressure.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Cycles per vector
     - Figure
   * - 8 layers, 32 antennas
     - 3.998 in, 3.995 out
     - 4
   * - 4 layers, 32 antennas
     - 2.000 in, 1.998 out
     - 2

Quick synthesis at the ASAP7 slow corner with a 3.0 ns clock met timing for
all three units by the synthesis estimate before layout. The MAC array came
to about 234,000 cells (27,700 registers), the solver to 176,000 (23,900
registers) and the context store to 5,300 plus the H store macros.

Ports
-----

The ports of the three units are those of ``rtl/kur_top.sv``. These rules
complete them:

* ``vec_i.first`` and ``vec_i.last`` mark a vector's first and last beat.
* Every ``chan_rd_req`` that the DMA accepts returns exactly ``beats`` beats,
  the last one with ``last`` set, also when the job has been stopped.
* Every channel started on ``chol_start`` ends with exactly one
  ``chol_done_valid_i``, after its last broadcast beat when it publishes.
* A context's broadcast ends before its first vector reaches the solver.
