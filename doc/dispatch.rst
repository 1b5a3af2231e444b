Dispatch, node budget and soft output
=====================================

The dispatcher (``kur_dispatch``) takes solved uplink vectors from the
triangular solver, hands them to the tuple-search engines, keeps the
node-budget ledger that sets each vector's node cap, collects the engines'
result records for the soft-output unit and releases the finished LLRs to the
egress in input order through a 128-entry reorder buffer. The soft-output unit
(``kur_soft_output``) turns each result record into 8-bit LLRs, puts them back
in original layer order and writes them into the vector's reorder slot.

Vectors are numbered from 0 in the order in which they enter the dispatcher,
which is the job's input order. In this chapter ``D`` is the reorder buffer
depth (``Cfg.rob_depth``, 128) and vector v owns slot ``v mod D`` from its
hand-off until its release.

Dispatcher
----------

Vector queue
~~~~~~~~~~~~

Solved vectors wait in a first-in first-out queue of ``Cfg.queue_depth``
entries. A queued vector holds no reorder slot and has no cap yet. When the
queue is full, ``zvec_ready_o`` is low. The ``seq`` field of every vector
must equal its index in the job.

Hand-off
~~~~~~~~

The vector at the head of the queue, vector v, can be handed off when both of
these hold:

- vector ``v - D`` has been released, so slot ``v mod D`` is free (always true
  for v below D);
- the ledger has computed ``cap(v)``.

In each cycle in which the head can be handed off, the dispatcher asserts
``start_valid_o`` for exactly one engine whose ``start_ready_i`` is high,
chosen round robin starting after the engine served last, and the transfer
takes place in that cycle. ``start_o`` is shared by all engines and carries
the vector's ``seq``, ``slot``, ``ctx``, ``cap`` and ``z``, and its a priori
(see `A priori LLRs`_). At most one vector is handed off per cycle.

Note that ``start_valid_o`` is a grant: it depends combinationally on
``start_ready_i`` and is never raised towards an engine whose ready is low.
Both cross the floorplan, so each engine drives ``start_ready_i`` from a
register and registers ``start_valid_o`` and ``start_o`` at its input. An
engine raises its ready when one of its paths will be idle, or will end at
its cap, in the cycle after the hand-off, and that path takes the vector from
the engine's input register.

A priori LLRs
~~~~~~~~~~~~~

In a job whose descriptor sets ``prior`` (:doc:`interface`), ``start_o``
carries the vector's a priori LLRs for the search of :doc:`detection` in two
fields:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Value
   * - ``la``
     - 512
     - the vector's a priori LLRs in the layout of the a priori stream of
       :doc:`interface` (original layer order), byte i in bits
       ``[8i+7:8i]``, bytes at or above B zero
   * - ``a_max``
     - 7
     - the largest ``|L_A|`` over the vector's B bytes, with -128 counted as
       127

B is the job's bytes per vector, as in `Reorder buffer and release`_. The
dispatcher takes both fields from the head of the a priori FIFO of the prior
unit (``kur_prior``) and pops it at the hand-off. The FIFO holds a vector's
a priori from before its admission, and hand-off is in vector order, so the
head always belongs to vector v and a hand-off never waits for it. In a job
without ``prior`` both fields are zero, whatever the FIFO and the slot store
hold.

At the hand-off the dispatcher also writes ``la`` into row ``v mod D`` of the
slot store, a 1R1W RAM of 128 rows of 512 bits placed beside the soft-output
unit, which reads the row of a record's slot for the extrinsic output (see
`Soft output`_). The store is not cleared, because every row is written at a
hand-off before it is read.

Neither the FIFO nor the slot store narrows the reorder window. A row of the
slot store is written when its reorder slot is free and is read before the
vector's reorder write, so it adds no wait. The FIFO frees vector v's entry
at v's hand-off, and the a priori of vector ``v + 128`` needs that entry.
The MAC array, the solver and the queue hold far fewer than 128 vectors
between admission and hand-off, so the FIFO holds back admission only when
the a priori stream is late, and not a vector that the reorder window would
let through.

Node-budget ledger
~~~~~~~~~~~~~~~~~~

The ledger keeps a credit pool P, an exact unsigned integer that starts at
zero at every job start. It processes vectors strictly in order, one per
cycle at most, and for vector v it computes:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - added credit ``c(v)``
     - zero for v below D, otherwise the unused credit of vector ``v - D``
   * - pool available ``a(v)``
     - ``P + c(v)``
   * - grant ``g(v)``
     - ``min(a(v), credit_limit)``
   * - pool after v
     - ``P = a(v) - g(v)``
   * - cap ``cap(v)``
     - ``min(base_budget + g(v), 65535)``
   * - unused credit of v
     - ``cap(v) - nodes(v)``, or zero if ``nodes(v)`` exceeds ``cap(v)``

``nodes(v)`` is the nodes-used field of vector v's result record, and
``base_budget`` and ``credit_limit`` are the job's descriptor fields. A
``credit_limit`` of zero gives every vector a cap of exactly ``base_budget``
and therefore bounds every vector's work at ``base_budget`` nodes. The pool
is held in 40 bits, which cannot overflow within a job of at most 2^24
vectors.

In a job whose channel groups differ in difficulty, credit moves the unused
budget of the easy groups into the harder groups that follow, where the
engines' node rate sets the pace. The rate can then exceed the figures of
the rate runs, whose channels are all drawn from one distribution. In a job
of 8,192 vectors of 8 layers of 64-QAM on 32 antennas with T = 16, a base
budget of 48 and a new channel every 96 vectors, with every fourth channel
drawn at 12 dB SNR, the others at three times its amplitude and no
backpressure, the block takes 4.910 cycles a vector with a credit limit of
48 and 4.072 with no credit (``make test``,
``top_rate_ul_8x64_weak_groups`` and
``top_rate_ul_8x64_weak_groups_no_credit``).

The ledger may compute caps ahead of the queue, but it takes ``c(v)`` only
after vector ``v - D`` has been released. Every cap is therefore a function
of the descriptor and the nodes used by earlier vectors, never of engine or
egress timing.

Result arbitration
~~~~~~~~~~~~~~~~~~

Each engine offers result records on ``eng_res_valid_i``/``eng_res_i`` in the
format of :doc:`detection`: a record of ``b`` bits is ``ceil(b/16)`` beats,
bit entry e in lane ``e mod 16`` of beat ``e div 16``, with ``first`` on the
first beat and ``last`` on the last. The dispatcher forwards records to the
soft-output unit on ``res_o`` one beat per cycle. Between records it picks
the waiting record of the oldest vector and then takes that engine's beats
until the ``last`` beat, so the beats of one record are never interleaved with
another. The age of a record is its slot minus the slot of the oldest
unreleased vector, modulo D. Every held slot lies less than D vectors after
that slot, so the age orders waiting records by vector index. Different
vectors never have equal ages, but the arbiter resolves a tie to the lower
engine index.

Serving the oldest vector first shortens the time a vector holds its slot.
Only the record at the front of each engine's result FIFO takes part, so the
record that blocks the in-order release can still wait behind a younger
vector's record of its own engine while that record loses to older ones at
the other engines. The order does not change any result, because caps,
credit and LLRs depend only on each vector's own record and on the nodes
used by earlier vectors.

A beat taken from an engine is registered once and goes out on ``res_o`` in
the next cycle. Every field is passed through unchanged except ``nodes`` on
the first beat, which the dispatcher replaces with the vector's unused credit
(``cap(v) - nodes(v)``, or zero) on the way out. The soft-output unit carries
it into the reorder write. When the first beat of a record is taken from an
engine, ``nodes_valid_o`` pulses for one cycle with ``nodes_used_o`` set to
the record's nodes field, for the job's nodes-used count.

Reorder buffer and release
~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer is 128 rows of 512 bits in a 1R1W RAM. A slot's done flag and
unused credit are kept in flops. ``rob_wr_valid_i`` writes ``rob_wr_i.llr``
into row ``rob_wr_i.slot``, sets its done flag and stores
``rob_wr_i.credit`` for the ledger.

Slots are released strictly in vector order. The slot of the oldest unreleased
vector is read as soon as its done flag is set and the two-row egress buffer
has room, and reading it frees the slot. If the oldest slot is being written
and the buffer has room, it is released in the cycle of the write, and its row
is taken from the write port instead of the RAM. At most one slot is read per
cycle. The egress buffer sends each vector as ``ceil(B/32)`` beats on
``out_valid_o``/``out_ready_i``/``out_o``, where B is the job's bytes per
vector (the sum of bits per symbol over the N layers of ``job_i.mods``):

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value on beat k of a vector
   * - ``data``
     - row bits ``[256k+255:256k]``, so byte i of the vector is in bits
       ``[8m+7:8m]`` of beat ``i div 32``, with ``m = i mod 32``
   * - ``keep``
     - bit m set when byte ``32k + m`` is below B
   * - ``last``
     - set on the vector's last beat

``out_o`` is stable while ``out_valid_o`` is high and ``out_ready_i`` is low.
The stream unit adds TLAST and the error beat of the frame.

Job start and idle
~~~~~~~~~~~~~~~~~~

``job_start_i`` is a one-cycle pulse, with ``job_i`` valid in that cycle and
held for the whole job. It clears the vector count, the ledger pool, the slot
pointers, the done flags and the queue. A job starts only when the previous
one has drained, so nothing is lost by the clear. ``idle_o`` is high when the
queue, the result arbiter, the reorder buffer and the egress buffer are all
empty.

Soft output
-----------

The unit accepts one result beat per cycle (16 LLRs) and never stalls:
``res_ready_o`` is high from the first cycle after reset.

LLR of one bit
~~~~~~~~~~~~~~

For each bit of the record, with ``d`` its unsigned 25-bit ``diff`` entry
taken as an integer (the counter-hypothesis metric minus the hypothesis
metric, in units of 2^-16), ``m`` and ``e`` the mantissa ``scale_mant`` and
signed exponent ``scale_exp`` of the vector's context, and ``clip`` the
job's ``llr_clip``, the posterior magnitude is

``D = floor(d * m * 2^(e - 31) + 1/2)``

and the sign ``g`` is +1 when the bit's ``hyp`` is 0 and -1 when it is 1. The
LLR is then:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - LLR
   * - ``empty`` set
     - 0
   * - ``has_counter`` clear
     - ``g * clip``
   * - job without a priori LLRs, or posterior output
     - ``g * min(clip, D)``
   * - extrinsic output
     - ``max(-clip, min(clip, g * D - La))``

``La`` is the bit's a priori LLR, with -128 read as -127. The value
``d * m * 2^(e - 31)`` is the metric difference ``d * 2^-16`` times the
context scale ``s = m * 2^(e - 15)`` of :doc:`preprocessing`. It is exact
before rounding, and the rounding is to nearest with halves rounded up, which
for these non-negative values is also away from zero. A positive LLR means
the bit is more likely 0. Because ``clip`` is at most 127, every result fits
the 8-bit signed LLR and the 8-bit saturation never changes it. A ``D`` of
254 or more gives ``g * clip`` in every case, so ``D`` can be held in 8 bits
saturated at 255.

``g * D`` is the posterior LLR of the bit, and the extrinsic LLR takes the a
priori LLR off it. With a zero ``La`` both outputs equal the LLR of a job
without the flag. A bit with no counter-hypothesis gets the clipped value
with the sign of its hypothesis in both output modes, because its exact
value lies beyond the clip.

A vector whose search ended with no leaf (after an abort) is sent by the
engine with ``empty`` set, which gives all-zero LLRs in every mode.

A priori LLRs of a vector
~~~~~~~~~~~~~~~~~~~~~~~~~

In a job with a priori LLRs the unit reads the vector's LLRs from the slot
store at the record's ``slot``. They are in original layer order, the order of
the output row, so byte i of the store row belongs to output byte i. In a job
without the flag it uses zero and never reads the store, whose rows are
unknown after reset.

Layer order
~~~~~~~~~~~

A record lists its bits in tree order, leaf level first: the bits of level 0,
then level 1, up to level ``N - 1``, each level contributing the bits per
symbol of its modulation. The unit learns each level's original layer and
modulation from the context broadcast (``bcast_i.layer`` and ``bcast_i.mod``
for ``bcast_i.level``), and the scale from ``bcast_i.scale_mant`` and
``bcast_i.scale_exp``, which every beat of the broadcast repeats.

The output row holds the LLR bytes in original layer order 0 to ``N - 1``,
packed with no gaps, so layer j starts at byte ``sum over k < j of bits per
symbol of job_i.mods[k]`` and the vector fills B bytes. Within a symbol the
bytes keep the order of the record's bits, which is most significant first
as :doc:`detection` defines. Bytes at or above B are zero.

Reorder write and context release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last beat of a record, the unit writes one ``rob_wr_t`` with the
record's slot, the unused credit from the first beat and the 512-bit row. In
the same cycle it pulses ``release_valid_o`` with ``release_ctx_o`` set to
the record's context. The unit has read everything it needs from that context
by then, so the context may be refilled afterwards.

Ports
-----

``kur_dispatch``:

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Direction
     - Use
   * - ``job_i``, ``job_start_i``
     - in
     - job constants and the job start pulse
   * - ``zvec_valid_i``, ``zvec_ready_o``, ``zvec_i``
     - in, out, in
     - solved vectors in input order
   * - ``start_valid_o[E]``, ``start_ready_i[E]``, ``start_o``
     - out, in, out
     - hand-off grant per engine and the shared hand-off payload
   * - ``prior_head_valid_i``, ``prior_head_i``, ``prior_pop_o``
     - in, in, out
     - head of the a priori FIFO, popped at each hand-off of an a priori job
   * - ``prior_wr_valid_o``, ``prior_wr_o``
     - out
     - slot-store write at each hand-off of an a priori job
   * - ``eng_res_valid_i[E]``, ``eng_res_ready_o[E]``, ``eng_res_i[E]``
     - in, out, in
     - result records from each engine
   * - ``res_valid_o``, ``res_ready_i``, ``res_o``
     - out, in, out
     - result records to the soft-output unit
   * - ``rob_wr_valid_i``, ``rob_wr_i``
     - in
     - reorder write from the soft-output unit
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out, in, out
     - LLR beats to the egress
   * - ``nodes_valid_o``, ``nodes_used_o``
     - out
     - nodes used by each finished vector
   * - ``idle_o``
     - out
     - nothing held

``kur_soft_output``:

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Direction
     - Use
   * - ``job_i``
     - in
     - ``mods``, ``layers``, ``llr_clip``, ``prior`` and ``posterior`` of the
       job
   * - ``prior_wr_valid_i``, ``prior_wr_i``
     - in
     - slot-store write from the dispatcher; it must come at least one cycle
       before the first beat of the record of that slot
   * - ``bcast_valid_i``, ``bcast_i``
     - in
     - context broadcast, one beat per level
   * - ``res_valid_i``, ``res_ready_o``, ``res_i``
     - in, out, in
     - result records from the dispatcher
   * - ``rob_wr_valid_o``, ``rob_wr_o``
     - out
     - reorder write
   * - ``release_valid_o``, ``release_ctx_o``
     - out
     - context reference dropped

Verification
------------

Both units carry concurrent assertions: every handshake keeps its payload
stable while it waits, at most one engine gets a vector per cycle and only
while its ready is high, vectors are handed off once and in index order into
free slots, no slot is written twice before its release, the beats of a
record stay together, no waiting record is older than the one started, and
a ready engine, an available slot or a finished oldest slot never waits.

The unit testbench in ``dv/unit/dispatch`` runs both units with twelve
engine models of random latency, ready and beat gaps, and an egress sink
with random backpressure. Its model writes the stimulus and the expected
caps, node counts and egress bytes from the rules above. It runs seven jobs
(2 to 64 bytes per vector, credit limits from 0 to 65535, saturated caps,
extreme scales, rounding ties, records with no leaf, one job reset in
mid-traffic and run again from the first cycle after reset, and one job at
full rate) and five a priori jobs (extrinsic and posterior output, a reset in
mid-traffic, a low clip with extreme scales, one at full rate, and a plain
job after them), in which it checks each hand-off's ``la`` and ``a_max``,
every pop and every slot-store write. You run it with
``dv/unit/dispatch/run.sh``. The full-rate job must pass 1,000 one-beat
vectors within 1,100 cycles.

The soft-output unit also has a bench of its own in ``dv/unit/soft_output``
(``run.sh``), which drives result records and slot-store writes in both
output modes and checks every reorder write against the rules of `Soft
output`_.

The formal harness ``dv/formal/kur_dispatch_fv.sv`` checks the dispatcher at
a reorder depth of 4 with 2 engines and a queue of 2. Budgets are limited to
base and limit below 16 and nodes below 32. Its tasks are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Task
     - Properties
   * - ``safety``
     - hand-off in index order with slot ``v mod 4``, caps equal to a
       reference ledger, a record started only when the other engine's
       waiting record belongs to a later vector, unused credit on ``res_o``
       equal to cap minus nodes, every vector on the egress once and in
       order with its own row, beat count and ``last``
   * - ``progress``
     - with prompt engines and egress, a vector whose slot is free is handed
       off within 6 cycles, and a written oldest slot starts leaving within 5
   * - ``reach``
     - covers three vectors out and hand-offs into reused slots with credit

The safety and progress tasks are bounded at 16 cycles and the covers at
13, which reaches the first reuse of every slot and the credit it carries.
You run them with ``make formal``. ``make formal-induction`` proves the
safety properties without a bound, and then the two progress bounds from
every reachable state with prompt engines and egress. The test plan
(``verification.rst``, Formal proofs) gives each task's depth and time.
