Interface specification
=======================

kuressaare-mimo detects uplink MIMO vectors into 8-bit LLRs and precodes
downlink layer symbols into antenna samples. Software describes each piece
of work as a job in a descriptor ring in memory. The block fetches the
descriptor, reads the channel matrices it names through its AXI4 master,
takes the job's vectors from the ingress stream, sends the results to the
egress stream and writes a completion record back to memory. An uplink job
can also take a priori LLRs of its bits from a second input stream, as a
channel decoder returns them, and then emits extrinsic or posterior LLRs.

This chapter covers everything seen at the ports: signals, reset, registers,
memory structures, stream formats, errors and the outcome of events that meet
in one cycle. The arithmetic is defined in :doc:`preprocessing`,
:doc:`linear_path`, :doc:`detection` and :doc:`dispatch`.

Clock and reset
---------------

Every port runs on ``clk_i`` (333 MHz). ``rst_ni`` is active low and
asynchronous. Its assertion takes effect at once, and its release is
synchronized inside the block. The block leaves reset on the third rising
edge of ``clk_i`` after ``rst_ni`` rises, and ``pready`` and ``s_axis`` TREADY
first go high at that edge.

While the block is in reset, no port accepts or starts a transfer: ``pready``,
``s_axis`` TREADY, ``s_axis_prior`` TREADY, every AXI VALID and READY,
``m_axis`` TVALID and ``irq_o`` are low. An APB access whose setup phase
lies in the cycle in which ``rst_ni`` rises, or in the cycle after it, is held
with wait states until the block has left reset and then completes normally.

A reset discards every job, register value and buffered beat, including the
contents of the a priori FIFO and a partly received a priori vector. Because
all ports share one clock domain, the AXI interconnect and the three stream
peers must be reset together with the block. No AXI response or stream beat
issued before the reset may reach the block after it.

Ports
-----

The ports are grouped into request and response structs, whose types are
parameters of ``kur_top`` with the defaults in ``kur_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Contents
   * - ``clk_i``
     - in
     - clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low
   * - ``s_apb_req_i``
     - in
     - APB4 ``paddr[11:0]``, ``pprot``, ``psel``, ``penable``, ``pwrite``,
       ``pwdata[31:0]``, ``pstrb[3:0]``
   * - ``s_apb_rsp_o``
     - out
     - APB4 ``pready``, ``prdata[31:0]``, ``pslverr``
   * - ``m_axi_req_o``
     - out
     - AXI4 AW, W, AR channels with valid, and ``b_ready``, ``r_ready``;
       64-bit address, 256-bit data, 4-bit ID
   * - ``m_axi_rsp_i``
     - in
     - AXI4 ``aw_ready``, ``w_ready``, ``ar_ready``, B and R channels with
       valid
   * - ``s_axis_req_i``
     - in
     - ingress TVALID, TDATA[511:0], TLAST, TUSER[8:0]
   * - ``s_axis_rsp_o``
     - out
     - ingress TREADY
   * - ``s_axis_prior_req_i``
     - in
     - a priori TVALID, TDATA[255:0], TLAST, TUSER[8:0]
   * - ``s_axis_prior_rsp_o``
     - out
     - a priori TREADY
   * - ``m_axis_req_o``
     - out
     - egress TVALID, TDATA[255:0], TKEEP[31:0], TLAST, TUSER[0]
   * - ``m_axis_rsp_i``
     - in
     - egress TREADY
   * - ``irq_o``
     - out
     - interrupt, level, active high

APB slave
~~~~~~~~~

Once the block is out of reset, from the third rising edge of ``clk_i`` after
``rst_ni`` rises, every access completes in its access phase without wait
states. ``pprot`` is ignored. A write with ``pstrb`` other than
``4'b1111`` is ignored and answered with ``pslverr``. An access to an
unmapped address, and a write to a read-only register, is ignored and
answered with ``pslverr``; such a read returns zero.

AXI4 master
~~~~~~~~~~~

The master issues INCR bursts of 32-byte beats (``size`` = 5) with
``cache`` = ``4'b0011`` and ``prot`` = ``3'b000``. A burst never crosses a
4 KB boundary and has at most 32 beats. At most 16 read bursts are
outstanding. Reads use three IDs and read data of one ID returns in order:

.. list-table::
   :header-rows: 1

   * - Traffic
     - ID
     - Bursts
   * - descriptor fetch
     - 0
     - reads of two beats
   * - channel matrix fetch
     - 1
     - reads covering A rows of one channel
   * - completion record
     - 2
     - writes of one beat with all strobes set

The master may hold ``r_ready`` and ``b_ready`` low. An SLVERR or DECERR
response on any beat of a read, or on a write response, is an error of the
transfer it belongs to (see `Errors`_). Every read burst issued for a job has
returned all its beats before the job closes.

Registers
---------

Registers are 32 bits wide at word addresses. Fields not listed read as zero
and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B55524D
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010001
     - major [31:16], minor [15:0]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE`` [0]: fetch and run descriptors while set
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - ``BUSY`` [0]: a job is active; ``FETCHED`` [1]: a descriptor fetch is
       under way or a fetched descriptor waits to start; ``CPL_FULL`` [2]: the active job waits
       for room in the completion ring
   * - 0x010
     - ``ABORT``
     - WO
     - 
     - ``SEQ`` [15:0]: low bits of the sequence number of the job to abort;
       ``REQUEST`` [31] must be set
   * - 0x014
     - ``ACTIVE_SEQ``
     - RO
     - 0
     - sequence number of the active job, or of the last job when none is
       active
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - ``DONE`` [0]: a completion record was written; ``FAILED`` [1]: a
       completion record with a code other than OK was written;
       ``CPL_WR_ERR`` [2]: a completion write received an error response
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables for the ``IRQ_STATUS`` bits, same positions
   * - 0x040
     - ``DESC_BASE_LO``
     - RW
     - 0
     - descriptor ring base [31:6]; bits [5:0] read as zero
   * - 0x044
     - ``DESC_BASE_HI``
     - RW
     - 0
     - descriptor ring base [63:32]
   * - 0x048
     - ``DESC_SIZE``
     - RW
     - 0
     - ring entries [15:0]
   * - 0x04C
     - ``DESC_HEAD``
     - RO
     - 0
     - index of the next descriptor the block will fetch [15:0]
   * - 0x050
     - ``DESC_TAIL``
     - RW
     - 0
     - index one past the last descriptor written by software [15:0]
   * - 0x060
     - ``CPL_BASE_LO``
     - RW
     - 0
     - completion ring base [31:5]; bits [4:0] read as zero
   * - 0x064
     - ``CPL_BASE_HI``
     - RW
     - 0
     - completion ring base [63:32]
   * - 0x068
     - ``CPL_SIZE``
     - RW
     - 0
     - ring entries [15:0]
   * - 0x06C
     - ``CPL_HEAD``
     - RW
     - 0
     - index of the next record software will read [15:0]
   * - 0x070
     - ``CPL_TAIL``
     - RO
     - 0
     - index of the next record the block will write [15:0]
   * - 0x080
     - ``JOBS_DONE``
     - RO
     - 0
     - completion records written, wrapping
   * - 0x084
     - ``JOBS_FAILED``
     - RO
     - 0
     - completion records with a code other than OK, wrapping
   * - 0x088
     - ``VECTORS_OUT``
     - RO
     - 0
     - vectors emitted on the egress, wrapping
   * - 0x08C
     - ``NODES``
     - RO
     - 0
     - tree nodes visited, wrapping
   * - 0x090
     - ``SATURATED``
     - RO
     - 0
     - saturated downlink samples, wrapping

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

``VECTORS_OUT`` reads its new value from the cycle after the one in which a
vector's last egress beat is accepted, ``NODES`` adds a vector's nodes when
its search ends, and
``SATURATED`` adds a downlink vector's saturated samples when the vector
leaves, so software can watch a job's progress while it runs.
``JOBS_DONE`` and ``JOBS_FAILED`` count at completion.

Ring configuration
~~~~~~~~~~~~~~~~~~

``DESC_BASE_LO``, ``DESC_BASE_HI``, ``DESC_SIZE``, ``CPL_BASE_LO``,
``CPL_BASE_HI`` and ``CPL_SIZE`` can be written only while ``CTRL.ENABLE``
is clear and ``STATUS`` is zero. A write at any other time is ignored and
answered with ``pslverr``. A write of ``DESC_SIZE`` clears ``DESC_HEAD``,
``DESC_TAIL`` and the job sequence number. A write of ``CPL_SIZE`` clears
``CPL_HEAD`` and ``CPL_TAIL``. A ring size below 2 is legal to write, but
the block fetches no descriptor while either ring's size is below 2.

A write of ``DESC_TAIL`` or ``CPL_HEAD`` with a value at or above the ring's
size is ignored and answered with ``pslverr``.

Descriptor ring
---------------

The ring holds ``DESC_SIZE`` descriptors of 64 bytes at
``DESC_BASE + 64 * index``. It is empty when ``DESC_HEAD`` equals
``DESC_TAIL``, so software can have at most ``DESC_SIZE - 1`` descriptors
outstanding. Software writes descriptors and then advances ``DESC_TAIL``.

While ``CTRL.ENABLE`` is set and the ring is not empty, the block fetches the
descriptor at ``DESC_HEAD`` and advances ``DESC_HEAD`` by one, wrapping to 0
at ``DESC_SIZE``, once the fetch has returned. It fetches at most one
descriptor ahead of the active job. Software may reuse a slot once
``DESC_HEAD`` has passed it. Clearing ``CTRL.ENABLE`` stops further fetches;
the active job and a descriptor already fetched still run.

Every fetched descriptor receives a 32-bit sequence number: 0 for the first
descriptor fetched after reset or after a write of ``DESC_SIZE``, then one
more for each descriptor. The ingress stream and the ``ABORT`` register name
jobs by this number.

Descriptor format
~~~~~~~~~~~~~~~~~

Fields are little endian at the byte offsets given. A field marked UL is
checked and used in uplink jobs only, DL in downlink jobs only.

.. list-table::
   :header-rows: 1
   :widths: 8 8 16 14 54

   * - Offset
     - Bits
     - Field
     - Dir
     - Meaning and legal range
   * - 0x00
     - 15:0
     - ``tag``
     - both
     - software's own value, returned in the completion record
   * - 0x02
     - 7:0
     - ``flags``
     - both
     - bit 0: direction (0 uplink, 1 downlink); bit 1: ``prior``, the job
       takes an a priori frame (uplink only); bit 2: ``posterior``, output
       select (0 extrinsic, 1 posterior), set only with bit 1; bits 7:3 must
       be zero
   * - 0x03
     - 7:0
     - ``layers``
     - both
     - N, 1 to 8
   * - 0x04
     - 7:0
     - ``antennas``
     - both
     - A, 8 to 32
   * - 0x05
     - 7:0
     - ``tuple``
     - UL
     - T, 1 to 16
   * - 0x06
     - 15:0
     - ``mods``
     - UL
     - modulation of layer k in bits [2k+1:2k]: 0 QPSK, 1 16-QAM, 2 64-QAM,
       3 256-QAM; bits of layers at or above N must be zero
   * - 0x08
     - 31:0
     - ``vectors``
     - both
     - vector count, 1 to 2^24 - 1
   * - 0x0C
     - 15:0
     - ``group``
     - both
     - G, vectors per channel, 1 to 65535
   * - 0x0E
     - 15:0
     - reserved
     - 
     - must be zero
   * - 0x10
     - 63:0
     - ``chan_base``
     - both
     - address of channel 0, a multiple of 32
   * - 0x18
     - 31:0
     - ``chan_stride``
     - both
     - distance from one channel to the next in bytes, a multiple of 32
       (zero is legal and reuses one matrix)
   * - 0x1C
     - 31:0
     - ``n0``
     - UL
     - noise variance N0, unsigned Q24.8 in squared sample LSBs, not zero
   * - 0x20
     - 31:0
     - ``rho``
     - both
     - regularization, unsigned Q24.8 in squared sample LSBs (sigma^2 in
       uplink, alpha in downlink), zero allowed
   * - 0x24
     - 15:0
     - ``llr_scale``
     - UL
     - LLR LSBs per natural-log unit, unsigned Q8.8, not zero
   * - 0x26
     - 7:0
     - ``llr_clip``
     - UL
     - largest LLR magnitude, 1 to 127
   * - 0x27
     - 7:0
     - reserved
     - 
     - must be zero
   * - 0x28
     - 15:0
     - ``base_budget``
     - UL
     - base node budget per vector, at least N
   * - 0x2A
     - 15:0
     - ``credit_limit``
     - UL
     - largest credit grant per vector, zero disables credit
   * - 0x2C
     - 15:0
     - ``beta``
     - DL
     - precoder output scale, unsigned Q2.14
   * - 0x2E
     - 15:0
     - ``pivot_threshold``
     - both
     - smallest accepted Cholesky pivot, unsigned Q0.16 in the normalized
       units of :doc:`preprocessing`
   * - 0x30
     - 
     - reserved
     - 
     - 16 bytes, must be zero

A descriptor that breaks any rule of this table is malformed. Fields marked
for the other direction are not checked. A downlink descriptor with bit 1
or bit 2 of ``flags`` set is malformed, because ``flags`` is checked in both
directions. A valid uplink descriptor has non-zero ``n0`` and
``llr_scale``, so the a priori weight of :doc:`preprocessing` is always
defined.

Channel matrices
~~~~~~~~~~~~~~~~

Channel c of a job (c = 0, 1, ...) starts at ``chan_base + c * chan_stride``
and serves vectors ``c*G`` to ``c*G + G - 1``. A job has ``ceil(vectors/G)``
channels. A channel matrix is A rows of 32 bytes. Row a holds
``h[a][0..7]``, entry l in bytes ``4l`` to ``4l+3``: 16-bit signed I in the
lower half, then 16-bit signed Q. Entries of layers at or above N are
ignored. Channel entries, received samples and N0 share one LSB, so that
``y = H s + n`` holds for unit-energy symbols s.

Completion ring
---------------

The block writes one 32-byte record per job at ``CPL_BASE + 32 * CPL_TAIL``
and then advances ``CPL_TAIL``, wrapping at ``CPL_SIZE``. The ring is full
when ``CPL_TAIL + 1`` equals ``CPL_HEAD`` modulo ``CPL_SIZE``. A job whose
record finds the ring full waits, with ``STATUS.CPL_FULL`` set, until software
advances ``CPL_HEAD``, and no further job starts meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 60

   * - Offset
     - Bits
     - Field
     - Meaning
   * - 0x00
     - 31:0
     - ``seq``
     - sequence number of the job
   * - 0x04
     - 15:0
     - ``tag``
     - the descriptor's tag
   * - 0x06
     - 7:0
     - ``code``
     - completion code (see `Errors`_)
   * - 0x07
     - 7:0
     - ``flags``
     - bit 0: direction, bit 1: ``prior``, bit 2: ``posterior`` when
       ``prior`` is set, all from the descriptor, or 0 if the descriptor
       could not be read
   * - 0x08
     - 31:0
     - ``fault``
     - channel index for channel read and pivot errors, stop position for
       stream and a priori errors, zero otherwise
   * - 0x0C
     - 31:0
     - ``emitted``
     - vectors emitted on the egress
   * - 0x10
     - 31:0
     - ``nodes``
     - tree nodes visited by the job's vectors
   * - 0x14
     - 31:0
     - ``saturated``
     - saturated downlink samples
   * - 0x18
     - 63:0
     - reserved
     - zero

When the record's write response arrives, the block advances ``CPL_TAIL``,
counts the job in ``JOBS_DONE`` (and in ``JOBS_FAILED`` when the code is not
OK) and sets ``IRQ_STATUS.FAILED`` when the code is not OK.
It sets ``IRQ_STATUS.DONE`` when the response is OKAY and
``IRQ_STATUS.CPL_WR_ERR`` instead when it is an error, and goes on with the
next job in either case. ``CPL_TAIL``, ``JOBS_DONE``, ``JOBS_FAILED``,
``IRQ_STATUS`` and ``irq_o`` read their new values from the second cycle
after the cycle of the write response handshake.

A job whose descriptor could not be read reports tag 0 and flags 0. The
``ABORT`` register reads as zero without ``pslverr``.

Streams
-------

Ingress
~~~~~~~

Every job, valid or not, owns exactly one ingress frame. A frame starts with
a beat whose TUSER[8] (start marker) is set and whose TUSER[7:0] holds the
low 8 bits of the job's sequence number, and ends with TLAST. TUSER must be
zero on every other beat.

An uplink vector is ``ceil(A/16)`` beats. Antenna ``16b + k`` is in lane k of
beat b, where lane k is TDATA bits ``[32k+31:32k]``: 16-bit signed I in the
lower half, then Q. Lanes past A in the last beat are ignored. A downlink
vector is one beat with layer k's symbol in lane k (16-bit signed I and Q,
in the same LSB as the channel entries, so that a unit-energy symbol has
energy 1 in squared LSBs times the channel scale); lanes at or above N are
ignored. A job's frame is ``vectors`` vectors in order.

The block accepts ingress beats whenever its buffer has room, whether or not
a job is active. When a job starts taking its frame, it drops beats until a
start marker. With ``d = (job sequence - marker tag) mod 256``:

- d = 0: the marker begins the job's frame;
- 1 <= d <= 127: the marker begins the frame of an earlier job (for example
  one that was aborted or malformed before it took its frame); the job drops
  that whole frame, up to the next start marker, and goes on seeking;
- d >= 128: the marker belongs to a later job, so this job's frame is
  missing. The job ends with the stream tag error and leaves the marker in
  place for the next job.

Within the frame, TLAST on any beat before the job's last beat, or TLAST
on a beat that is not the last of its vector, is the stream short error. A
vector whose last beat carries the early TLAST is whole and counts in the
stop position; a vector cut by TLAST or by a start marker does not.
A start marker on any beat after the first is also the stream short error,
and that marker is left in place for the next job. A beat of the frame past
the short point is never used. If the job's last beat arrives without TLAST,
the job ends with the stream long error after its last vector, and the rest
of that frame is dropped by the next job, which seeks its own marker.

Egress
~~~~~~

Every job produces exactly one egress frame, whose last beat has TLAST set.
An uplink vector is one LLR byte per bit, ``B = sum of bits per symbol over
the N layers`` bytes, in original layer order, the bits of each symbol in
the order of :doc:`detection`. It is sent as ``ceil(B/32)`` beats; byte i is
in TDATA bits ``[8m+7:8m]`` of beat ``i div 32``, with ``m = i mod 32``.
TKEEP is set for valid bytes: all ones except on a vector's last beat. A
downlink vector is A antenna samples (16-bit signed I in the lower half, then
Q), eight per beat, antenna ``8b + k`` in lane k of beat b, in
``ceil(A/8)`` beats with TKEEP set for the valid lanes. Each vector starts
on a new beat. TUSER is zero on data beats.

A job that completes with code OK sets TLAST on the last beat of its last
vector. Any other job ends its frame after its last emitted vector with one
extra beat that has TUSER set, TLAST set, TDATA zero and TKEEP all ones. A
job that emits no vector sends only that beat.

A priori stream
~~~~~~~~~~~~~~~

A job whose descriptor sets ``prior`` takes an a priori LLR ``L_A`` for every
bit of every vector from ``s_axis_prior`` and uses it in the search of
:doc:`detection`. Its egress carries extrinsic LLRs (the detector's LLR less
``L_A``) when ``posterior`` is clear and posterior LLRs when it is set, as
:doc:`dispatch` defines them. The results of a job without ``prior`` do not
depend on this stream.

``L_A`` is a signed byte in the sign convention and unit of the egress LLRs
(positive when the bit is more likely 0, ``llr_scale`` LSBs per natural-log
unit). The value -128 is read as -127. A vector has the layout of an uplink
egress vector: B bytes, one per bit in original layer order with the bits of
each symbol in the order of :doc:`detection`, sent as ``ceil(B/32)`` beats
(one or two), with byte i in TDATA bits ``[8m+7:8m]`` of beat ``i div 32``
and ``m = i mod 32``. Bytes at or above B are ignored. Each vector starts on
a new beat, and a job's frame is ``vectors`` vectors in order.

A frame is marked as on the ingress. Its first beat carries the start
marker in TUSER[8] and the low 8 bits of the job's sequence number in
TUSER[7:0], its last beat carries TLAST, and TUSER must be zero on every
other beat. A job whose descriptor was read with ``prior`` set owns exactly
one a priori frame, even when the descriptor is malformed. Other jobs,
including one whose descriptor could not be read, own none.

TREADY is low while the block is in reset, while no job is active and while
the a priori FIFO below has no room. An active job drops from the head of the
stream, with ``d = (job sequence - marker tag) mod 256``:

- a beat that is not a start marker, which is the tail of an earlier frame;
- a frame whose marker has 1 <= d <= 127, which belongs to an earlier job, up
  to the next start marker;
- in a job without ``prior``, also a frame with d = 0.

A marker with d >= 128 belongs to a later job and is left in place for it. A
job without ``prior`` stops dropping there. Such a job does not wait for the
stream or raise an error from it.

A job with ``prior`` drops in the same way until it finds its frame, whose
marker has d = 0, and takes it. If it finds a marker with d >= 128 first, its
frame is missing, and the job ends with the prior tag error. Within the
frame, TLAST on any beat before the job's last beat, TLAST on a beat that is
not the last of its vector, or a start marker on any beat after the first is
the prior short error. A vector whose last beat carries the early TLAST is
whole and counts in the stop position, and a vector cut by TLAST or by a
start marker does not. Such a marker is left in place for the next job. If
the job's last beat arrives without TLAST, the job ends with the prior long
error after its last vector, and the rest of that frame is dropped by the
next job. The block raises that error when it accepts the beat, before the
job's last vector can be admitted, so it is always kept before the code
freezes.

Once the a priori of every vector below the job's kept stop position (see
`Errors`_) has arrived, the job takes or drops no further beat, whichever
error set that position. With a stop position of 0 it stops seeking at once.
What is left of its frame is dropped by the next job.

The block holds the a priori of up to 128 vectors of the active job in a
FIFO, in vector order. A vector enters it when its last beat arrives and
leaves it when the vector is handed off to a detection engine
(:doc:`dispatch`). A beat of vector v is accepted only once vector
``v - 128`` has been handed off, so the frame runs at most 128 vectors ahead
of the hand-off, and TREADY stays low while the FIFO is full. Dropped beats
need no room. At the end of a job the FIFO is emptied.

Vector v of a job with ``prior`` is admitted only once its a priori is whole
in the FIFO. A stalled a priori stream therefore stalls the job, which then
ends only when it is aborted. Because each port stops accepting beats once
its buffer is full, the two frames of a job must be sent side by side. A
source that holds one frame back until the other is complete stalls the job
in the same way.

Jobs
----

Jobs run strictly one after another through the datapath. The block may
fetch and check the next descriptor while a job runs, but a job starts only
after the previous one has closed. At its start every channel context is
free and the node-budget ledger is clear, so a job's results never depend on
an earlier job.

A job proceeds as follows:

1. The descriptor is checked. A malformed descriptor, or one whose read
   received an error response, ends the job at once with its code.
2. The block fetches channel matrices in channel order, preprocesses them
   and admits the job's vectors from the ingress frame in order. Vector v is
   admitted once its channel's preprocessing is done and, in a job with
   ``prior``, once its a priori is whole in the a priori FIFO.
3. Uplink vectors are detected and leave the egress in input order.
   Downlink vectors are precoded and leave in input order.
4. When the frame's last beat has been accepted on the egress, every read issued
   for the job has returned and preprocessing is idle, the block writes the
   completion record. The job is then closed. Preprocessing counts as idle
   only once the MAC array has no weight load running and none that can
   start. A channel published just before an abort therefore holds the
   close until its load has ended, even if none of its vectors is
   admitted. The close waits for every read outstanding on the AXI read
   port, so a fetch of the next descriptor in flight delays it as well.

Detection results depend only on the data, the descriptor and the vector's
position in the job, never on engine timing. :doc:`dispatch` defines the
node budget that makes this so.

Errors
------

Each error carries a stop position, a vector index. The job keeps the
smallest stop position reported so far and the code that reported it. An
error whose stop position equals the kept one replaces the kept code only if
its code is lower, so the result never depends on the order in which errors
are seen. Errors whose stop position is past the kept one are ignored. Vectors at or past the kept
stop position are never admitted. Vectors already admitted finish and are
emitted in order.

.. list-table::
   :header-rows: 1
   :widths: 6 22 42 30

   * - Code
     - Name
     - Raised when
     - Stop position
   * - 0
     - OK
     - no error
     - ``vectors``
   * - 1
     - malformed
     - a descriptor field is out of range
     - 0
   * - 2
     - descriptor read error
     - error response on the descriptor fetch
     - 0
   * - 3
     - channel read error
     - error response on any beat of channel c
     - ``c*G``
   * - 4
     - pivot
     - a Cholesky pivot of channel c is below the threshold
     - ``c*G``
   * - 5
     - stream tag
     - the job's frame is missing (a later job's marker was found)
     - 0
   * - 6
     - stream short
     - early TLAST, TLAST inside a vector, or a start marker inside the frame
     - number of whole vectors received before the fault
   * - 7
     - stream long
     - no TLAST on the job's last beat
     - ``vectors``
   * - 8
     - aborted
     - the job was aborted
     - number of vectors admitted when the abort took effect
   * - 9
     - prior tag
     - the job's a priori frame is missing (a later job's marker was found)
     - 0
   * - 10
     - prior short
     - early TLAST, TLAST inside a vector, or a start marker inside the a
       priori frame
     - number of vectors whose a priori arrived whole before the fault
   * - 11
     - prior long
     - no TLAST on the last beat of the a priori frame
     - ``vectors``

A channel that fails is not used, and no vector of it or after it is
admitted. A channel c whose first vector ``c*G`` lies past the kept stop
position is not fetched, and its preprocessing is abandoned. A channel whose
first vector equals the kept stop position is still fetched and factorized
while the kept code is above 4, so that its channel read error or pivot error
is raised and, having the lower code, replaces the kept code. Vectors of that
channel are still not admitted, and the job closes only once its
preprocessing has ended. Its error replaces the kept code even when it is
raised after the frame's error beat has been presented, because the frame
ends with the error beat for every code above 0. Codes 1 and 2 are raised before any channel is
fetched, so no channel is fetched after them.

In the same way, while the kept code is 9 or 10, the job still takes its
ingress frame up to the vector at the kept stop position and checks that
vector's beats without admitting it, so that a stream tag or stream short
error at that stop is raised and, having the lower code, replaces the kept
code. The egress presents the frame's error beat only after this check, so
that an abort can still end a job whose ingress frame does not arrive. The
completion code is therefore a function of the stop positions and codes
alone, whatever the order in which the errors are detected.

Only these errors can tie at one stop position:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Stop position
     - Errors
     - Code
   * - 0
     - channel 0 fails (3 or 4), and the job's frame is missing (5)
     - 3 or 4
   * - ``c*G``
     - channel c fails (3 or 4), and the frame is short by exactly the
       vectors from ``c*G`` on (6)
     - 3 or 4
   * - ``c*G``
     - channel c fails (3 or 4), and the abort takes effect while admission
       waits for channel c (8)
     - 3 or 4
   * - 0
     - the a priori frame is missing (9), and channel 0 fails (3 or 4), the
       job's frame is missing (5) or short at 0 (6), or the abort takes
       effect before vector 0 is admitted (8)
     - 3, 4, 5, 6 or 8
   * - k
     - the a priori frame is short with k whole vectors (10), and channel c
       fails with ``c*G = k`` (3 or 4), the job's frame is missing (5, with
       k = 0) or short with k whole vectors (6), or the abort takes effect
       with k vectors admitted (8)
     - 3, 4, 5, 6 or 8
   * - ``vectors``
     - the a priori frame is long (11), and the job's frame is long (7) or
       the abort takes effect after the last vector is admitted (8)
     - 7 or 8

Codes 7 and 11 cannot tie with a channel error, because their stop position
is the vector count, where no channel starts. Every tie of a prior code is
won by the other error.

The completion record's ``emitted`` field is the number of vectors emitted.
It equals the stop position except in a job in which an abort took effect,
whose count is set by when the abort took effect.

Abort
~~~~~

A write of ``ABORT`` with ``REQUEST`` set aborts the active job if its
sequence number's low 16 bits equal ``SEQ`` and its code has not yet been
frozen. Otherwise the write has no effect. A job's code is frozen in the cycle
in which the egress first presents its frame's last beat (TVALID with TLAST),
because a presented beat cannot be withdrawn. The one exception is the tie
described in `Errors`_, in which a channel read or pivot error still replaces
a kept code above 4 at the same stop position. An abort that takes effect records
code 8 with the stop position at the number of vectors admitted so far,
including a vector admitted in the cycle of the write, unless an error with a
smaller stop position, or with the same stop position and a lower code, is
kept.

After an abort that takes effect, whether or not it records code 8, every
vector already admitted is still emitted, but its search ends at its next
step as if its node cap were reached. This holds as well when code 8 is
replaced by a channel read or pivot error at the same stop position, and the
completion code is then 3 or 4. A vector whose
search had found no leaf yet is emitted with all-zero LLRs. The LLR values of
an aborted job's vectors therefore depend on timing; their number does not
exceed the admitted count and is reported in ``emitted``.

How many vectors are admitted while the egress is held depends on the
block's internal buffers and is not specified. The stop position that an
abort records under egress backpressure therefore depends on timing too.
Likewise, an abort that takes effect while the ingress frame is still being
checked at a kept a priori code (see `Errors`_) wins the tie at that stop
position and ends the check, so the code is 8 or a stream code depending on
when the abort is written.

Events in one cycle
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - abort write in the cycle in which the frame's last beat is first
       presented
     - the beat wins; the abort has no effect and the job keeps its code
   * - abort write with no active job, or naming another job
     - no effect
   * - error report in the cycle in which the frame's last beat is first
       presented, or later
     - the beat wins; the error is ignored, except a channel read or pivot
       error at the kept stop position while the kept code is above 4, which
       replaces the code
   * - two error reports, or an error report and an abort that takes effect
     - the smaller stop position wins; on a tie, the lower code, as when the
       two are seen in different cycles
   * - a priori beat presented before the block has left reset, or while no
       job is active
     - the beat is not accepted (TREADY low) and waits for a job
   * - abort write while admission waits for a vector's a priori
     - the abort takes effect with that vector not admitted; the job takes
       no further a priori beat, and the next job drops the rest of its frame
   * - ``DESC_TAIL`` write and a descriptor fetch decision
     - the decision uses the old tail; the new descriptors are fetched
       afterwards, none is skipped or fetched twice
   * - ``CPL_HEAD`` write and a completion write decision
     - the decision uses the old head; a job waiting for room goes on in a
       later cycle
   * - W1C of an ``IRQ_STATUS`` bit and a hardware set of the same bit
     - the set wins; the bit stays 1
   * - write of ``CTRL.ENABLE`` = 0 and a fetch decision
     - the decision uses the old value; at most that one descriptor is
       fetched

Register header
---------------

``sw/kur_regs.h`` gives C definitions of the offsets, fields, codes and the
descriptor and completion layouts in this chapter.
