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
   holds ``s * 2^-19``. Symbol lanes at or above N are ignored.
2. Solve ``R^H u = v`` by forward substitution exactly as in uplink, with
   ``v[t]`` in place of ``b[t]``, giving ``u[t]``.
3. Solve ``R w = u`` by backward substitution, from ``t = N - 1`` down to 0:

   .. code-block:: text

      acc  = 2^16 * u[t] - sum over t < m < N of R[t][m] * w[m]      (exact)
      q[t] = sat(rnd(acc, 16), -2^26, 2^26 - 1)
      w[t] = sat(rnd(q[t] * inv_r[t], 16), -2^23, 2^23 - 1)

   ``R * w`` has the real part ``Rr wr - Ri wi`` and the imaginary part
   ``Rr wi + Ri wr``.

4. Multiply by the channel in tree order and scale:

   .. code-block:: text

      acc[a] = sum over t < N of h[a][perm[t]] * w[t]                (exact)
      x[a]   = sat(rnd(beta * acc[a], 2 exp - 4), -2^15, 2^15 - 1)

   The shift gathers the block exponent, the factor 8 of step 1 and the
   formats of beta (Q2.14) and of the Q1.15 output, because ``beta 2^-14 *
   2^15 * 2^19 * 2^-16 * 2^(-2 exp)`` is ``beta 2^(4 - 2 exp)``. ``acc[a]``
   needs 44 bits and ``beta * acc[a]`` 60 bits.

A sample is saturated when its I part, its Q part or both were clamped in
step 4. The MAC array reports the number of saturated samples of each
vector (0 to A) once its last beat has left, and the job adds them up.

The arithmetic keeps the output within -40 dB EVM of the floating-point
precoder for channels with a condition number up to 30 when the symbols are
drawn independently for every layer and vector, have an rms magnitude of at
least 4,096 LSB, and no sample saturates. Steps 1 to 3 round v, u and w to
integers, so smaller symbols lose accuracy, most where w is small: on
well-conditioned channels, with QPSK, whose rounding errors repeat on every
vector, and for symbols along the strongest direction of a poorly
conditioned channel, such as one symbol repeated on every layer where that
direction weights the layers alike, which can miss -40 dB at 4,096 LSB rms.
The rounding of the factor sets a floor that larger symbols do not lower,
highest on two nearly parallel columns of one norm near a condition number
of 30, where the error lies 48 dB below the output at 4,096 LSB rms and
49 dB at 16,384. Over the measured jobs the error lies 49 dB or more below
the output at 16,384 LSB rms (see `Measured results`_).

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
outstanding, no channel is due for allocation, waits to start or is being
factorized, no read is in flight, no broadcast row or channel error is being
sent and the MAC array reports its bank loader idle (``bank_idle_i``). The
job unit closes a job only while ``idle_o`` is high.

MAC array
---------

The array holds 64 complex multipliers in eight rows of eight columns, and
two banks of weights. One row in one cycle of a vector is a slot, and a slot
multiplies one layer by one antenna group (group g holds antennas 8g to
8g + 7). The job's slot map gives the layer and the group of every row and
cycle, and each bank holds one channel's H laid out by that map, so the array
reads the weights of a cycle in one access. The access is made when the
cycle issues, together with the selection of its samples, and the multipliers
take the weights from a register in the next cycle. The shadow bank is loaded from the
H store while the active bank serves the current channel, and the banks swap
with the first vector of the next channel without a lost cycle. A bank is
reloaded once no vector that uses it remains in the array.

A load writes all 32 antenna positions of the bank. Antennas 0 to A - 1 come
from the rows of the H store, the positions at or past A are written with
zeros, and a slot whose layer is at or past N gets zero as well. Every weight that the array reads has therefore been
written by the load of its own channel, and no sum depends on the state of the
banks after power-up. A load takes 32 writes whatever A is.

The loader takes published channels in context order. ``load_idle_o`` is
low while a load runs and while a published channel can start its load on a
free bank. A channel can be published just before the job's stop falls to
its first vector, and its load then runs although no vector of it is
admitted, so the job waits for it before it closes. A published channel that
waits for a full bank is left to the next job start, which clears it,
because a bank is freed only when a vector issues from the other bank.

Uplink vectors use one of three maps, chosen from N and A when the job starts.

.. list-table:: Uplink slot maps
   :header-rows: 1
   :widths: 30 45 25

   * - Job
     - Row r in cycle c
     - Cycles per vector
   * - N of 4 or less
     - layer ``r mod 4``, group ``2c + floor(r/4)``
     - ``ceil(A/16)``
   * - N = 5 with A above 16, N = 6 with A above 24
     - shared, as below
     - ``ceil(A/8) - 1``
   * - any other N from 5 to 8
     - layer r, group c
     - ``ceil(A/8)``

With four or fewer layers the lower and upper rows take the two halves of one
ingress beat. With 5 or 6 layers the ``E = 8 - N`` rows above N would be idle,
so they share the work. In cycle c, row ``N + j`` takes layer ``cE + j`` in
group ``c + 1``, and its slot is empty (zero weights) when that layer is at or
past N. Row l below N always takes layer l, in group c up to cycle
``floor(l/E)`` and in group ``c + 1`` after it. Each layer thus meets its
groups in order, two of them in cycle ``floor(l/E)``, and the vector needs one
cycle less than with idle rows. For N of 5 and above the cycle count is
``ceil(N ceil(A/8) / 8)`` in every case.

A cycle reads two antenna groups, a lower and an upper one, and the upper one
always lies in the current ingress beat. The beat is accepted in the last cycle
before the upper group moves on to the next beat, or in the last cycle of the
vector. The upper half of an accepted beat is kept for the one cycle of a
shared map whose lower group still lies in it, so the array takes at most one
beat a cycle. Each layer is summed over its own row and at most one of rows 4
to 7, the sums are accumulated over the vector, and the permutation into tree
order and the constellation scale are applied to the eight sums at the end of
each vector.

A downlink vector uses the map of eight layers and takes ``ceil(A/8)`` cycles,
one output beat each. Its ``w`` is first put into layer order, so row l
multiplies by the ``w[t]`` of the level whose layer is l, and every cycle
forms ``h[a][l] * w`` for 8 antennas and all 8 layers. The columns are summed
per antenna, scaled by beta, shifted, rounded and saturated in the same stages
that scale the uplink sums, and the beat is queued for the egress. Lanes at or
past A carry zero with TKEEP clear. Because ``w`` has 24 bits, every
multiplier takes a 16-bit h and an operand of up to 24 bits.

.. list-table:: Cycles per vector
   :header-rows: 1
   :widths: 30 35 35

   * - Direction and layers
     - Cycles per vector
     - A = 32
   * - uplink, 1 to 4
     - ``ceil(A/16)``
     - 2
   * - uplink, 5 to 8
     - ``ceil(N ceil(A/8) / 8)``
     - 3 at 5 and 6 layers, 4 at 7 and 8
   * - downlink, 1 to 8
     - ``ceil(A/8)``
     - 4

Because a slot takes a whole antenna group, an antenna count that is not a
multiple of 8 can need one cycle more than ``ceil(N A / 64)``. For example,
5 layers at 9 antennas take 2 cycles.

Triangular solver
-----------------

The solver keeps its own copy of R, ``inv_r`` and the permutation of every
context, written from the broadcast, so vectors of different channels follow
each other without a gap. It contains two substitution engines of one design
(``kur_subst``). The forward engine solves ``R^H z = b`` in uplink and ``R^H
u = v`` in downlink. The backward engine solves ``R w = u`` in downlink only.
It keeps its steps in reverse level order (step r is level ``N - 1 - r``),
so both engines run the same forward recursion over their own coefficients.

An engine is folded into two lanes. Lane A takes steps 0 to ``P - 1`` and
lane B steps P to ``N - 1``, with ``P = ceil(N/2)``. Each lane is a ring of
four stages (products, residual, scaling, sum and rounding), and a vector
stays in its ring slot for one lap per step, so it carries its own results
with it. The scaling stage multiplies ``q[t]`` by the low and the high 12 bits
of ``inv_r[t]`` separately, and the next stage adds the two partial products
before it rounds, so the result is the exact product of the formula above.
A new vector enters lane A whenever the slot passing the input is free, and
leaves lane A into lane B after P laps. Because two vectors that
share a lane A slot entered at least P laps apart, the lane B slot is always
free when a vector arrives there. Lane A has 3 complex multipliers and lane
B 7, one per earlier step, and each lane has two scaling multiplier pairs.
The coefficients of the next step are read while the current step is
rounded, and whether the vector takes another lap is decided in the same
stage.

Each lane finishes four vectors every ``4 P`` cycles, so an engine takes one
vector every P cycles and holds a latency of ``4 N`` cycles. The engines
finish vectors in bursts of up to four, so the downlink queue in front of the
MAC array holds four vectors and the solver does not stall on it.

.. list-table:: Solver cycles per vector, either direction
   :header-rows: 1
   :widths: 50 50

   * - Layers
     - Cycles per vector
   * - 1 and 2
     - 1
   * - 3 and 4
     - 2
   * - 5 and 6
     - 3
   * - 7 and 8
     - 4

Measured results
----------------

Three unit testbenches in ``dv/unit/linear`` check these units. Run
``dv/unit/linear/run_linear.sh``, which writes the cases with
``linear_ref.py`` and ends with the total of passed and failed checks.

* ``tb_linear`` drives the uplink MAC array and the solver together and
  checks every ``b`` and ``z`` against ``linear_ref.py``, a Python model of
  this page, over sizes from 1 to 8 layers and 8 to 32 antennas with all three
  slot maps, saturating channels and negative block exponents, with random
  input gaps and output backpressure. Its first case is a small one, so most
  weight slots are still unwritten from reset when it runs.
* ``tb_downlink`` drives the solver and the MAC array in downlink. The
  contexts come from the preprocessing model of ``dv/model``, the expected
  samples and saturation counts from ``linear_ref.py`` (which must agree with
  the model's own precoder before a case is written), and the floating-point
  reference from ``x = beta H (H^H H + alpha I)^-1 s`` in NumPy. Every
  sample, TKEEP lane, end-of-vector flag, saturation count and context release
  is checked, and the EVM against the floating-point reference must be -40 dB
  or lower in every case without saturated samples whose symbols are at
  least 4,096 LSB rms.
* ``tb_context`` checks the context store.

The checks count a result with unknown bits as a mismatch. All three
testbenches pass in Verilator and in the four-state simulator, started both
from X in every register and from random register values.

The rate runs use six channels of 96 vectors at 32 antennas with no gaps and
no backpressure.

.. list-table:: Rates
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Cycles per vector
     - Required
   * - uplink, 8 layers
     - 3.998 in, 4.000 out
     - 4
   * - uplink, 4 layers
     - 2.000 in, 2.000 out
     - 2
   * - uplink, 6 layers
     - 3.000 in, 2.997 out
     - 3
   * - uplink, 5 layers
     - 3.000 in, 2.997 out
     - 3
   * - downlink, 8 layers
     - 3.979 in, 4.000 out
     - 4.4

.. list-table:: Downlink accuracy against the floating-point precoder, ``make test`` (``unit_linear``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - Condition number
     - Symbols (LSB rms)
     - EVM
   * - 8 layers, 32 antennas, alpha 0
     - 30
     - 16,384
     - -61.9 dB
   * - 4 layers, 32 antennas, alpha 3000
     - 10
     - 16,384
     - -71.8 dB
   * - 5 layers, 20 antennas, alpha 100
     - 30
     - 16,384
     - -58.7 dB
   * - 3 layers, 9 antennas, alpha 0
     - 20
     - 16,384
     - -69.3 dB
   * - 1 layer, 8 antennas, alpha 0
     - 1
     - 16,384
     - -65.9 dB
   * - 8 layers, 32 antennas, rate run
     - 30
     - 16,384
     - -63.2 dB
   * - 2 layers, 8 antennas, alpha 0, two nearly parallel columns of one
       norm, QPSK, one vector
     - 29.5
     - 16,384
     - -57.1 dB
   * - 8 layers, 32 antennas, alpha 0, the worst job of the sweep's 8-layer,
       32-antenna kind at 4,096 LSB rms
     - 1.9
     - 4,096
     - -50.6 dB
   * - 1 layer, 25 antennas, alpha 982.2, the sweep's worst random job at
       4,096 LSB rms
     - 1
     - 4,096
     - -45.6 dB
   * - 2 layers, 22 antennas, alpha 0, the sweep's worst job of two nearly
       parallel columns at 4,096 LSB rms
     - 29.4
     - 4,096
     - -48.0 dB
   * - 8 layers, 32 antennas, orthogonal, QPSK
     - 1
     - 4,125
     - -40.9 dB
   * - 8 layers, 32 antennas, alpha 0, below the range of the target
       (not checked)
     - 30
     - 640
     - -42.7 dB
   * - 8 layers, 32 antennas, alpha 1606.0, the worst job of the sweep's
       8-layer, 32-antenna kind at 640 LSB rms (not checked)
     - 2.5
     - 640
     - -34.7 dB
   * - 8 layers, 32 antennas, orthogonal, QPSK (not checked)
     - 1
     - 2,089
     - -34.9 dB
   * - 8 layers, 32 antennas, alpha 0 (not checked)
     - 30
     - 256
     - -35.2 dB

``make precoder-evm`` (``precoder_sweep.py``, outside CI) runs
``tb_downlink`` on jobs of three channels of 8 vectors, with symbols drawn
independently for every layer and vector and without saturated samples:

* random jobs: condition numbers from 1 to 30 (singular values falling
  geometrically), alpha 0 or a ``rho`` field up to 2^20, a random QAM order
  a layer, beta for a largest float I or Q of 30,000 or 4,000; 256 jobs
  each of any size with s_max from 1,000 to 20,000, of any size with s_max
  20,000, and of 8 layers and 32 antennas with s_max 20,000, the same
  channels and symbol points at each of ten symbol amplitudes from 640 to
  24,576 LSB rms;
* correlated jobs, 256 at each of the same amplitudes: 2 layers and 8 to 32
  antennas with two nearly parallel columns of one norm,
  ``H = Q diag(s_max, s_max / c) W`` with orthonormal columns in Q,
  ``W = [1 1; 1 -1] / sqrt(2)`` and c from 28 to 29.5, s_max from 1,000 to
  20,000, alpha 0, and the random jobs' QAM orders and beta. A channel is
  kept only if its rounded entries have a condition number of 30 or less,
  and each channel is the worst of 200 such draws by the model's EVM with
  the job's symbol points at 16,384 LSB rms and a beta for that channel
  alone, so the same channels come at every amplitude;
* orthogonal jobs, the worst found: columns of Hadamard signs of one norm,
  with the normalized diagonal of R just under 2, and QPSK on every layer at
  every component amplitude from 2,048 to 6,144 LSB rms, at 1 layer and 8
  antennas, 1 and 32, and 8 and 32.

.. list-table:: Precoder EVM sweep, worst job and jobs above -40 dB, ``make precoder-evm``
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Symbols (LSB rms)
     - any size, s_max 1,000 to 20,000
     - any size, s_max 20,000
     - 8 layers, 32 antennas, s_max 20,000
     - 2 layers, nearly parallel columns
   * - 640
     - -28.6 dB, 112 of 256
     - -31.6 dB, 136 of 256
     - -34.7 dB, 127 of 256
     - -33.6 dB, 65 of 256
   * - 1,024
     - -32.1 dB, 32 of 256
     - -38.0 dB, 7 of 256
     - -38.4 dB, 15 of 256
     - -39.9 dB, 1 of 256
   * - 1,536
     - -35.5 dB, 4 of 256
     - -42.5 dB, 0 of 256
     - -42.1 dB, 0 of 256
     - -41.6 dB, 0 of 256
   * - 2,048
     - -39.2 dB, 1 of 256
     - -44.2 dB, 0 of 256
     - -44.3 dB, 0 of 256
     - -44.7 dB, 0 of 256
   * - 3,072
     - -43.6 dB, 0 of 256
     - -47.2 dB, 0 of 256
     - -47.6 dB, 0 of 256
     - -47.1 dB, 0 of 256
   * - 4,096
     - -45.6 dB, 0 of 256
     - -50.6 dB, 0 of 256
     - -50.6 dB, 0 of 256
     - -48.0 dB, 0 of 256
   * - 6,144
     - -45.9 dB, 0 of 256
     - -53.6 dB, 0 of 256
     - -54.3 dB, 0 of 256
     - -47.2 dB, 0 of 256
   * - 8,192
     - -52.2 dB, 0 of 256
     - -56.4 dB, 0 of 256
     - -56.6 dB, 0 of 256
     - -48.6 dB, 0 of 256
   * - 16,384
     - -58.3 dB, 0 of 256
     - -58.3 dB, 0 of 256
     - -61.5 dB, 0 of 256
     - -49.0 dB, 0 of 256
   * - 24,576
     - -57.9 dB, 0 of 256
     - -58.6 dB, 0 of 256
     - -62.5 dB, 0 of 256
     - -49.3 dB, 0 of 256

Orthogonal jobs, 2,897 at each size: above -40 dB up to 3,808 LSB rms at 1
layer and 8 antennas, up to 3,718 at the other two sizes; worst -34.8 dB at
2,089 LSB rms; worst at 4,096 LSB rms or more -40.7 dB at 4,171 (1 layer, 8
antennas) and -40.9 dB at 4,125 (the other two). Over all 18,931 jobs, 1,310
miss -40 dB, the largest of them at 3,808 LSB rms, and the worst of the
9,467 jobs at 4,096 LSB rms or more is -40.7 dB. Every sample was bit-exact
with ``linear_ref.py``.

Quick synthesis of each unit alone at the ASAP7 slow corner with a 3.0 ns
clock met timing by the synthesis estimate before layout. The layout results
of these units are in ``syn/README.rst`` (Layout).

.. list-table:: Quick synthesis
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells
     - Registers
   * - MAC array with downlink
     - 334,000
     - 33,000
   * - solver, forward and backward engines
     - 163,400
     - 24,500
   * - one substitution engine
     - 72,400
     - 10,800
   * - context store, without the H store macros
     - 5,300
     - 1,100

The MAC array grew from about 234,000 cells (uplink only) because its
multipliers take the 24-bit ``w`` and the column sums were added. The shared
map of 5 and 6 layers and the zero fill of the loader add about 300 registers
(most of them the kept half beat) and 1.3 percent of area. The map is decoded
from the job shape rather than stored, so synthesis keeps only the layer and
group choices that occur. The solver was about 176,000 cells when it was fully
unrolled for uplink alone.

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
* A downlink vector on ``vec_i`` of the solver is one beat with both
  ``first`` and ``last`` set.
* ``release_valid_o`` and ``sat_valid_o`` of the MAC array pulse together,
  one cycle after the last beat of a downlink vector is accepted on
  ``out_o``.
* A job never mixes uplink and downlink vectors in these units.
