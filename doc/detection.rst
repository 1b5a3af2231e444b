Detection
=========

Each tuple-search engine (``kur_tse``) runs a depth-first sphere search over
the detection tree of one vector at a time in each of its six paths. It
returns the hard decision of the search (the hypothesis) and, for every bit,
the metric distance to the best leaf found with that bit flipped (the
counter-hypothesis). The soft-output unit turns those differences into LLRs.

This chapter defines the search bit for bit. If you implement it as written,
your model visits the same nodes in the same order as the engine, counts the
same nodes and produces the same result record. All arithmetic below is on
exact integers. A fixed-point quantity with F fraction bits is written as the
integer that holds it, so ``z = 1.5`` in Q8.16 is the integer 98304.

Tree and inputs
---------------

A vector has N layers (``job_i.layers``, 1 to 8) in tree order. Level
``N - 1`` is the root and level 0 is the leaf level. Every level carries one
square-QAM symbol of its own modulation. The search minimizes
``||z - R x||^2`` with the regularization correction below, where ``z`` is the
reduced received vector and ``R`` the upper triangular factor of the
context, both in tree order.

.. list-table:: Search inputs
   :header-rows: 1
   :widths: 22 18 60

   * - Quantity
     - Format
     - Source
   * - ``Z[l]``
     - signed Q8.16, I and Q
     - ``start_i.z[l]``
   * - ``Rc[k][l]``, ``k < l``
     - signed Q2.16, I and Q
     - ``bcast_i.r[l]`` of the beat with ``bcast_i.level = k``
   * - ``Rd[l]``
     - signed Q2.16, positive
     - ``bcast_i.r[l].re`` of the beat for level l
   * - ``Eraw[l]``
     - signed Q2.16
     - ``bcast_i.e`` of the beat for level l
   * - ``mod[l]``
     - QPSK to 256-QAM
     - ``bcast_i.mod`` of the beat for level l
   * - ``C``
     - unsigned Q8.16
     - ``bcast_i.clip_dist`` (every beat of a context repeats it)
   * - ``T``
     - 1 to 16
     - ``job_i.tuple``
   * - ``cap``
     - 1 to 65535
     - ``start_i.cap``
   * - ``La[i]``
     - signed 8-bit
     - byte i of ``start_i.la`` (a priori jobs)
   * - ``Amax``
     - 0 to 127
     - ``start_i.a_max`` (a priori jobs)
   * - ``Wp``
     - unsigned Q8.24
     - ``bcast_i.prior_w`` (every beat of a context repeats it)

Entries of ``bcast_i.r`` at or below the beat's level other than the
diagonal, the imaginary part of the diagonal and ``bcast_i.w`` are not used by
the engine. The engine derives the regularization from ``Rd`` and the slicing
scale instead:

* ``E[l] = min(max(Eraw[l], 0), Rd[l])``
* ``V[l] = Rd[l] * (Rd[l] - E[l])``

The context forms ``e_ll`` from the Q2.24 weight as ``r_ll - w_ll / r_ll``,
rounded once to Q2.16 (:doc:`preprocessing`). ``V[l]`` therefore equals
``w_ll`` apart from that rounding, which moves ``V[l]`` by at most
``Rd[l] / 2`` in Q.32, and the relative error of ``1/r_ll``. Defining the
metric from ``E`` makes the slicing thresholds below exact decision
boundaries of the metric.

Symbols and bits
----------------

A square QAM of ``M^2`` points is two M-PAMs, I then Q, with ``M`` = 2, 4, 8
and 16 for QPSK, 16-QAM, 64-QAM and 256-QAM and ``m = log2(M)`` bits per
dimension. A PAM level has an index ``k`` from 0 to ``M - 1`` and the odd
integer value ``x = 2k - (M - 1)``, so the largest value is ``xmax = M - 1``.
The symbol scale is applied in the channel preprocessing, so the search works
on these integers.

The bits of level index k are the binary-reflected Gray code
``g = k xor (k >> 1)``, written most significant bit first. A symbol carries
``2m`` bits: the m bits of the I index followed by the m bits of the Q index,
each most significant first. In 16-QAM the symbol ``(x_I, x_Q) = (-1, 3)``
has indices 1 and 3 and the bits ``01 10``.

Interference cancellation
-------------------------

Visiting a symbol ``X[l]`` at level l cancels it from every row below. The
residual ``Res[l][k]`` of row ``k < l`` is row k of ``z`` with the symbols of
levels l to ``N - 1`` of the current path removed:

* ``Res[N][k] = Z[k]``
* ``Res[l][k] = Res[l + 1][k] - Rc[k][l] * X[l]``

The product is complex with the integer symbol ``X[l] = x_I + j x_Q``. The
children of a node at level ``l + 1`` (or the root symbols, for
``l = N - 1``) are scored with ``A = Res[l + 1][l]``, taking its real part
for the I dimension and its imaginary part for the Q dimension. Residuals fit
28-bit signed integers and are never rounded.

Only ``Res[l][l - 1]`` is ever scored, so the engine forms it in one step as
``Z[l - 1]`` less the sum of ``Rc[l - 1][m] * X[m]`` over the visited levels
m from l to ``N - 1``, and keeps it with level ``l - 1`` for the siblings
that follow. Because the arithmetic is exact, this is the same integer.

Metric
------

For a level l with PAM size M, a dimension value A and a level value x, the
per-dimension cost is

``X(A, x) = (A - Rd[l] * x)^2 + V[l] * (xmax^2 - x^2)``

``c(A, x) = floor(X(A, x) / 2^16)``

``X`` is exact in Q.32, and ``c`` is in the metric format Q.16. The child
``(x_I, x_Q)`` of a node with metric ``m`` has the metric
``m + c(A_I, x_I) + c(A_Q, x_Q)``. The root has metric 0. Every cost is
non-negative, so metrics never decrease along a path. The leaf metric equals
``||y - H D x||^2`` up to a constant that does not depend on x, with the
regularization applied to unit-energy symbols. With rho = N0 on mixed QPSK
and 256-QAM layers, every metric difference inside the clip window lies
within 0.31 LLR LSB (at 4 LSB per nat) of the floating-point one, against a
limit of 1 LSB (``make model-selftest``, seed 1).

In a job with a priori LLRs each child also carries the penalty of its bits
(`A priori LLRs`_), and the costs above are then its distance part.

Metrics are 40-bit unsigned integers (Q24.16). A cost is below ``2^35``, the
penalties of a whole vector add up to less than ``2^37``, and a metric is
below ``2^39 + 2^37`` for any input, so metrics are exact and never saturate.
The value ``2^40 - 1`` stands for an infinite radius or a missing metric, and
it stays infinite when anything is added to it.

One-dimensional order
---------------------

The children of a dimension are enumerated in a fixed order set by the
nearest level and the side on which A lies. The nearest index is

``k0 = number of j in 1 .. M - 1 with A > E[l] * (2j - M)``

with ``x0 = 2 k0 - (M - 1)``, and the side is up when ``A > E[l] * x0`` and
down otherwise. The order starts at ``k0`` and takes the index offsets
``0, +1, -1, +2, -2, ...`` when the side is up and ``0, -1, +1, -2, +2, ...``
when it is down, skipping every index outside ``0 .. M - 1``, until all M
indices are listed. The rank of an index is its position in that order. The
cost ``c`` never decreases with the rank, because ``X`` is
``Rd * E * (x - A/E)^2`` plus a term independent of x, and the order is
sorted by distance to ``A/E``.

The leaf search also uses, for each bit b of a dimension (b = 0 is the most
significant), the flipped index ``f(b)``: the first index in the order whose
Gray bit b differs from that of ``k0``.

The generated constant package ``kur_pam_tables_pkg``, written by
``rtl/gen/gen_pam_tables.py`` from the rule above, holds per PAM the
sequence by ``k0``, side and rank, and the rank of every index by ``k0`` and
side. The engine finds ``f(b)`` and the leaf minima of `Leaf resolution`_
from the ranks.

Two-dimensional order
---------------------

A child is a pair of ranks ``(i, j)``, I rank then Q rank, with cost
``cI(i) + cQ(j)``. Each level keeps a staircase of row pointers ``p[i]``
(``i`` from 0 to ``M - 1``), all zero when the level receives a new parent.
Row i is a corner when ``p[i] < M`` and either ``i = 0`` or
``p[i - 1] > p[i]``. The next child of the level is the corner
``(i, p[i])`` with the smallest cost, and among equal costs the one with the
smallest i. Visiting it increments ``p[i]``. A level with no corner left is
exhausted. The first child of a new parent is therefore ``(0, 0)``, the
nearest symbol. At 256-QAM up to 16 corners compete.

A priori LLRs
-------------

A job whose descriptor sets the a priori flag (``job_i.prior``) hands every
vector to the engine with one a priori LLR per bit. The engine turns them
into penalties, so that every metric stays non-negative and grows down the
tree and sphere pruning stays exact. In a job without the flag every penalty
is zero and ``Wa`` below is zero, and everything in this chapter reduces to
the plain search.

``start_i.la`` holds the LLRs in the layout of the a priori port
(:doc:`interface`): byte i is bit i of the vector in original layer order,
the bits of a symbol most significant first, and a positive value means
that the bit is more likely 0. The bit at position t of the symbol of tree
level l is byte ``o(perm[l]) + t``, where ``o(k)`` is the sum of the bits per
symbol of the original layers below k and ``perm[l]`` is the level's layer
(``bcast_i.layer``). A byte of -128 is read as -127, so ``a = |La|`` lies in
0 to 127.

The penalty of bit j is

``pi[j] = rnd(a[j] * Wp, 8)``

in the metric format Q.16, where ``rnd`` is the rounding of
:doc:`preprocessing`. It is below ``2^31`` and is never saturated, so the
hypothesis is exact over the whole range of ``Wp``. Because ``Wp`` is the context's weight, ``pi[j]`` is
``|La[j]|`` converted back to metric units. A value x of bit j disagrees with
its a priori LLR when ``La[j] > 0`` and x = 1, or ``La[j] < 0`` and x = 0. An
LLR of 0 never disagrees. The penalty of a PAM index k of one dimension,
``P(k)``, is the sum of ``pi[j]`` over the bits j of that dimension whose Gray
bit in k disagrees. Because Gray-coded square QAM splits a symbol's bits
between I and Q, the penalty of a symbol is ``P_I(k_I) + P_Q(k_Q)``.

The full metric of a child ``(x_I, x_Q)`` of a node with metric ``m`` is
``m + c(A_I, x_I) + c(A_Q, x_Q) + P_I(k_I) + P_Q(k_Q)``, and its
distance-only metric leaves out the two penalties. The metric of a node, the
``m`` of its children, and every leaf, tuple and counter metric below are
full metrics. Children are still enumerated in the order of their costs
alone, which `Two-dimensional order`_ defines. The distance-only metric is a
lower bound of the full metric of the child and of every later child of the
same parent, so it decides when a level ends, and the full metric decides
whether the child is visited.

The extrinsic widening of a vector is

``Wa = min(rnd(Amax * Wp, 8), 2^24 - 1)``

when the job returns extrinsic LLRs (``job_i.posterior`` clear), and zero
when it returns posterior LLRs and in jobs without the flag. ``Amax`` is the
largest ``a[j]`` of the vector, so ``Wa`` is at least every ``pi[j]`` unless
it is saturated. The clip distance of the vector is ``C' = C + Wa``.

``Wa`` saturates only when ``Amax * Wp`` reaches ``2^32``, that is when a
priori LLRs are worth more than 256 metric units. With ``llr_clip`` at 127
this needs a saturated clip distance, and it can happen otherwise only with a
small ``llr_clip``. A bit whose penalty then exceeds ``Wa`` can have its
counter-hypothesis beyond ``C'``, and its extrinsic LLR comes out clipped
where the exact value is smaller.

Search
------

A path holds, for one vector:

* the residuals ``Res`` and the visited symbol of each level;
* for each level l from 1 to ``N - 1``: whether it is active, its staircase
  and its next child with that child's distance-only and full metrics;
* the tuple, a sorted list of at most T leaf metrics;
* the hypothesis metric ``H`` and bits, or none;
* for every bit j, the counter metric ``L[j]``, or none;
* the radius ``Rad``, the node count and the cap.

Start
~~~~~

At hand-off the path clears the tuple, the hypothesis and every counter, sets
``Rad`` to infinity, the node count to zero and makes every level inactive.
For ``N >= 2`` it activates level ``N - 1`` with parent metric 0 and
``A = Z[N - 1]``, so the root's next child is its nearest symbol. For
``N = 1`` it resolves the leaf level at once with parent metric 0 and
``A = Z[0]``, counts one node, and the search is complete.

Step
~~~~

Each later step of the path does the following, in this order.

1. End the path if the node count equals the cap, or if ``abort_i`` was seen.
2. Select the smallest level l from 1 to ``N - 1`` that is active and whose
   next child has a distance-only metric strictly below ``Rad``. If there is
   none, the search is complete and the path ends. Level 0 is never
   selected.
3. Take the next child of level l. Count one node. Advance the staircase of
   level l, which gives the level's new next child, or exhausts it.
4. If the child's full metric is at or above ``Rad``, the child is skipped
   and the step ends here. Every other level, the residuals, the tuple, the
   counters and ``Rad`` stay as they are.
5. Otherwise the child is visited. Record its symbol as ``X[l]`` and its
   full metric as ``m``, and compute ``Res[l][k]`` for every ``k < l``.
6. If ``l >= 2``, activate level ``l - 1`` with parent metric ``m`` and
   ``A = Res[l][l - 1]``, and make every level below ``l - 1`` inactive. If
   ``l = 1``, resolve the leaf level with parent metric ``m`` and
   ``A = Res[1][0]``.
7. Update the radius.

A skip can only happen in a job with a priori LLRs, because without
penalties the full metric equals the distance-only metric. It is a step and
counts against the cap. The first descent never skips, because ``Rad`` is
infinite until the first leaf.

Leaf resolution
~~~~~~~~~~~~~~~

The leaf level is resolved whole, I and Q separately. Each index k of a
dimension has the leaf cost ``F(k) = c(A, x_k) + P(k)`` and the rank of
`One-dimensional order`_ from ``k0`` and the side of that dimension. Per
dimension:

* the nearest index ``k*`` is the index with the smallest ``F``, and among
  equal values the one with the smallest rank;
* for each bit b of the dimension, the flipped index ``kf(b)`` is the index
  with the smallest ``F`` among those whose Gray bit b differs from that of
  ``k*``, and among equal values the one with the smallest rank.

Then:

* the nearest leaf n has indices ``(k*_I, k*_Q)`` and metric
  ``mn = m + F_I(k*_I) + F_Q(k*_Q)``;
* for each I bit b, the counter leaf of b has indices ``(kf_I(b), k*_Q)`` and
  metric ``m + F_I(kf_I(b)) + F_Q(k*_Q)``, and likewise for each Q bit with
  ``(k*_I, kf_Q(b))``. Call this metric ``mc[j]`` for leaf bit j.

Without penalties the cost never decreases with the rank, so ``k*`` is
``k0`` and ``kf(b)`` is the table's flipped index ``f(b)``. With penalties
every index of the dimension is evaluated, 16 at 256-QAM.

The bits of n are the bits of the visited symbols of levels ``N - 1`` to 1
and the bits of n at level 0. The hypothesis and counters are then updated,
with ``hyp[j]`` the hypothesis bits and a missing ``L[j]`` taken as infinite:

.. code-block:: text

   if no hypothesis or mn < H:
       for every bit j:
           if a hypothesis exists and bit j of n differs from hyp[j]:
               L[j] = H
           if j is a leaf bit:
               L[j] = min(L[j], mc[j])
       H = mn
       hyp = bits of n
   else:
       for every bit j:
           if bit j of n differs from hyp[j]:
               L[j] = min(L[j], mn)
           elif j is a leaf bit:
               L[j] = min(L[j], mc[j])

This is exact max-log bookkeeping over every leaf that the resolution
evaluates. Ties keep the older hypothesis.

Only mn enters the tuple. When the tuple holds fewer than T metrics, mn is
inserted in order. When it holds T, mn replaces the largest entry only if it
is strictly smaller.

Radius
~~~~~~

At the end of every visiting step the path sets

* ``Rclip = H + C'`` (infinite without a hypothesis);
* ``Rtuple`` = the largest tuple entry plus ``Wa`` when the tuple holds T
  entries, infinite otherwise;
* ``Rad = min(Rtuple, Rclip)`` when T is below 16.

With T = 16 the tuple radius alone can prune a counter-hypothesis whose
difference lies inside the clip. The radius then also keeps every node that
is below ``Rclip`` and below at least one bit's counter metric:

* ``Rcount = max over the vector's bits j of min(L[j], H + C')``, taken over
  ``H`` and ``L`` as they stood at the start of the step, and infinite if
  there was no hypothesis then;
* ``Rad = max(min(Rtuple, Rclip), min(Rcount, Rclip))`` when T is 16.

Using the values from the start of the step keeps the 64-bit maximum off the
step's critical path. That value is never smaller than the current one, so
it can only add nodes, and ``Rad`` still never grows.

The widening by ``Wa`` serves extrinsic output. A counter-hypothesis of a bit
that agrees with its a priori LLR lies at least that bit's penalty above the
hypothesis, and its extrinsic LLR takes the penalty off again. Without the
widening such a counter would fall outside the radius, and the bit's
extrinsic LLR would come out clipped where the exact value is small.
Posterior output has no use for it, so it keeps the plain radius and spends
no nodes on it.

End of a path
~~~~~~~~~~~~~

A path ends in the step after the search is complete, after the step in which
the node count reaches the cap, or at its next step after ``abort_i`` is
seen. The nodes used is the node count, which never exceeds the cap. Because
the base budget is at least N, every vector that is not aborted reaches a
leaf. An aborted path that has no hypothesis yet returns a record with
``empty`` set, ``has_counter`` set and ``diff`` zero on every bit, which
gives zero LLRs in every output mode.
An aborted path that has a hypothesis returns its current hypothesis and
counters. The step at which the abort is seen depends on engine timing, so
an aborted record is not bit-exact against a model by itself. It is exact
given its node count: the record equals the one the same search holds after
that many steps (for ``N = 1``, after the start).

Result record
-------------

A vector's bits are numbered in tree order, leaf level first: the ``2m``
bits of level 0 in symbol order, then those of level 1, and so on up to
level ``N - 1``. The total B is the sum of the bits per symbol of the N
levels. The record is ``ceil(B / 16)`` beats of ``res_beat_t``, bit j in
entry ``j mod 16`` of beat ``j div 16``.

.. list-table:: Result beat fields
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``slot``, ``ctx``
     - from the vector's hand-off, on every beat
   * - ``nodes``
     - nodes used, on every beat
   * - ``first``, ``last``
     - set on the first and the last beat
   * - ``empty``
     - set on every beat of a record whose path ended with no leaf
   * - ``hyp[e]``
     - the hypothesis bit
   * - ``has_counter[e]``
     - set when ``L[j]`` exists
   * - ``diff[e]``
     - ``min(L[j] - H, C')``, Q9.16 in 25 bits (``DiffW``)

Entries at or above B are zero. The soft-output unit restores the original
layer order from the context (:doc:`dispatch`).

Invariants
----------

These hold for every vector that is not aborted:

* With no cap (cap 65535 and the search complete before it), H equals the
  smallest full leaf metric over all ``M^2`` symbols per level (exhaustive
  ML in the metric above, and exhaustive MAP in a job with a priori LLRs),
  and the hypothesis bits are those of that leaf whenever it is unique.
* With T = 16 and no cap, for every bit j the value
  ``has_counter ? diff : C'`` equals ``min(C', Lex[j] - H)``, where ``Lex[j]``
  is the smallest full leaf metric over all leaves whose bit j differs from
  the hypothesis (exhaustive clipped max-log).
* With every a priori LLR zero, every record equals that of the same vector
  in a job without the flag.
* The tuple is sorted, ``Rad`` never grows, and no node whose full metric is
  below ``Rad`` when its level is considered is ever passed over, because
  the order of children within a level is exact and the distance-only metric
  bounds the full metric of every later child.
* Every step counts one node, and the node count never exceeds the cap.

The second invariant leaves open whether a counter at or beyond ``C'`` is
returned as ``diff = C'`` or without ``has_counter``. The two give the same
LLR when the posterior magnitude of ``C'`` (:doc:`dispatch`) is at least
``clip + |La|``. That holds unless the metric is coarse, with a clip distance
of a few hundred LSB of Q.16, and then the LLR of such a bit can differ by a
few LSB between the search and an exhaustive reference.

Engine interface
----------------

.. list-table:: ``kur_tse`` ports
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and active-low asynchronous reset
   * - ``job_i``
     - in
     - job constants (``layers``, ``tuple``, ``prior``, ``posterior``),
       registered in the engine, so
       they must be set at least one cycle before the job's first hand-off
       and held until the engine is idle
   * - ``abort_i``
     - in
     - level, ends every busy path at its next step
   * - ``bcast_valid_i``, ``bcast_i``
     - in
     - context broadcast, one beat per level
   * - ``start_valid_i``, ``start_ready_o``, ``start_i``
     - in, out, in
     - vector hand-off, with the vector's a priori LLRs and ``Amax`` (zero
       in jobs without the flag)
   * - ``res_valid_o``, ``res_ready_i``, ``res_o``
     - out, in, out
     - result beats
   * - ``idle_o``
     - out
     - no path busy and no result waiting

Six paths share a six-stage step pipeline, so each path takes one step every
six cycles and the engine visits up to one node per cycle. The engine keeps a
copy of every context slot and overwrites a slot's level when a broadcast
beat for it arrives. A vector must not be handed off until four cycles after
the last beat of its context's broadcast, which the engine checks with an
assertion.

The hand-off is registered at the engine's input, and ``start_ready_o`` comes
from a register. It is high in a cycle when the engine holds no waiting start
and the path whose step begins in the next cycle will be idle, or will end in
that step at its cap while the result FIFO takes its record. The engine
computes this a cycle ahead from the path's registered state, and a vector
handed off in that cycle starts on that path in its step, so a path that ends
at its cap takes no step of its own between two vectors. A path that ends
because its search is complete is not announced, and it takes its next vector
at its following step.

If the announced path's record is refused, because the FIFO has filled or
another record is waiting, the path is not free and the start waits in the
register. It then goes to the first path that is free at its step, and
``start_ready_o`` stays low until it has been taken.

The hand-off register loads ``start_i`` in every cycle in which
``start_ready_o`` is high, and holds it from the cycle after the grant until
a path takes it. The grant ``start_valid_i`` drives only the waiting flag and
the ready register, and a grant while ``start_ready_o`` is low is a protocol
error, which an assertion checks.

When the FIFO is full, the record of the ending path stays offered to it,
unchanged, until it is taken. The path has ended, takes no further step and
does not start a new vector before the cycle in which the record is taken. While that record waits, every other
path that reaches its end waits too, step by step, without visiting a node,
and ends at its first step after the record has been taken. Result records
leave the FIFO in the order in which paths ended, beat by beat, and the beats
of one record are never interleaved with another. ``idle_o`` is high when
every path is idle and no beat waits in the FIFO, in the output stage or for
the FIFO.

The result port is registered on both sides. ``res_valid_o`` and ``res_o``
come straight from the output register, and ``res_ready_i`` drives only the
enables of the output stage, so neither crosses any logic in the engine. The
FIFO and the beat counter see the state of the skid register in place of the
ready.

.. list-table:: Output stage of ``kur_tse_record``
   :header-rows: 1
   :widths: 24 76

   * - Register
     - Content
   * - ``out_valid_q``, ``out_q``
     - the beat on the port, loaded when the port is empty or its beat is
       taken
   * - ``skid_valid_q``, ``skid_q``
     - a beat taken into the stage in a cycle in which the port stalled,
       moved to the output register when the port takes its beat
   * - ``beat_q``
     - beats of the FIFO head already passed to the output stage

A beat moves into the output stage in every cycle in which the skid register
is empty, so the port gives one beat a cycle while ``res_ready_i`` stays
high. When the FIFO is empty, the first beat of the record being written
goes straight to the output stage, and the record reaches the port in the
cycle after it was taken, as it would from a FIFO read at the port. Its
further beats follow from the FIFO, and a record of one beat is not written
into it. A FIFO entry is freed when its last beat enters the output stage, so
the engine holds up to ``result_fifo_depth`` records (4) in the FIFO and two
beats after them.

Engine structure
----------------

``kur_tse`` registers the job constants and instantiates the context copy and
four stage modules. Each path's state is kept in the stage module that writes
it, and the other stages read it through that module's ports.

.. list-table:: Stage modules of ``kur_tse``
   :header-rows: 1
   :widths: 24 16 60

   * - Module
     - Stages
     - Contents
   * - ``kur_tse_step``
     - 0
     - turn, level selection, end and start of a path, node count and cap,
       the record offer held while the FIFO is full
   * - ``kur_tse_cancel``
     - 1 to 3
     - received vector, visited symbols and staircases, cancellation, slicing
       and the four cost tables (``kur_tse_cost``, ``kur_tse_slice``), and
       the path's a priori LLRs with the penalties of the selected level and
       the level below (``kur_tse_prior``)
   * - ``kur_tse_update``
     - 3 to 5
     - corner search (``kur_tse_corner``), leaf minima over every index
       (``kur_tse_nearest``), first child, leaf candidates, counter radius,
       and the write-back of level state, tuple, hypothesis, counters
       (``kur_tse_leaf``) and radius
   * - ``kur_tse_record``
     - after 0
     - packing of the ending path's record, the result FIFO, and the output
       and skid registers of the result port
   * - ``kur_tse_ctx``
     - 0 to 1
     - copy of every context slot, written by the broadcast, with each
       level's first a priori byte (``o(perm[l])``, from the broadcast's
       ``layer`` and ``mod``) and the slot's ``prior_w``

The step module also keeps each path's ``C'`` and ``Wa``. A start is held in
a staging register and copied into the path's a priori store at the step in
which the path starts, after the previous vector's last step has read it.
