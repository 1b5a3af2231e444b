Verification
============

The top-level testbench ``kur_tb`` drives ``kur_top`` through five
bus-functional models and runs exactly one case per simulation. A case is a
folder of text files written by the reference model (``dv/model``): a memory
image, a register script, the ingress and a priori beats, and the egress
beats and memory words the block must produce. The testbench executes the script, compares
every egress beat and every listed memory word with the model's values, and
checks the protocol of every port with concurrent assertions. Expected
values never come from the design.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File (``dv/tb/``)
     - Contents
   * - ``kur_tb.sv``
     - clock (3.0 ns), reset, the ``kur_top`` instance, the models, the cycle
       watchdog and the sequencer that reads the case folder
   * - ``kur_apb_master.sv``
     - APB4 master with ``write`` and ``read`` tasks
   * - ``kur_axi_mem.sv``
     - AXI4 slave memory with random latency, error injection and a backdoor
   * - ``kur_axis_source.sv``
     - stream source with random idle cycles, instanced as the 512-bit
       ingress source and the 256-bit a priori source
   * - ``kur_axis_sink.sv``
     - 256-bit egress sink with random TREADY, comparing beat by beat
   * - ``kur_slot_hold_mon.sv``
     - reorder slot hold times at the dispatcher's hand-off and release
       ports (see `Slot hold`_)
   * - ``kur_tb_pkg.sv``
     - check tally, random numbers, case file parsing
   * - ``tb.f``
     - file list of the testbench without the design
   * - ``kur_tb_stub_top.sv``, ``tb_stub.f``, ``make_selftest_cases.py``,
       ``run_selftest.py``
     - stand-in block and the self-test of the models (see `Testing the
       testbench`_)

Every model is reset by the same ``rst_ni`` as the block, as the
specification requires of the AXI interconnect and the stream peers. Latency,
idle cycles and stalls come from one xorshift generator per model, seeded from
the case's seed, so that a seed gives the same traffic in Verilator and in
the simulator.

Running a case
--------------

The design's file list is ``rtl/kur_top.f``. Build and run a case in
Verilator from the repository root:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
       --x-initial unique --top-module kur_tb \
       -f rtl/kur_top.f -f dv/tb/tb.f -Mdir build/tb/obj -o kur_tb
   build/tb/obj/kur_tb +case=build/cases/CASE

Add ``--coverage`` to the build for line and branch coverage. To start from a
random initial state, add ``+verilator+rand+reset+2 +verilator+seed+N`` to
the run. The four-state simulator runs the same files with the same
plusargs and its own random-state option, and its commands are in
``tools/``. Use ``--timescale 1ns/1ps`` there too.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+case=DIR``
     - case folder to run (required)
   * - ``+seed=N``
     - replaces the seed of ``config.txt`` for latency, idle and stall
       patterns
   * - ``+stub_fault=N``
     - self-test only, plants protocol fault N in the stand-in block
   * - ``+apb_no_wait_after=N``
     - APB wait states fail from the Nth cycle after reset (default 4, 0
       allows them; the stand-in block runs with 0)
   * - ``+egress_log=FILE``
     - writes every accepted egress beat to FILE in the format of
       ``egress.txt``, with a ``reset`` line at each reset
   * - ``+slot_hold_check``
     - makes the longest reorder slot hold a check against the case's
       ``slot_hold_bound`` (see `Slot hold`_)
   * - ``+min_waiting_starts=N``
     - fails the run if fewer than N engine starts waited on a refused
       record (RTL runs only)

The run prints the case's notes, each script command as it starts, and a
line every 1,000 egress beats. The last line is ``N passed, N failed``,
counting checks. The first failed check prints the case, the cycle and what
was expected and seen, then the tally, and ends the run through ``$fatal``
with a non-zero exit code. A case passes when the exit code is zero and the
tally shows no failure.

Case folder
-----------

A case is one folder, ``build/cases/<case>/``, of text files with one item a
line. Blank lines and lines starting with ``#`` are skipped. Addresses, data,
masks, TUSER and TKEEP are hexadecimal without ``0x``. Cycle counts,
percentages, seeds and beat counts are decimal. Only ``config.txt`` and
``script.txt`` are required. A missing ``memory.txt`` means zero memory, a
missing ``axi_errors.txt`` means no injected error, and a missing
``ingress.txt``, ``prior.txt`` or ``egress.txt`` means no beats. A line that does not parse
fails the run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Lines
   * - ``config.txt``
     - ``seed N``; ``rd_latency MIN MAX`` (cycles from AR accepted to the
       first R beat); ``wr_latency MIN MAX`` (cycles from the last W beat to
       B); ``ingress_gap_pct P`` (percent of cycles the source idles);
       ``egress_stall_pct P`` (percent of cycles TREADY is low);
       ``axi_stall_pct P`` (optional, percent of cycles each of ARREADY,
       AWREADY and WREADY is low); ``prior_gap_pct P`` (optional, percent
       of cycles the a priori source idles);
       ``timeout_cycles N``; ``rate_check NAME MAX VECTORS`` (optional,
       repeatable, MAX may have a fraction); ``rate_report NAME VECTORS``
       (optional, the rate without a limit); ``slot_hold_bound B``
       (optional, cycles, may have a fraction)
   * - ``memory.txt``
     - ``ADDR DATA``: 16-digit byte address, 32-byte aligned, and 64-digit
       word with byte 0 in bits 7:0
   * - ``axi_errors.txt``
     - ``R|W ADDR_LO ADDR_HI RESP``: every read or write burst that touches
       ``[ADDR_LO, ADDR_HI]`` gets RESP (2 SLVERR, 3 DECERR)
   * - ``script.txt``
     - commands, see below
   * - ``ingress.txt``
     - ``TUSER TLAST DATA`` (3, 1 and 128 digits, lane 0 in bits 31:0),
       ``gap N`` (the source idles N more cycles there) and ``reset`` marks
   * - ``prior.txt``
     - a priori beats as ``TUSER TLAST DATA`` (3, 1 and 64 digits, LLR byte
       0 in bits 7:0), ``gap N`` and ``reset`` marks as in ``ingress.txt``
   * - ``egress.txt``
     - ``TUSER TLAST KEEP DATA`` (1, 1, 8 and 64 digits), ``any N``,
       ``any MIN MAX`` and ``reset`` marks
   * - ``expect_memory.txt``
     - ``ADDR DATA MASK``: the word must satisfy ``(mem & MASK) == DATA``
   * - ``notes.txt``
     - free text, printed at the start

The testbench holds ``rst_ni`` low for 10 cycles, releases it and then runs
the script commands in order:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Command
     - Action
   * - ``write ADDR DATA``
     - APB write, fails on ``pslverr``
   * - ``read ADDR EXPECT MASK``
     - APB read, fails on ``pslverr`` or if ``(rdata & MASK) != EXPECT``
   * - ``write_slverr ADDR DATA``
     - APB write that must be answered with ``pslverr``
   * - ``read_slverr ADDR``
     - APB read that must be answered with ``pslverr`` and zero data
   * - ``poll ADDR EXPECT MASK MAXCYCLES``
     - repeats reads until they match, fails after MAXCYCLES cycles
   * - ``wait CYCLES``
     - waits
   * - ``wait_irq MAXCYCLES``
     - waits for ``irq_o`` high, fails after MAXCYCLES cycles
   * - ``reset CYCLES``
     - asserts ``rst_ni`` for CYCLES cycles, block and models together
   * - ``stream_start``
     - lets the source send ``ingress.txt``; nothing is sent before it
   * - ``prior_start`` or ``prior_start at_once``
     - lets the a priori source send ``prior.txt``; nothing is sent before
       it. With ``at_once`` the next beat is offered without a random idle
       cycle
   * - ``wait_prior BEATS MAXCYCLES``
     - waits until the block has accepted BEATS a priori beats since the
       last reset, fails after MAXCYCLES cycles
   * - ``check_prior BEATS``
     - fails unless the block has accepted exactly BEATS a priori beats
       since the last reset
   * - ``drain MAXCYCLES``
     - waits until every expected egress beat up to the next ``reset`` mark
       has arrived
   * - ``check_memory``
     - compares every line of ``expect_memory.txt`` with the memory now
   * - ``wait_egress BEATS MAXCYCLES``
     - waits until BEATS egress beats have arrived since the last reset,
       fails after MAXCYCLES cycles
   * - ``check_frame ADDR BASE BPV CODE``
     - takes the oldest closed ``any_frame`` group; the record at ADDR must
       hold code 0 if the frame closed on a data beat and CODE if it closed
       on the error beat, and its ``emitted`` field must equal BASE plus the
       group's data beats divided by BPV
   * - ``check_frame_spread``
     - fails unless the ``check_frame`` commands since the start or the
       last ``check_frame_spread`` took at least one group without data
       beats and at least one with them
   * - ``result_stall PERCENT CYCLES``
     - closes the result path from the dispatcher to the soft-output unit in
       PERCENT of the next CYCLES cycles, chosen at random, while the script
       goes on (RTL runs only)
   * - ``result_stall HOLD PERIOD CYCLES``
     - closes it for the first HOLD cycles of every PERIOD over the next
       CYCLES cycles, while the script goes on (RTL runs only)
   * - ``end``
     - runs the rate checks and ends the case; a script without it fails

``reset`` asserts and releases ``rst_ni`` at a falling clock edge, so a
``write`` or ``read`` right after it starts its setup phase in the first
cycle after the release. The specification holds such an access with wait
states until the block has left reset.

Egress comparison
~~~~~~~~~~~~~~~~~

Each beat is compared with the next line of ``egress.txt``. TUSER, TLAST and
TKEEP must match exactly, and DATA on every byte whose expected KEEP bit is
set. ``any N`` stands for N beats whose TUSER, TKEEP and DATA are not
compared. Their TLAST must be low, so write the closing beat of a frame as an
ordinary line (an aborted frame ends with its error beat, which is exact).
``any MIN MAX`` stands for MIN to MAX such beats. The group ends at MAX beats,
or earlier, once MIN beats have arrived, at the first beat with TUSER or TLAST
set, which is then compared with the next line. Use it for an aborted job,
whose emitted vector count depends on when the abort took effect.

``any_frame MIN MAX`` stands for MIN to MAX beats that end with the frame's
closing beat, the first beat with TLAST set. Their TKEEP and DATA are not
compared. The closing beat is either a data beat (TUSER 0) or the error beat
(TUSER, TLAST, full TKEEP, zero DATA), and a beat with TUSER set that is not
the error beat fails. Use it for a job whose abort may or may not take
effect, and check its completion record with ``check_frame``. A beat past
the end of the file fails at once, so a ``wait`` before ``end`` catches
extra beats.

Resets in a case
~~~~~~~~~~~~~~~~

A reset discards the block's buffered beats, so the number of beats that
leave before it depends on timing. Mark the point with a ``reset`` line in
``egress.txt``. At a reset the sink drops the expected lines up to and
including the next mark, and the beats seen before the reset need only match
the lines before the mark. In ``ingress.txt`` a ``reset`` line works the same
way for the source, which also stops until the next ``stream_start``, and in
``prior.txt`` for the a priori source, which stops until the next
``prior_start``. Without a mark a source drops only the beat it was
presenting, because no beat offered before a reset may reach the block after
it, and the sink keeps its place. A source that has not been started since
the last reset does not move at a reset, so the case writer marks
``prior.txt`` only where the a priori source runs. A ``prior_start at_once``
right after ``reset`` offers the next a priori beat in the first cycle after
the release, and the run's cover line counts such beats.

The source and the sink stop at a reset mark until the reset, and a beat
that arrives while the sink stands at a mark fails. A run stopped by an
assertion of the design still prints the failed tally and ends with a
non-zero exit code. The testbench's in-reset port checks start at the
second clock edge of the first reset, because a random initial state gives
the flops their reset only at the first edge.

The memory keeps its contents over a reset and drops every burst in flight.

Result path stalls
~~~~~~~~~~~~~~~~~~

At the top level the soft-output unit is never the bottleneck. It takes a
record in ceil(bits/16) cycles, which equals the solver's ceil(N/2) cycles a
vector only for 256-QAM, and egress backpressure cannot reach it because
reorder slots are reserved at hand-off. ``result_stall`` holds it back. In a
closed cycle the testbench forces the soft-output unit's ``res_valid_i`` and
the dispatcher's ``res_ready_i`` low together, so no record beat is lost or
taken twice, and it prints when the stall starts and ends. A period that
shares a factor with 6 locks to the engines' six-cycle path turns, so the
case writer accepts only a period coprime to 6. The expected files do not
change with a stall, since the caps come from the data and never from
timing.

The forces reach into the RTL, so a netlist run (``KUR_NETLIST``) and the
stand-in block leave them out, and a ``result_stall`` command fails there. A
case asks for a stall with ``result_stall: {percent: P, cycles: C}`` or
``result_stall: {hold: H, period: P, cycles: C}``, which the case writer
turns into the command right after the stream starts.

The testbench also counts engine starts that wait on a refused record, with
the condition of the cover point ``engine_start_waiting`` (the first cycle of
a pending start whose path is not free, over the twelve engines), and prints
the count at the end. ``+min_waiting_starts=N`` makes it a check.

Checks
------

Each of these counts as one check in the tally. Every one that fails ends the
run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - egress beat
     - a beat differs from its line, or arrives past the end
   * - ``drain``
     - beats are missing after MAXCYCLES
   * - a priori beats (``wait_prior``, ``check_prior``)
     - fewer than BEATS accepted after MAXCYCLES, or not exactly BEATS
   * - memory word
     - ``(mem & MASK) != DATA`` for a line of ``expect_memory.txt``
   * - APB command
     - read data, ``pslverr``, a poll or ``wait_irq`` limit
   * - rate
     - cycles from the first ingress beat to the last egress beat, divided by
       VECTORS, exceed MAX, or no beat was seen
   * - watchdog
     - the run reaches ``timeout_cycles`` (default 1,000,000)
   * - slot hold (with ``+slot_hold_check`` only)
     - the longest reorder slot hold exceeds ``slot_hold_bound``, or the
       case gives no bound or no vector was handed off
   * - waiting starts (with ``+min_waiting_starts`` only)
     - fewer engine starts waited on a refused record than the minimum
   * - result path stall
     - the soft-output unit sees valid or the dispatcher sees ready in a
       closed cycle
   * - first-cycle a priori beat (after ``prior_start at_once``)
     - the source offers no beat in the first cycle after the reset, the
       block takes the beat at the edge that ends the reset, or a reset or
       the end of the run comes before the block takes it

The models check the block's side of each port with concurrent assertions
(sampled at the rising edge, disabled in reset) and with a per-cycle check
in reset:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Port
     - Checked
   * - APB
     - ``pready`` low in reset; no wait state from the fourth cycle after
       ``rst_ni`` rises; ``pready`` known during a transfer; ``prdata`` and
       ``pslverr`` known on completion
   * - AXI
     - every VALID and READY low in reset and known out of it; AR, AW and W
       held stable until accepted; bursts INCR, ``size`` 5, 32-byte aligned,
       at most 32 beats, inside one 4 KB page, ``cache`` 4'b0011, ``prot``
       0; WLAST exactly on the last beat of its burst; WSTRB and WLAST known
   * - ingress, a priori
     - TREADY low in reset and at the first clock edge after ``rst_ni``
       rises (the block leaves reset at the third), and known out of
       reset
   * - egress
     - TVALID low in reset and known; TKEEP, TLAST and TUSER known while
       valid; a beat held stable until accepted
   * - ``irq_o``
     - low in reset and known out of it

The memory accepts at most 16 read bursts and 16 write bursts at a time,
holds at most 64 write beats ahead of their address, and may accept W before
AW. It returns the bursts of one ID in order, picks at random among
IDs whose first burst is due, and never interleaves beats of two bursts. A
read burst that gets an error response still carries the memory's data. A
write burst that gets one is not written.

Cover points
------------

Each model counts its events and the run prints them at the end. The
assertion files also hold ``cover property`` statements, which Verilator
counts with ``--coverage-user``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Port
     - Counted
   * - APB
     - wait states, ``pslverr``, a setup phase in the first cycle after reset
   * - AXI
     - read and write bursts, peak outstanding reads, reads at the limit of 16,
       address stalls,
       bursts returned ahead of an older one of another ID, read and write
       errors, ``r_ready`` and ``b_ready`` stalls, W before AW, reset with
       bursts in flight
   * - ingress, a priori
     - beats sent of those in the file, random idles, TREADY stalls, start
       markers, reset in a frame
   * - egress
     - beats, frames, error beats, beats with partial TKEEP, ``any`` beats,
       TREADY stalls, reset with beats expected
   * - top
     - interrupts, resets

Test plan
---------

The cases come from the reference model. This plan lists what they must
contain and where each item is checked.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Item
     - Case content
     - Checked by
   * - uplink detection
     - each modulation, 1 to 8 layers, 8 to 32 antennas, T 1 to 16, caps
       reached and not reached, credit on and off
     - egress beats, completion record
   * - corner cases of the requirements
     - identical channel columns, cap reached with bits lacking
       counter-hypotheses, 256-QAM with QPSK, context switch under egress
       stall, one layer with T=1
     - egress beats
   * - full result FIFO (``corner_result_fifo_full``)
     - 1 to 4 layers of every modulation with caps of N or N+1 and no
       credit, 48,000 vectors, while ``result_stall`` closes the result
       path for 62 of every 101 cycles, so that records wait for a full
       result FIFO and starts wait in an engine's hand-off register
       (``top_corner_result_fifo_full`` requires 40). A start waits only
       when another path of its engine ends in the same turn round and
       fills the FIFO in the two cycles after the announcement, which
       happens about once in 2,000 cycles, so the jobs are long.
     - egress beats, ``NODES``, waiting-start count, cover points
       ``engine_record_held`` and ``engine_start_waiting``
   * - downlink precoding
     - 8 layers, rho zero and non-zero, saturation
     - egress beats, completion ``saturated``
   * - recovery
     - each completion code, two errors in both detection orders, each
       followed by a job checked bit-exact
     - completion records, egress, ``IRQ_STATUS``
   * - error ties
     - a channel read or pivot error at the same stop position as a
       missing frame (stop 0), a frame short by exactly the failing
       channel's vectors, or an abort while admission waits for that
       channel, each in both detection orders and followed by a job checked
       bit-exact (``tie_*``, see `Error ties`_)
     - completion code and fault, egress, next job
   * - abort
     - abort in mid-job and swept over the window around a job's last beat
     - ``any MIN MAX``, completion record under mask
   * - abort at the last channel's preprocessing
       (``abort_sweep_last_channel``)
     - jobs of one vector per channel with the next job queued behind, AXI
       reads of 3 cycles, completion writes answered after 1 cycle, whole
       frames and the egress always ready. ABORT is written one cycle apart
       from 0 to 45 cycles after vector 2 has left in a downlink job of 2
       layers, 16 antennas and 4 vectors (rho 0), and from 0 to 30 cycles
       after vector 1 has left in an uplink job of 3 layers, 25 antennas
       and 3 vectors. Both windows cross the end of the last channel's
       preprocessing and the admission of its vector, and every point of a
       sweep has the same stimulus. The next job must start only once
       preprocessing is idle.
     - ``check_frame`` at every point, ``check_frame_spread`` for each
       sweep, the queued job bit-exact, the block's own assertions
   * - ingress framing
     - lost TLAST, missing frame, stale tail after reset, wrong tag
     - completion codes, next job bit-exact
   * - reset
     - reset alone, in mid-traffic, and an access in the first cycle after it
     - ``reset`` marks, protocol assertions, register reads
   * - registers
     - reset values, refused writes, W1C against a hardware set
     - ``read``, ``write_slverr``, ``read_slverr``
   * - AXI traffic
     - latency 1 to 60, read and write errors, 16 outstanding reads
     - AXI assertions, cover counts
   * - rate
     - 16,384 vectors at 8 layers, budget 48 (limit 4.4) and 4 layers,
       budget 24 (limit 2.2); downlink at 8 layers (limit 4.4)
     - ``rate_check``
   * - rate with channel groups of unequal difficulty
     - 8,192 vectors at 8 layers, T = 16, budget 48, every fourth channel
       at the SNR of the rate run and the others at three times its
       amplitude, with credit limits 48 and 0 (no limit)
     - ``rate_report``, egress beats
   * - detection accuracy
     - T = 16 with no cap, 10,000 vectors at each of five points, of which
       the regression runs 3,000 to 8,000 (see `Accuracy runs`_)
     - ``dv/model/accuracy.py``
   * - waiting start (``unit_tse``)
     - four-layer vectors that all end at caps of 4 or 5, with the engine's
       result port held for 35 of every 37 cycles (one-beat records) or 34
       of every 37 (two-beat records), so that a start waits in the
       hand-off register while its announced path's record is refused
     - every record bit-exact against the engine model, at least 20 and 12
       waiting starts
   * - stress (``stress_*``)
     - long random mixes of both directions with every fault kind at a
       random position, resets in traffic followed by more jobs, egress
       held for thousands of cycles, descriptor fields at their extremes,
       channel groups of 127 to 129 vectors, credit limits 0, 1 and 65535,
       a full completion ring and a descriptor ring that wraps past
       sequence number 255
     - egress, completion records, counters, interrupts, cycle watchdog
   * - random initial state
     - any case, started from random state
     - all of the above
   * - a priori detection (``prior_jobs_*``, ``prior_corner_*``,
       ``prior_exponent_steps``, ``prior_context_switch_stalled``)
     - 8-layer 64-QAM and 4-layer jobs with uniform, Gaussian and strong a
       priori LLRs (-128 included) in extrinsic and posterior output, caps
       reached and not reached, credit on and off; QPSK and 256-QAM layers
       in one vector; one layer with T = 1; caps of N and N + 1 with strong
       a priori LLRs, so that bits lack counter-hypotheses, in both modes;
       channels with different block exponents; context switches while the
       egress stalls 90 percent of cycles
     - egress beats, completion records, ``NODES``
   * - a priori smoke (``prior_smoke``)
     - two 2-layer jobs of four vectors on 8 antennas with T = 4, QPSK with
       extrinsic output and 16-QAM with posterior output; small enough to
       run on the reduced netlist (``make gate-top GATE_SIZE=reduced
       GATE_CASE=prior_smoke``)
     - egress beats, completion records, counters
   * - zero a priori (``prior_zero_equals_plain``)
     - the same channels and samples as a plain job, as a priori jobs with
       every a priori LLR zero in both modes, and as a plain job that must
       drop an a priori frame with its own tag, with and without caps
     - egress beats; the case writer checks that the model gives every
       such job the plain job's egress
   * - tuple radius (``prior_tuple_radius``)
     - three 64-QAM layers on an orthogonal channel, one lattice step worth
       20 LSB, clip 127, T = 16, no cap, no noise; a priori LLR +100, +120,
       0, +127 and -128 on the root's I sign bit and 0 elsewhere
     - egress beats; the case writer checks that the model gives an
       extrinsic LLR of 20 and a posterior LLR of 20 plus the a priori
       LLR, clipped, on that bit
   * - capped widening (``prior_widening_capped``)
     - extrinsic jobs whose widening ``rnd(A_max * prior_w, 8)`` reaches
       2^24 - 1, with the clip distance saturated and below its limit, each
       followed by a posterior job with the same stimulus
     - egress beats; the case writer checks that some vectors have their
       widening held
   * - a priori frame errors (``prior_errors``)
     - prior tag (9), prior short after a whole vector, inside a vector and
       by a start marker (10), prior long without TLAST and with extra beats
       (11), each followed by a good a priori job, one-beat and two-beat
       vectors
     - completion code and fault, error beat, next job bit-exact
   * - a priori error ties (``prior_ties_streams_first``,
       ``prior_ties_channel_first``)
     - a missing a priori frame with a read error on channel 0 and with a
       missing ingress frame; an a priori frame short by the vectors of
       channel 1 with a read or pivot error on channel 1 and with an
       ingress frame short at the same count; an a priori frame and an
       ingress frame both without TLAST; once with the stream errors seen
       first (reads of 2000 cycles) and once with the channel errors first
       (streams 6000 cycles late)
     - completion code and fault (3, 5, 3, 4, 6 and 7), next job
       bit-exact
   * - a priori jobs stopped before their first vector
       (``prior_stopped_before_first``)
     - a malformed descriptor (also the flag in a downlink job and
       ``posterior`` without ``prior``), a missing ingress frame, a read
       error on channel 0 and a descriptor read error, each followed by an
       a priori job that must drop the stopped job's a priori frame
     - completion codes, completion flags, next job bit-exact
   * - a priori aborts (``prior_abort_in_flight``, ``prior_abort_waiting``,
       ``prior_plain_after_abort_and_reset``)
     - an a priori job aborted under traffic; one aborted while admission
       waits for the a priori of vector 0, then two plain jobs, then an a
       priori job; a plain job after an aborted a priori job and after a
       reset
     - code 8 and the error beat, stop 0 and nothing emitted when the
       abort comes before the a priori, later jobs bit-exact
   * - aborts that meet a priori codes (``prior_abort_ties``)
     - an abort while a job with a missing a priori frame waits for its
       vector 0 on the ingress (tie with code 9 at 0), an abort after 8
       vectors while a job whose a priori frame is short after them waits
       for the ingress of vector 8 (tie with code 10 at 8), and an abort
       after 8 vectors while admission waits 10,000 cycles for the a
       priori of vector 8
     - code 8, fault 0 and emitted 0, 8 and 8, the vectors before each
       abort and the next jobs bit-exact
   * - a priori port and reset (``prior_reset_mid_traffic``)
     - a reset while an a priori frame, samples and LLRs are in flight; the
       a priori source then offers a stale tail of five beats from the
       first cycle after reset
     - a priori TREADY low in reset and at the first edge after it, jobs
       after the reset bit-exact, also from random state in the four-state
       simulator (``sim4_random_start_prior_reset_mid_traffic``, and
       ``sim4_x_start_prior_errors`` from unknown state)
   * - a priori beat in the first cycle after reset
       (``prior_reset_first_beat``)
     - a reset while a small a priori job's whole frame waits in the FIFO;
       the next job's start marker beat is offered from the first rising
       edge with ``rst_ni`` high, then two small a priori jobs (QPSK
       extrinsic, 16-QAM posterior)
     - the beat not taken at the edge that ends the reset and taken later
       as the first beat of the next frame, a reset or the end of the run
       before it is taken an error; egress and completions bit-exact, also
       from random state in the four-state simulator
       (``sim4_random_start_prior_reset_first_beat``) and on the two-engine
       netlist (``make gate-top GATE_SIZE=reduced
       GATE_CASE=prior_reset_first_beat``)
   * - a priori stream timing (``prior_ahead_128``, ``prior_stalled``)
     - the a priori stream 3000 cycles ahead of the samples; the a priori
       stream 4000 cycles late and stalled for 5000 cycles inside a
       two-beat vector, 8000 cycles between vectors and 6000 cycles before a
       frame
     - ``check_prior`` of exactly 128 vectors' beats before any vector is
       admitted, egress beats
   * - a priori rate (``prior_rate_*``)
     - the two uplink rate runs with Gaussian a priori LLRs at an a priori
       information of 0.5, in both output modes, the a priori stream always
       valid (see `A priori rate runs`_)
     - ``rate_check``, slot hold
   * - a priori accuracy (``prior_accuracy_*``)
     - T = 16 with no cap, 10,000 vectors at each of four points in each
       output mode, of which the regression runs 375 to 4,000 (see
       `A priori accuracy runs`_)
     - ``dv/model/prior_accuracy.py``

Every a priori case drives the a priori port with random idle cycles
(``prior_gap_pct``, 20 to 40 percent) except the rate runs, which keep it
always valid. The a priori LLRs of each job come from their own random
generator, so a case keeps its channels and samples when its a priori
settings change, and the bytes of a vector at or above B carry a random
filler that the block must ignore.

Error ties
~~~~~~~~~~

A channel read error (3) or pivot error (4) can tie with a stream or abort
error at the channel's first vector ``c*G``. The specification gives the tie
to the lower code whatever the order of detection, so the failing channel
must still be fetched and factorized after the other error is kept. Each
``tie_*`` case runs one such job and then a clean job checked bit-exact. The
order is set by the AXI read latency and the stream timing. With every read
taking 2000 cycles and the stream started before the jobs, the other error
is kept well before the failing channel returns, because channels are
fetched one at a time. With the stream 6000 cycles late, or with the abort
written while a search of several thousand cycles runs, the channel error
comes first.

.. list-table::
   :header-rows: 1
   :widths: 30 22 32 16

   * - Cases (``read`` and ``pivot``)
     - Tie
     - Seen first
     - Code
   * - ``tie_*_tag_stream_first``
     - channel 0 and a missing frame, stop 0
     - stream tag error, reads of 2000 cycles
     - 3 or 4
   * - ``tie_*_tag_stream_late``
     - the same
     - channel error, stream 6000 cycles late
     - 3 or 4
   * - ``tie_*_short_stream_first``
     - channel 1 and TLAST on vector 7, stop 8
     - stream short error, reads of 2000 cycles
     - 3 or 4
   * - ``tie_*_short_stream_late``
     - the same
     - channel error, stream 6000 cycles late
     - 3 or 4
   * - ``tie_*_abort_first``
     - channel 1 and an abort with vectors 0 to 7 out, stop 8
     - abort, while admission waits for channel 1
     - 3 or 4
   * - ``tie_*_abort_late``
     - channel 1 and an abort with vector 0 still searching (one vector a
       channel, cap 1000), stop 1
     - channel error
     - 3 or 4

In the ``abort_first`` cases every admitted vector has left before the
abort, so the whole job is compared. In the ``abort_late`` cases the abort
ends the search of vector 0 early, so its LLRs and the record's ``nodes``
field are not compared, while the code, fault and ``emitted`` are.

Testing the testbench
---------------------

The models were tested against ``kur_tb_stub_top``, a stand-in block with
the ports of ``kur_top``. It holds 16 scratch registers with 0 to 3 wait
states, copies memory words over AXI in bursts of up to four beats on four
read IDs when its control register is written, and loops every ingress beat
back as two egress beats. Once its loop select register (0x05C) is set, it
loops every a priori beat back as one egress beat instead, after an extra
beat that carries the marker tag when the beat has a start marker, and holds
the ingress TREADY low. ``make_selftest_cases.py`` writes cases whose
expected files follow from that behavior alone. Run it all with:

.. code-block:: sh

   python3 dv/tb/run_selftest.py

It builds ``kur_tb`` around the stand-in in Verilator and runs seven good
cases, each also from three random initial states. Two of them drive the a
priori port: one opens it only after an ingress frame has passed, with
``check_prior 0`` before and the exact count after, and one resets in the
middle of an a priori frame and offers the next frame from the first cycle
after reset. Fourteen cases must fail (a wrong data byte, a wrong memory
bit, the watchdog, a missing beat, a rate limit, a bad command, a frame
closed with the wrong code or too early, a sweep whose frames all hold data
beats, a wrong a priori byte, a wrong a
priori beat count, an a priori line of the wrong width, a first-cycle a
priori start with a gap before its beat and a first-cycle beat that is never
taken), and thirteen planted
protocol faults must be caught (payload changed under a stall, a write burst
across 4 KB, ``pready`` in reset, a misplaced WLAST, egress TVALID in reset,
AR, AW and W changed before their ready, ``irq_o`` in reset, an assertion of
the block, the a priori TREADY in reset and in the first cycle after it,
and the a priori TREADY high up to the edge that ends the reset). One more
run refuses the stand-in's APB wait states. Each failing run
must end with a non-zero exit code and the error of the checker that should
catch it. The run takes about 30 s.

Rate runs
---------

Three long cases measure the rate targets of the requirements at full size.
Each runs one job of 16,384 vectors on 32 antennas with a new channel every
96 vectors, no ingress gaps and no egress backpressure. Every egress beat is
still compared with the model, so the LLRs and antenna samples of a rate run
are bit-exact as well. The cases are marked long, so ``make cases`` leaves
them out. Write them and run each one with the testbench built as in
`Running a case`_:

.. code-block:: sh

   python3 dv/model/gen_case.py dv/tests/cases/rate_ul_8x64.yaml \
       dv/tests/cases/rate_ul_4x64.yaml dv/tests/cases/rate_dl_8.yaml \
       --out build/cases
   build/tb/obj/kur_tb +case=build/cases/rate_ul_8x64
   build/tb/obj/kur_tb +case=build/cases/rate_ul_4x64
   build/tb/obj/kur_tb +case=build/cases/rate_dl_8

Writing the three cases takes one to two minutes, and each run takes under
a minute in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Case
     - Job
     - Limit (cycles a vector)
   * - ``rate_ul_8x64``
     - uplink, 8 layers of 64-QAM, T = 8, base budget 48, credit limit 16,
       SNR 12 dB
     - 4.4
   * - ``rate_ul_4x64``
     - uplink, 4 layers of 64-QAM, T = 8, base budget 24, credit limit 8,
       SNR 8 dB
     - 2.2
   * - ``rate_dl_8``
     - downlink, 8 layers, condition number 10
     - 4.4

The uplink SNRs are chosen so that most vectors reach their cap. The case
notes, printed at the start of the run, give the model's count of vectors
that reach their cap, the range and mean of the caps and the mean nodes a
vector. Caps depend only on the data, so the script's read of the job's
nodes-used register checks the engines' node count against the model.

The ``rate`` line at the end of the run gives the cycles from the first
ingress beat accepted to the last egress beat, the same divided by the vector
count, and the limit. A figure above the limit fails the check.

Measured results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 12 36

   * - Case
     - Cycles
     - Cycles a vector
     - Limit
     - Vectors at their cap (case notes)
   * - ``rate_ul_8x64``
     - 68,074
     - 4.155
     - 4.4
     - 13,178 of 16,384 (80.4%)
   * - ``rate_ul_4x64``
     - 35,354
     - 2.158
     - 2.2
     - 11,615 of 16,384 (70.9%)
   * - ``rate_dl_8``
     - 65,945
     - 4.025
     - 4.4
     - none (downlink)

In uplink the tuple-search engines set the rate. A vector costs one step for
its start plus one step per node, and the twelve engines take twelve steps a
cycle, which gives 4.083 and 2.083 cycles a vector at the mean node counts of
these runs (48.0 and 24.0). The rest of each run is the first channel's
fetch and factorization before the first vector is admitted, the fill of the
MAC array and the solver, and the drain of the last searches. In downlink the
egress port sets the rate, because 32 antenna samples fill four 256-bit
beats, and the MAC array and the solver take the same four cycles a vector.

Slot hold
~~~~~~~~~

``kur_slot_hold_mon`` sits beside ``kur_top`` in the testbench and watches
two ports only: the dispatcher's hand-off (``start_valid_o``,
``start_ready_i`` and the ``seq`` and ``slot`` fields of ``start_o``) and the
reorder buffer's release (``release_o`` and ``release_slot_o`` of
``kur_rob``). A vector holds its slot from the cycle of its hand-off to the
cycle in which the slot is read for the egress. At the end of every run the
monitor prints the number of hand-offs and releases, the longest hold, the
vector that had it and the cycle of its release. It also asserts that each
hand-off goes into a free slot equal to the vector index modulo 128 and that
only held slots are released.

:doc:`design_review` bounds the hold at 0.8 x 128 vector periods, about
450 cycles at 8 layers and 225 at 4 layers. The check takes the vector
period as the rate limit of the run, so the bound is 0.8 x 128 x 4.4 =
450.56 cycles for ``rate_ul_8x64`` and 0.8 x 128 x 2.2 = 225.28 cycles for
``rate_ul_4x64``. A hold is a whole number of cycles, so 451 and 226 cycles
are the first to fail. The case generator writes the bound into the case's
``config.txt``.

Each rate case runs once with ``+slot_hold_check``, which makes the bound a
check, and the runner judges two entries from that run. The rate entry
(``top_rate_ul_8x64``, ``top_rate_ul_4x64``) passes if every check passed
or if the slot-hold check, which the testbench makes after every other
check, is the only one that failed, so a long hold never masks the rate and
bit-exact checks. The slot-hold entry (``top_slot_hold_ul_8x64``,
``top_slot_hold_ul_4x64``) passes only if the bound was kept. Downlink vectors bypass the reorder buffer, so ``rate_dl_8`` hands off
no vector and its run only reports that no slot was held.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 16 26

   * - Case
     - Longest hold (cycles)
     - Vector
     - Bound (cycles)
     - Result (``make test``)
   * - ``rate_ul_8x64``
     - 461
     - 13,130
     - 450.56
     - ``top_slot_hold_ul_8x64`` fails, listed in
       ``dv/tests/known_failures.list``
   * - ``rate_ul_4x64``
     - 217
     - 762
     - 225.28
     - ``top_slot_hold_ul_4x64`` passes
   * - ``rate_dl_8``
     - none
     - 
     - 
     - no hand-off (downlink)

A priori rate runs
~~~~~~~~~~~~~~~~~~

The two uplink rate runs are repeated with the a priori flag set, once in
extrinsic and once in posterior output. The jobs, SNRs, budgets and credit
limits are those of ``rate_ul_8x64`` and ``rate_ul_4x64``, and the limits
are the same 4.4 and 2.2 cycles a vector. The a priori LLRs are Gaussian at
an a priori information of 0.5, and the a priori source sends with no idle
cycle from the moment the stream starts, so TREADY alone paces it. The case
notes give the model's count of vectors at their cap, and each run reports
its longest slot hold against the bound of `Slot hold`_.

.. code-block:: sh

   python3 dv/model/gen_case.py dv/tests/cases/prior_rate_*.yaml --out build/cases
   build/tb/obj/kur_tb +case=build/cases/prior_rate_ul_8x64_extrinsic +slot_hold_check

The figures below come from the ``top_prior_rate_*`` and
``top_prior_slot_hold_*`` entries of ``make test``, run through
``dv/run_tests.py --jobs 2`` after ``make tb cases``. Every run was
bit-exact.

.. list-table::
   :header-rows: 1
   :widths: 30 12 14 8 18 18

   * - Case
     - Cycles
     - Cycles a vector
     - Limit
     - Vectors at their cap (case notes)
     - Longest slot hold (cycles, bound)
   * - ``prior_rate_ul_8x64_extrinsic``
     - 67,651
     - 4.129
     - 4.4
     - 16,383 of 16,384 (100.0%)
     - 326 (450.56)
   * - ``prior_rate_ul_8x64_posterior``
     - 67,701
     - 4.132
     - 4.4
     - 16,003 of 16,384 (97.7%)
     - 400 (450.56)
   * - ``prior_rate_ul_4x64_extrinsic``
     - 34,611
     - 2.112
     - 2.2
     - 16,381 of 16,384 (100.0%)
     - 176 (225.28)
   * - ``prior_rate_ul_4x64_posterior``
     - 34,678
     - 2.117
     - 2.2
     - 16,041 of 16,384 (97.9%)
     - 193 (225.28)

More vectors reach their cap than in the plain runs (80.4 and 70.9
percent), which was not analyzed. The mean node count equals the budget in
both, and the rates lie within 0.02 cycles a vector of the plain runs'
(4.139 and 2.132).

Accuracy runs
-------------

The requirements' accuracy figures apply to T = 16 with no cap: at least 99
percent of LLRs within 2 LSB of exhaustive floating-point max-log LLRs
under the same scale and clip, and hard decisions equal to floating-point ML
on at least 99.9 percent of vectors. Five cases measure them on the block's
egress. Each is an ordinary case, so the testbench compares every egress
beat, completion record and counter with the model while it runs.

.. list-table::
   :header-rows: 1
   :widths: 26 34 20 20

   * - Case
     - Layers and SNR
     - Jobs
     - In the regression
   * - ``accuracy_16qam_3db``
     - 4 layers of 16-QAM, 3 dB
     - 50 of 200 vectors
     - 15 jobs, 3,000 vectors
   * - ``accuracy_16qam_8db``
     - 4 layers of 16-QAM, 8 dB
     - 10 of 1,000 vectors
     - 3 jobs, 3,000 vectors
   * - ``accuracy_64qam_8db``
     - 3 layers of 64-QAM, 8 dB
     - 40 of 250 vectors
     - 12 jobs, 3,000 vectors
   * - ``accuracy_64qam_14db``
     - 3 layers of 64-QAM, 14 dB
     - 5 of 2,000 vectors
     - 3 jobs, 6,000 vectors
   * - ``accuracy_mixed_20db``
     - QPSK, 256-QAM, QPSK and 256-QAM, 20 dB
     - 5 of 2,000 vectors
     - 4 jobs, 8,000 vectors

Every case has 10,000 vectors on 8 antennas, a new random complex Gaussian
channel every 8 vectors, N0 = 400, rho = N0 as in uplink operation, an LLR
scale of 8 per nat and a clip of 127 (about 16 nats), T = 16, a base budget
of 65535 and no credit. The SNR is the mean received energy of one layer at
one antenna over N0. At the lower SNR of each modulation most float LLRs lie
inside the clip.

``dv/model/accuracy.py`` runs a case with ``+egress_log`` and then checks
the beats that the testbench accepted. It reads the descriptors and channel
matrices from ``memory.txt`` and the received samples from ``ingress.txt``,
and compares:

- every egress LLR with the floating-point max-log LLR of the metric
  ``||y - H D x||^2``, scaled to LLR LSBs and clipped but not rounded. The
  reference is the script's own: a QR decomposition of ``H D``, every
  symbol combination of all layers but one, and the remaining layer solved
  per dimension. The regularization does not enter it, because the
  engine's correction removes it from the metric;
- the hard decisions with floating-point ML. The egress gives the
  hypothesis bit as the sign of every non-zero LLR, and the model's
  fixed-point exhaustive ML gives it on every bit. Both must reach 99.9
  percent of vectors;
- every vector with the fixed-point exhaustive search over the model's
  context and ``z``: the egress signs must equal its hypothesis, and the
  LLR bytes must equal its clipped max-log bytes (the invariants of
  :doc:`detection`);
- the nodes field of each completion record, which must be below 65535.
  A vector that reached its cap would have used 65535 nodes, so no vector
  of the job did. The testbench compares the records with the model in
  the same run.

Before it counts, the script compares its two exhaustive searches with the
model's own (``search.exhaustive_record`` and ``floatref``) on the first
three channels. It fails when the simulation fails, when a figure is
missed, or when the stimulus, the egress log or the records do not read
back as expected, and it ends with ``N passed, N failed``. Run a case
after ``make tb cases``:

.. code-block:: sh

   python3 dv/model/accuracy.py build/cases/accuracy_64qam_8db

``make test`` runs all five as ``top_accuracy_*`` on their first jobs (see
`Vector counts`_), and ``make accuracy-full`` runs them on all 10,000
vectors. Add ``--no-sim`` to check the egress log of an earlier run again,
which counts the simulation as not run.

Vector counts
~~~~~~~~~~~~~

A case definition gives all 10,000 vectors, and its ``regression_jobs`` key
cuts the case that ``make cases`` writes to its first jobs, so that
``make test`` and CI run only those. ``make accuracy-full`` writes the whole
cases into ``build/cases_full`` with ``gen_case.py --full`` and runs the
thirteen accuracy entries of ``dv/tests/accuracy_full.list`` on them, under
the names they have in the regression and with their logs in
``build/accuracy_full``. The first jobs of a whole case equal those of the
cut case in stimulus and expected egress, so the regression measures each
figure on a prefix of the full run.

Both scripts check each figure twice: the share itself and a
one-sided upper Clopper-Pearson bound at 95 percent confidence on the share
of vectors that miss it. The trials of the bound are vectors. A vector
misses the LLR figure when any of its LLRs lies more than 2 LSB from
floating-point max-log, and the hard-decision figure when its egress signs
or its fixed-point hypothesis differ from floating-point ML (MAP in the a
priori mode). The share of LLRs that miss is at most the share of vectors
that do, so a bound of 1 percent on vectors shows the LLR figure. With no
vector that misses, the LLR figure needs 299 vectors and the hard-decision
figure (0.1 percent) needs 2,995. With one or two differing vectors the
hard-decision figure needs 4,745 or 6,296.

Each case of the regression holds the fewest whole jobs at which the bound
shows every figure that the case checks, counting the differing vectors that
the full case has among those jobs. At 64-QAM and 14 dB the one vector that
differs from floating-point ML is vector 3,496 (job 1, vector 1,496), so the
case needs three jobs of 2,000. At mixed QPSK and 256-QAM both differing
vectors lie in the first job (vectors 425 and 550), so the case needs four.
The differing vectors of the other three cases lie past their cuts of 3,000
vectors: vectors 4,154 and 5,390 at 16-QAM and 3 dB, vector 3,746 at 16-QAM
and 8 dB, and vectors 3,707, 5,000 and 7,592 at 64-QAM and 8 dB. The a
priori cases are listed in `A priori accuracy runs`_.

``make accuracy-full JOBS=3`` passed all thirteen runs and gave the figures
of the two results tables below (`Accuracy results`_ and `A priori accuracy
runs`_). It took 663 s on a machine shared with other work, 58 s of them to
write the whole cases. Simulation and checks took 1,739 s of processor time,
against 397 s for the thirteen cut runs in ``make test``.

Note that the vectors of a channel share its matrix, so they are not fully
independent trials, and the bound does not allow for that. Note also that a
change that moves a differing vector into a cut case, or adds one, fails the
regression until ``regression_jobs`` of that case grows, even where the
whole case would still meet the figure.

Differences from floating-point ML
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every vector whose fixed-point hypothesis differs from floating-point
ML, the script prints both symbol vectors, the differing bits with their
egress LLRs and a cause. The difference is a tie when the floating-point
metrics of the two hypotheses are within one LSB of the fixed-point metric
(``2^(2e - 16)`` squared sample LSBs at block exponent e). Otherwise it is
a precision loss. The script then evaluates the metric gap between the
two hypotheses with exact floating-point R, ``z`` and regularization
weights in the model's units, and again with one of the model's values in
place of the exact one: R (with ``z`` solved from it), ``1/r_ii`` (its
relative error), the rest of the error in ``z``, the regularization
correction, and the rounding of each cost. The value that moves the gap
furthest towards the fixed-point choice is the cause. A vector whose
channel saturates R, ``z`` or the Gram matrix is put down to the block
exponent instead.

Accuracy results
~~~~~~~~~~~~~~~~

Measured with ``make accuracy-full JOBS=3`` on the whole cases. Every run
passed its testbench checks, so the egress was bit-exact with the model, and
every job's node count stayed below 65535 (the largest was 37,667 at 16-QAM
and 3 dB).

.. list-table::
   :header-rows: 1
   :widths: 18 18 12 18 10 12 12

   * - Case
     - LLRs within 2 LSB (largest error)
     - Float LLRs inside the clip
     - Hard decisions equal to float ML
     - Nodes a vector
     - Cycles
     - Processor time
   * - ``accuracy_16qam_3db``
     - 100.000% (0.51)
     - 85.4%
     - 9,998 (99.98%)
     - 163.6
     - 734,619
     - 239 s
   * - ``accuracy_16qam_8db``
     - 100.000% (0.52)
     - 35.2%
     - 9,999 (99.99%)
     - 18.0
     - 156,719
     - 55 s
   * - ``accuracy_64qam_8db``
     - 100.000% (0.53)
     - 73.9%
     - 9,997 (99.97%)
     - 86.1
     - 396,562
     - 125 s
   * - ``accuracy_64qam_14db``
     - 100.000% (0.61)
     - 28.5%
     - 9,999 (99.99%)
     - 10.1
     - 114,019
     - 43 s
   * - ``accuracy_mixed_20db``
     - 100.000% (1.58)
     - 17.2%
     - 9,998 (99.98%)
     - 5.1
     - 129,987
     - 53 s

The hard decisions in the table are the fixed-point hypotheses. The egress
agrees with them on every vector: its LLR bytes equal the fixed-point
exhaustive clipped max-log, and the sign of every non-zero LLR equals
floating-point ML on all 50,000 vectors. In each of the nine vectors that
differ, the differing bits leave the egress as LLR 0.

None of the nine is a tie, and all are precision losses in R. The
floating-point metrics of the two hypotheses differ by 1.6 to 91 LSB of the
fixed-point metric, which is below 0.1 LSB of the LLR, and the model's R in
place of the exact one moves the gap by 8 to 219 LSB the other way. The
table gives the shifts of the gap in LSB of the fixed-point metric, a
negative shift being one towards the fixed-point hypothesis. No difference
was traced to ``z``, ``1/r_ii``, the regularization correction, the block
exponent or the rounding of the costs. Which entries of R move each gap was
not analyzed.

.. list-table::
   :header-rows: 1
   :widths: 24 18 10 12 12 12 12

   * - Case
     - Vector (job, index)
     - Differing bits
     - Float metric gap
     - Shift by R
     - Shift by ``1/r_ii``
     - Shift by ``z``
   * - ``accuracy_16qam_3db``
     - 4,154 (20, 154)
     - 1
     - 5.8
     - -20.9
     - -1.6
     - +5.9
   * - ``accuracy_16qam_3db``
     - 5,390 (26, 190)
     - 1
     - 32.7
     - -48.9
     - -12.9
     - +23.6
   * - ``accuracy_16qam_8db``
     - 3,746 (3, 746)
     - 4
     - 40.4
     - -60.8
     - -2.9
     - +13.2
   * - ``accuracy_64qam_8db``
     - 3,707 (14, 207)
     - 2
     - 90.7
     - -175.8
     - -9.9
     - +79.4
   * - ``accuracy_64qam_8db``
     - 5,000 (20, 0)
     - 2
     - 74.3
     - -219.3
     - +11.2
     - +86.8
   * - ``accuracy_64qam_8db``
     - 7,592 (30, 92)
     - 2
     - 81.7
     - -195.4
     - +25.4
     - +84.5
   * - ``accuracy_64qam_14db``
     - 3,496 (1, 1,496)
     - 1
     - 16.9
     - -121.9
     - -10.1
     - +62.0
   * - ``accuracy_mixed_20db``
     - 425 (0, 425)
     - 3
     - 5.0
     - -8.4
     - -0.2
     - -0.8
   * - ``accuracy_mixed_20db``
     - 550 (0, 550)
     - 1
     - 1.6
     - -11.2
     - +0.1
     - +7.3

Processor time is that of the whole run, simulation and check together, as
``dv/run_tests.py`` reports it. The runs shared three jobs, and each took
about its processor time. ``gen_case.py`` searches every vector with the
model, and in the same make run it wrote the whole ``accuracy_16qam_3db``
in 17 s and ``accuracy_64qam_8db`` in 11 s. ``gen_case.py --jobs N`` writes
case folders side by side.

At 16-QAM and 3 dB the simulation takes most of the time (230 of the
239 s), and the block needs about 73 cycles a vector, where the engines'
node rate alone would give 13.6. No rate is specified for searches without
a cap, and the difference was not analyzed.

Largest LLR error at mixed QPSK and 256-QAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/accuracy_trace.py`` follows the model's LLRs from floating point
to the block one fixed-point step at a time. For every vector with an LLR
more than 2 LSB from floating-point max-log, and every 200th vector, it
evaluates exhaustive max-log with exact R, ``z`` and regularization weights
in the model's tree order and units, then puts in the model's R, ``z``,
``V[l] = Rd (Rd - E)``, the floor of each cost, the context's LLR scale, and
finally the rounding and clips. The last step must reproduce the model's
LLR bytes, which the testbench shows equal to the egress, or the script
stops. Run it on the whole case, which ``make accuracy-full`` writes:

.. code-block:: sh

   python3 dv/model/accuracy_trace.py build/cases_full/accuracy_mixed_20db
   python3 dv/model/accuracy_trace.py build/cases_full/accuracy_mixed_20db --weight-q2-16

With the weight in Q2.24, the rule of the specification, the trace finds
100.000 percent of LLRs within 2 LSB and a largest error of 1.58 LSB over
all 10,000 vectors, as the egress of the accuracy run does. It takes about
a minute.

``--weight-q2-16`` rounds the regularization weights to Q2.16 instead. The
trace then finds 99.823 percent of LLRs within 2 LSB and a largest error of
5.28 LSB, and it takes about five minutes because it traces 305 vectors.
Every LLR beyond 2 LSB belongs to a 256-QAM layer, mostly to the two least
significant bits of a dimension (bits 2 and 3), and none has the wrong
sign. On those LLRs the weight step moves the value by 2.14 LSB on average
and by up to 4.52 LSB, while R and ``z`` move it by 0.19 and 0.17 LSB, the
cost floors by 0.04 LSB, the scale by 0.002 LSB and the final rounding by
0.27 LSB. A 256-QAM layer's weight is ``rho / 170`` in normalized units, so
its Q2.16 rounding error is large relative to the weight, and the correction
multiplies it by ``xmax^2 - x^2`` of up to 224. A weight in Q2.16 would
therefore put LLRs beyond 2 LSB, and the Q2.24 weight keeps them within.

A priori accuracy runs
~~~~~~~~~~~~~~~~~~~~~~

The accuracy figures of the a priori mode apply to T = 16 with no cap and a
priori LLRs from the consistent Gaussian model at an a priori information of
0.5: at least 99 percent of extrinsic LLRs within 2 LSB of floating-point
max-log MAP, posterior hard decisions equal to floating-point MAP on at least
99.9 percent of vectors, and every vector's egress equal to the fixed-point
exhaustive MAP. Eight cases measure them on the block's egress, one for each
point and output mode. The two cases of a point share their seed, so they
carry the same channels, samples and a priori LLRs.

.. list-table::
   :header-rows: 1
   :widths: 30 22 16 16 16

   * - Cases (``_extrinsic`` and ``_posterior``)
     - Layers and SNR
     - Jobs
     - Extrinsic in the regression
     - Posterior in the regression
   * - ``prior_accuracy_16qam_3db_*``
     - 4 layers of 16-QAM, 3 dB
     - 80 of 125 vectors
     - 3 jobs, 375 vectors
     - 24 jobs, 3,000 vectors
   * - ``prior_accuracy_16qam_8db_*``
     - 4 layers of 16-QAM, 8 dB
     - 10 of 1,000 vectors
     - 1 job, 1,000 vectors
     - 3 jobs, 3,000 vectors
   * - ``prior_accuracy_64qam_8db_*``
     - 3 layers of 64-QAM, 8 dB
     - 40 of 250 vectors
     - 2 jobs, 500 vectors
     - 12 jobs, 3,000 vectors
   * - ``prior_accuracy_64qam_14db_*``
     - 3 layers of 64-QAM, 14 dB
     - 5 of 2,000 vectors
     - 1 job, 2,000 vectors
     - 2 jobs, 4,000 vectors

The regression's cases are cut as in `Vector counts`_. An extrinsic case
checks only the LLR figure, which 299 vectors show, and a posterior case the
hard-decision figure, which 2,995 show. The two vectors of the full cases
that differ from floating-point MAP (vectors 5,609 and 8,239 at 64-QAM and
8 dB) lie outside the posterior case's cut of 3,000 vectors.

The channels, N0, rho, LLR scale, clip and budget are those of `Accuracy
runs`_. The a priori LLR of each bit is drawn from the bit sent,
``L_A = (sigma_A^2 / 2) x + sigma_A n`` in nats with x = +1 for a 0 and n
standard normal, sigma_A set by J(sigma_A) = 0.5, then scaled by the LLR
scale, rounded and clamped to -127 to 127. The extrinsic jobs use more
nodes than the posterior ones, because of the widening, so the jobs are
sized for the extrinsic case.

``dv/model/prior_accuracy.py`` runs a case with ``+egress_log`` and then
checks the accepted beats against the stimulus of ``memory.txt``,
``ingress.txt`` and ``prior.txt``:

- every egress LLR with the floating-point max-log MAP LLR of the cost
  ``||y - H D x||^2 + (N0 / llr_scale) * sum of |L_A|`` over the bits that
  disagree with their a priori LLR, scaled to LLR LSBs, less the a priori
  LLR in extrinsic output, and clipped but not rounded. The script finds
  it with its own search, built like that of ``accuracy.py``. The
  figure is a check for extrinsic output and printed for posterior output;
- in posterior output, the hard decisions with floating-point MAP: the sign
  of every non-zero egress LLR, and the fixed-point exhaustive MAP
  hypothesis on every bit, must both match on 99.9 percent of vectors;
- every vector with the fixed-point exhaustive MAP over the model's context
  and ``z``, with the script's own penalties, weight and widening: the
  egress bytes must equal its LLRs. A bit whose counter lies at the clip
  distance ``C'`` may also go out as ``sigma * clip``, the other form that
  :doc:`detection` allows, and the script counts such bits;
- the nodes field of each completion record, which must be below 65535.

Before it counts, the script compares its float search with
``floatref.ExhaustiveMap``, its fixed-point search with the model's
``search.exhaustive_record`` and its weight with the model's ``prior_w`` on
the first three vectors. Run a case after ``make tb cases``:

.. code-block:: sh

   python3 dv/model/prior_accuracy.py build/cases/prior_accuracy_64qam_8db_extrinsic

``python3 dv/model/prior_accuracy.py --model`` runs the model alone at the
four points in both modes against the same references, as
``make model-selftest`` does.

Measured with ``make accuracy-full JOBS=3`` on the whole cases, in the run
of `Accuracy results`_. Every run passed its testbench checks, so the egress
was bit-exact with the model, and every job's node count stayed below 65535
(the largest was 37,069). The egress equals the fixed-point exhaustive MAP
on all 80,000 vectors, and no bit needed the second form of a counter at
``C'``.

.. list-table::
   :header-rows: 1
   :widths: 24 22 14 16 12 12

   * - Case
     - LLRs within 2 LSB (largest error)
     - Float LLRs inside the clip
     - Hard decisions equal to float MAP (posterior)
     - Nodes a vector
     - Processor time
   * - ``prior_accuracy_16qam_3db_extrinsic``
     - 100.000% (0.51)
     - 80.2%
     - 
     - 221.4
     - 362 s
   * - ``prior_accuracy_16qam_3db_posterior``
     - 100.000% (0.51)
     - 76.4%
     - 10,000 (100%)
     - 136.2
     - 251 s
   * - ``prior_accuracy_16qam_8db_extrinsic``
     - 100.000% (0.52)
     - 30.9%
     - 
     - 28.4
     - 76 s
   * - ``prior_accuracy_16qam_8db_posterior``
     - 100.000% (0.52)
     - 23.7%
     - 10,000 (100%)
     - 17.9
     - 65 s
   * - ``prior_accuracy_64qam_8db_extrinsic``
     - 100.000% (0.53)
     - 68.3%
     - 
     - 124.3
     - 201 s
   * - ``prior_accuracy_64qam_8db_posterior``
     - 100.000% (0.53)
     - 65.2%
     - 9,998 (99.98%)
     - 82.9
     - 151 s
   * - ``prior_accuracy_64qam_14db_extrinsic``
     - 100.000% (0.59)
     - 26.6%
     - 
     - 16.4
     - 64 s
   * - ``prior_accuracy_64qam_14db_posterior``
     - 100.000% (0.59)
     - 20.7%
     - 10,000 (100%)
     - 11.1
     - 59 s

The within-2-LSB figure of a posterior case is printed and not checked,
because the requirement applies to extrinsic LLRs. The hard decisions in the
table are the fixed-point MAP hypotheses; the signs of the non-zero
posterior LLRs on the egress equal floating-point MAP on all 40,000
vectors. Two vectors of the 64-QAM 8 dB cases differ, vector 5,609 (job 22,
vector 109) and vector 8,239 (job 32, vector 239). Each has a
floating-point posterior LLR of -0.004 on its one differing bit, which the
egress gives as 0 in posterior output, and a single minimal fixed-point
leaf. ``prior_accuracy.py`` gives no cause for an a priori vector, and the
cause of these two was not analyzed. Simulation takes most of the time:
343 of the 362 s of the 16-QAM 3 dB extrinsic case.

Regression
----------

``make test`` runs every entry of ``dv/tests/regression.list`` with
``dv/run_tests.py`` on ``JOBS`` jobs (default: every core). An entry is a
name, a time-out in seconds and a command run from the repository root. It
passes when the command exits with zero and its last ``N passed, N
failed`` line counts no failure. A time-out, a crash or a missing summary
line fails it. An entry named in ``dv/tests/known_failures.list`` that fails
is reported with its reason and does not fail the run, and one that passes
is reported so that it can be taken off the list.

Entries start in list order. The long entries that do not need the
testbench stand at the top of the list, then the long top-level runs (rate,
accuracy and the case with the result path stalled), and new entries go at
the end. The four engine bench entries build the same bench, and so do the
two Gram and Cholesky entries, so they stand apart in the list. The later
builds then find the first one's objects in the compiler cache, unless the
first build is still running. Entries that do not name ``build/tb/obj/`` or
``build/cases/`` start at once,
while ``make tb cases`` builds the testbench and writes the case folders
beside them. The others wait for that build and fail if it fails. Note that
the build's own jobs come on top of ``JOBS``.

The testbench binary ``build/tb/obj/kur_tb`` is built with coverage and the
cover points bound in (see `Coverage`_), and it is the only build of the
top-level testbench, so the regression's runs also give the coverage data.
Every run that starts it writes a database of its own,
``build/tests/coverage/<run>.dat``. The runner adds
``+verilator+coverage+file+`` with that name to an entry whose command
starts with the binary, and sets ``KUR_COVERAGE_FILE`` to it for every other
entry. ``dv/model/accuracy.py`` passes that variable on to the testbench,
and without it writes the database beside its egress log. A run started by
hand should name its own file too, because the binary otherwise writes
``coverage.dat`` in the working folder, and runs side by side would
overwrite it.

The database of a run that fails is deleted, and so is that of a run shared
with a known failure. When the regression ends, the runner writes
``build/tests/coverage/manifest.json`` with each run's entries, verdicts and
database, a hash of the regression list, and the source hashes that the
testbench build recorded when it started (``build/tb/sources.sha256``).
``make coverage`` checks the data against it. A tree whose binary lacks
those hashes, such as one built before coverage was added, builds the
testbench again.

A rate entry and its slot hold entry (the same command with
``+slot_hold_check``) share one run with the check on. The slot hold entry
is judged from the run as usual. The rate entry passes when the run passes
or when its only failed check is the slot hold, which the testbench checks
after every other check of the run. Both entries keep their own lines, logs
and known failures.

Each entry's line gives its wall-clock and processor time, and the run ends
with the totals. The log of each entry is in ``build/tests/``. To run some
entries on their own, add ``--only TEXT`` to the command that ``make test``
prints. Such a run replaces the coverage data, and ``make coverage`` refuses
them until a full ``make test`` has run.

The regression runs the model's self-test in its quick form
(``model_selftest``). Among its checks are the reciprocal square roots of
:doc:`preprocessing` against the error bounds stated there, on every
mantissa and pivot in the full form and on every 97th in the quick one. The
full form (``make model-selftest``) took 1,001 s
of a two-core CI run (``taskset -c 0,1``, with layouts running on the other
cores), so it runs outside CI with the other long model checks. It passed
40 of 40 checks in 522 s on two cores when it left the regression. Before it left the regression, ``make test
JOBS=2``, from an empty build folder and compiler cache on a machine that
other jobs kept busy (load average 14 to 27), took 1,161 s and 2,994 s of
processor time. Of that, 566 s went into building the testbench and writing
the cases, 543 s into the full self-test, 507 s into the
thirteen accuracy runs (264 s of it in the eight a priori ones) and 1,378 s
into the other 129 runs. Before the accuracy cases were cut to their first
jobs, a run through ``dv/run_tests.py --jobs 2`` after ``make tb cases``
took 3,593 s of processor time, 1,195 s of it in the eight a priori accuracy
runs. The generator writes the cut accuracy cases in 50 s on one process,
against 199 s for the whole ones.

CI runs ``.ci/run``. It starts ``make formal`` at a lower priority and
then runs ``make elab`` and ``make test``. The proof runs one solver at a
time and can be the longest single process, so it starts first and takes
the processor time that the regression leaves. The mutants start after the
regression, because ``make mutants`` finds the unit benches' objects of that
regression in the compiler cache (see `Mutants`_). Their tests wait on
builds and proofs at times, so ``make coverage``, with its unit bench
builds, and ``make lint`` run beside them at a lower priority. Each step
sizes its parallelism from ``nproc``. The regression and the mutants start
as many runs as there are cores and build each unit bench on one core, so
more processes than cores run only while the testbench and the cases are
prepared and while a step runs beside another. A step run beside another
writes its log to ``build/ci/``, and the script prints the log when the
step ends. Every step reports its wall-clock time and its processor time
(user and system, of the processes it waited for), every step runs even
when an earlier one fails, and any failure fails the run.

On two cores (``taskset -c 0,1``), on a clean clone with an empty HOME and
the machine otherwise quiet, ``.ci/run`` took 2,122 s at revision
``6935440``. The proof ran beside the regression, and the coverage and the
lint beside the mutants.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Wall time (s)
     - Processor time (s)
   * - ``make elab``
     - 2
     - 1
   * - ``make test``
     - 1,214
     - 2,195
   * - ``make formal``
     - 471
     - 232
   * - ``make mutants``
     - 906
     - 1,484
   * - ``make coverage``
     - 302
     - 256
   * - ``make lint``
     - 140
     - 61
   * - all steps
     - 2,122
     - 4,230

The same measurement took 2,422 s at ``647b6e7`` and 3,525 s at
``022d2c1`` (see the README's known issues).

Coverage
--------

The coverage run measures line and branch coverage of the RTL and the test
plan's cover points in Verilator. The top-level testbench is built once,
with ``--coverage-line --coverage-user`` and the cover point modules of
``dv/coverage/cov.f`` bound into the design, and the top-level data are the
databases of the last ``make test`` (see `Regression`_). The run adds the
unit benches listed in ``dv/coverage/units.list``, each built with coverage
and with the cover points of its own unit. It merges the databases with
``verilator_coverage`` and reports each RTL file. Run it from the repository
root after the regression:

.. code-block:: sh

   make test
   make coverage

Every passing regression run that starts the testbench counts, the long
rate, accuracy and stress runs included. ``make test`` names each script
that starts the testbench with its own ``--coverage-script`` option
(``dv/model/accuracy.py`` and ``dv/model/prior_accuracy.py``), so the runner
expects a database from the five accuracy runs and the eight a priori
accuracy runs as from a direct run of the binary. The coverage run of
release 1.0 left out the three rate cases, which add no point to the
figures. The runs from a random initial state (``+verilator+rand+reset+2``)
pass or fail as usual but are left out of the figures. Before their first
reset they evaluate logic on register values the design cannot reach, and in
this way they alone reach the two clamp arms of ``kur_tse_ctx.sv`` listed
below.

``make coverage`` does not run the regression. Without
``build/tests/coverage/manifest.json`` it stops at once with a message that
``make test`` must run first. The unit benches build on one job each, and
each run starts once no build is waiting, the longest first. In CI
``make coverage`` runs beside ``make mutants`` once the regression has
ended.

The run passes when all of these hold, and it ends with
``N passed, N failed`` over them:

- every unit bench build and run passes (a run named in
  ``dv/tests/known_failures.list`` that fails is reported and left out of the
  data, because only passing runs count);
- every regression run that starts the testbench has passed and left its
  database, or has failed only in known failures and is left out (the runs
  from a random initial state must pass and leave their database too);
- no run has left a database that the runner did not expect, because a
  missing database from such a run would go unnoticed (add its script with
  ``--coverage-script``);
- the regression ran every entry of the current ``dv/tests/regression.list``;
- the testbench has not been built again since the regression, and every
  file of ``rtl/kur_top.f``, ``dv/tb/tb.f`` and ``dv/coverage/cov.f`` (the
  lists included) still has the hash recorded when its build started;
- lines and branches of the RTL, summed over every file after exclusions,
  reach 90 percent each;
- every cover point has been hit at least once;
- the engine bench's counts of ``engine_widened_visit`` and ``engine_skip``
  agree with the engine model's over the same stimulus
  (``dv/coverage/engine_counts.py``), where only the events of aborted
  vectors, whose search the RTL ends at the abort, may be missing;
- every exclusion still matches its code;
- no unit bench source has changed since the build that ran it started.

The source checks are repeated once the unit benches have run, because the
data would otherwise mix two versions of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect
   * - ``--jobs N``
     - builds and runs the unit benches on N jobs (default 4)
   * - ``--regression DIR``
     - build folder of the regression whose data are taken (default
       ``build/tests``)
   * - ``--stamp FILE``
     - source hashes of the testbench build (default
       ``build/tb/sources.sha256``)
   * - ``--only TEXT``
     - takes only the top-level runs whose name contains TEXT, and no unit
       bench
   * - ``--no-units``
     - leaves out the unit benches
   * - ``--build DIR``
     - build folder (default ``build/coverage``)
   * - ``--build-only``
     - builds the unit benches and stops, for a later run to reuse

A unit bench build is reused while no source in its file lists has changed
since the build started. To report again on a merged database, run
``python3 dv/coverage/cov_report.py build/coverage/merged.dat``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Output (``build/coverage/``)
     - Contents
   * - ``merged.dat``
     - merged database of every passing run
   * - ``holes.txt``
     - missed lines and arms of each RTL file, by line number
   * - ``annotated/``
     - sources annotated by ``verilator_coverage``, with every point below
       one count marked
   * - ``data/``
     - the database of each unit bench run and a copy of each top-level
       run's database
   * - ``logs/``
     - the log of each unit bench run

What is counted
~~~~~~~~~~~~~~~

A line is a source line of a procedural statement. Continuous assignments
carry no coverage point in Verilator, so they are not counted. A branch is
an arm of an ``if`` (the implied ``else`` included), of a ``case`` or of a
``?:`` operator. Arms that are constant for the configuration are removed by
Verilator and are not counted either. Points are merged over every instance
and every parameterization of a module, so a line is covered when any
instance runs it.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one excluded region a line, as
``FILE "text" FIRST..LAST KIND reason``. The region runs from FIRST to LAST
lines after the line of FILE that contains the text (``-2..+0`` takes the
two lines above it as well), and a region of that line alone needs no
offsets. Every point whose line lies in the region is left out of both
figures. The text must occur on exactly one line of the file and some point
must lie in the region, or the exclusion fails, so an exclusion follows its
code when lines are added above it and fails when the code changes. There
are two kinds:

- ``unreachable``: the code cannot run by design, such as the default arm of
  a full case over an enum state, a clamp whose condition the design
  excludes, or the arm of an assertion's check logic that runs only when the
  assertion fails;
- ``unmeasured``: Verilator 5.052 cannot count the arm. An arm that ends in a
  ``return`` statement always reads zero, even when it is taken, so the arms
  of functions written that way are excluded. They are not claimed as
  covered.

The report prints the totals with and without exclusions.

Test plan cover points
~~~~~~~~~~~~~~~~~~~~~~

The cover points are ``cover property`` statements, so Verilator counts them
with ``--coverage-user`` and the report reads them from the database. Those
of the design are bound in by ``dv/coverage/kur_cov_bind_*.sv``, and those of
the bus-functional models (see `Cover points`_) count as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test plan item
     - Cover points
   * - uplink detection
     - ``ul_qpsk`` to ``ul_256qam``, ``ul_layers_1`` to ``ul_layers_8``,
       ``ul_antennas_*`` (8, 9 to 15, 16, 17 to 31, 32), ``ul_tuple_*`` (1,
       2 to 8, 9 to 15, 16), ``engine_cap_reached``,
       ``engine_search_complete``, ``ul_credit_off``, ``ul_credit_granted``
   * - corner cases
     - ``corner_qpsk_with_256qam``, ``corner_one_layer_tuple_1``,
       ``corner_publish_egress_stalled``, ``corner_uplink_pivot``,
       ``engine_cap_without_counters``, ``engine_record_held``
   * - waiting start
     - ``engine_start_waiting``
   * - downlink precoding
     - ``dl_layers_8``, ``dl_rho_zero``, ``dl_rho_nonzero``, ``dl_saturated``
   * - recovery
     - ``code_ok`` to ``code_aborted`` (one for each completion code),
       ``error_later_wins``
   * - abort
     - ``abort_in_flight``, ``abort_no_vector``, ``engine_path_aborted``,
       ``abort_after_commit``, ``abort_other_seq``, ``abort_no_job``
   * - reset
     - ``reset_in_traffic``, ``reset_idle``, ``access_after_reset``
   * - registers
     - ``apb_read_refused``, ``apb_write_refused``, ``w1c_meets_set``
   * - AXI traffic
     - ``axi_read_error``, ``axi_write_error``, ``dma_reads_full``
   * - a priori detection
     - ``engine_skip``, ``engine_widened_visit``,
       ``engine_prior_start_in_last_step``, ``output_extrinsic``,
       ``output_posterior``
   * - a priori aborts
     - ``engine_record_empty``
   * - a priori frame errors
     - ``code_prior_tag``, ``code_prior_short``, ``code_prior_long``
   * - a priori jobs stopped before their first vector
     - ``prior_older_frame_dropped``
   * - a priori stream timing
     - ``prior_fifo_full``

The cover points of the a priori mode count these events:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Counted in a cycle in which
   * - ``engine_skip``
     - an engine launches a step whose selected child has a full metric at
       or above the radius
   * - ``engine_widened_visit``
     - an engine visits a child whose full metric is below the radius and at
       or above the radius less the path's ``Wa``, with ``Wa`` non-zero, the
       radius finite and T below 16 (at T = 16 the counter term of the
       radius does not carry the whole ``Wa``, so the difference is not the
       plain radius)
   * - ``engine_record_empty``
     - an engine's path ends without a leaf
   * - ``engine_prior_start_in_last_step``
     - an a priori job's start is staged in an engine while the write-back
       stage holds the last step of the path that takes it at the next turn
   * - ``code_prior_tag`` to ``code_prior_long``
     - a completion record with code 9, 10 or 11 is written
   * - ``prior_older_frame_dropped``
     - the a priori unit, seeking its job's frame, takes and drops the start
       marker of a frame whose tag lies 1 to 127 below the job's
   * - ``prior_fifo_full``
     - the a priori unit holds 128 vectors taken and not yet popped
   * - ``output_extrinsic``, ``output_posterior``
     - a record of an a priori job leaves the soft-output unit for the
       reorder buffer in that output mode

The engine bench's case writer (``dv/unit/tse/gen_cases.py``) prints the
skipped children of its reference model, which runs every search to its
end, aborted ones included. It also writes, with each expected record, the
node count after every skip, and the bench requires each record's skips to
equal the model's skips at or below the node count the record reports,
because an aborted record is exact only given its node count. The bench
also prints the empty records that the model expects at the records it
compares. The counts of the RTL are those of
``engine_skip`` and ``engine_record_empty``, in the bench's database
(``build/coverage/data/unit_tse.dat``) and in the top-level runs'
databases. ``dv/coverage/engine_counts.py`` runs the case writer's model
with the coverage run's arguments from ``dv/coverage/units.list``, counts
the skips and the visits that only ``Wa`` admits in the searches behind the
written records, and compares them with the bench's database.

A cover point counts once in every cycle its condition holds, summed over
the instances. To read one count from a run's database, add up its lines:

.. code-block:: sh

   grep -a engine_start_waiting build/tests/coverage/<run>.dat | awk '{n += $NF} END {print n + 0}'

Identical channel columns, the rate runs and random initial state have no
cover point. The first is a property of the channel data and is checked by
``corner_identical_columns``. The rate runs are measured by their own
entries, and random initial state is a run option.

Results
~~~~~~~

In the two-core ``.ci/run`` at ``6935440`` (see `Regression`_),
``make coverage`` after ``make test`` passed 209 checks on the data of 120
top-level runs and the unit benches. It gave 99.6 percent of lines and
99.5 percent of branches after exclusions, 97.8 and 96.2 percent before,
and 80 of 80 cover points, the figures of the README, and took 302 s and
256 s of processor time with the unit benches built from scratch.

The figures below come from ``make coverage JOBS=3`` after ``make test JOBS=3``
on 8 shared cores (204 checks, all passing). They take the data of 110
top-level runs of the regression, the eight a priori accuracy runs
included, and of the 11 unit benches. The step took 74 s with the unit
benches already built, 9 s of it in the engine count check. With the unit
benches built from scratch and before that check was added, it took 105 s
and 235 s of processor time. The regression took 1,354 s on 3 jobs.

On two cores (``taskset -c 0,1``, ``JOBS=2``) with the compiler cache off,
the step took 194 s before the engine count check was added. The coverage
scripts and unit bench lists of the revision before the a priori cover
points took 224 s on the same data and cores, so the added cover points
cost no time that the machine's load does not hide.

The top-level build (``make tb``) took 691 s and 996 s of processor time on
2 jobs. Built with coverage, the testbench takes 1.5 to 1.6 times the
processor time of a build without it. This was measured by running both
builds side by side on ``rate_ul_8x64``, ``abort``, ``stress_egress_hold``
and the simulation of ``accuracy_16qam_8db`` (28 s against 18 s, 38 s
against 24 s, 34 s against 21 s and 55 s against 36 s).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Lines
     - Branches
   * - RTL after exclusions (84 points in 26 regions)
     - 3,604 of 3,620 (99.6%)
     - 1,397 of 1,406 (99.4%)
   * - RTL without exclusions
     - 3,609 of 3,693 (97.7%)
     - 1,430 of 1,490 (96.0%)
   * - cover points
     - 80 of 80 hit
     -

Every RTL file reaches 90 percent of its lines. Only ``kur_tse_ctx.sv`` stays
below 90 percent of its branches (15 of 17). The a priori unit
(``kur_prior.sv``) reaches 195 of 195 lines and 99 of 99 branches. These are
the points that no run reaches:

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Code
     - Missed
     - What would reach it
   * - ``kur_context.sv``, carry into the upper half of the channel offset
     - The carry needs a job whose channel offsets pass 2^32 bytes. No
       case has a stride and a channel count that large.
     - a context store unit bench case with a stride near 2^32
   * - ``kur_gram_chol.sv``, stop in the exponent and root phases
     - A factorization past the job's stop ends at its next step. The
       aborts and stream errors of the runs stop factorizations only in the
       entry and step phases, and which phase a case hits moves with the
       design's timing.
     - a Cholesky unit bench case that moves the stop below the channel in
       each phase
   * - ``kur_chol_step.sv``, saturated ``1/r_ii``
     - No pivot small enough to saturate the reciprocal passes the
       threshold in any run.
     - a Cholesky unit bench case with a pivot just above the threshold
   * - ``kur_gram_norm.sv``, scale exponent held at 127 or -128
     - The extreme descriptors of ``cov_llr_scale_extremes`` (N0 from 2^-8
       to 2^24, LLR scale from 2^-8 to 256) do not reach either bound.
     - a proof that the descriptor ranges cannot reach them, then an
       exclusion
   * - ``kur_tse_ctx.sv``, slicing scale clamped to 0 or to ``r_ll``
     - The corrected scale stays inside ``[0, r_ll]`` in every counted run.
       Only the runs from a random initial state leave it, before their
       first reset.
     - the same kind of proof from the preprocessing formats

In the engine bench of this run ``engine_widened_visit`` counted 484, as
the model did. ``engine_skip`` counted 18,660 against the model's 18,686, of
which 52 lie in aborted vectors. The 26 skips that the engine did not count
lie in six aborted vectors of three a priori abort cases, all after the node
count that each record reports. The engine stops at the abort, as
:doc:`detection` requires, and the model runs every search to its end. With
the skips counted up to each record's node count the two agree on every
record (18,660 against 18,660). The bench's 36 empty records equal the count of
``engine_record_empty``. Of the a priori cover
points, ``code_prior_tag`` (1 hit), ``code_prior_long`` (2),
``code_prior_short`` (4) and ``prior_older_frame_dropped`` (4 at the top
level, in ``top_prior_errors``, ``top_prior_abort_waiting`` and
``top_prior_stopped_before_first``) are the rarest.

Formal proofs
-------------

The harness ``dv/formal/kur_dispatch_fv.sv`` proves the dispatcher with its
ledger, result arbiter and reorder buffer at a reorder depth of 4, with 2
engines and a vector queue of 2. It drives the block through its ports. The
source offers vectors in index order, at most 2^23 in a job, so that no tag
wraps. Each engine claims any waiting vector whenever it likes and returns a
record of one or two beats with any gaps. Budgets and credit limits stay
below 16 and node counts below 32. A stand-in for the soft-output unit
writes each record into its slot with the vector index plus one as its row,
so that an unwritten row (zero) never looks like a vector.

The harness's job may be an a priori job or a plain one, held for the run.
The prior unit is not part of the proof. Its FIFO head is a free input under
assumptions that stand for the prior unit's interface. In an a priori job a
vector's a priori becomes whole at any time, and the source offers a vector
only once its a priori is whole. The head is valid only while a whole
vector has not been popped, it stays valid and unchanged until it is
popped, and its first three LLR bytes hold the index plus one of the vector
popped next. The other LLR bytes and ``a_max`` are free. In a plain job the
head is free in every cycle, so it may hold anything. The prior unit may
still show the last job's head in the cycle of the job start, which the
dispatcher ignores, so the unbounded proofs (``LAST_JOB_HEAD``) leave the
head free in that cycle too. The bounded tasks of ``make formal`` keep it
invalid there in an a priori job, because leaving it free made the safety
task about two thirds slower (386 s against 231 s, run side by side on the
loaded machine). Each of the other assumptions is an assertion of
``kur_prior`` (see `A priori head assumptions`_).

You run the proofs with:

.. code-block:: sh

   make formal

The target runs the three tasks below one after another with Bitwuzla as the
SMT solver. It fails when a task fails, ends undecided or runs into its limit
of 30 minutes, because the proof tool then exits with a non-zero code.

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 64

   * - Task
     - Mode
     - Depth
     - Checks
   * - ``safety``
     - bounded
     - 16
     - every property of the table below except the two bounds
   * - ``progress``
     - bounded
     - 16
     - with prompt engines and egress, and in an a priori job with every
       vector's a priori whole at once and the head shown two cycles after
       its vector is whole, a vector whose slot is free is handed off within
       6 cycles, and a written oldest slot starts leaving within 5
   * - ``reach``
     - cover
     - 13
     - three vectors out, hand-offs into reused slots with credit, the
       first reuse with two-beat records and two-beat vectors, and a pop at
       the first reuse in an a priori job

The safety task is bounded at 16 cycles. That depth covers one full wrap of
the four-entry buffer with the slowest records the harness's engines return,
and 5 cycles beyond it: with every record and every vector taking two beats
and no idle cycles, vector 4 is handed off into slot 0, which vector 0 has
left, in cycle 10 (the ``reach`` task covers this). Engines that idle
between claims or beats reach the same reuse later, possibly past the bound,
which the ``induction`` task below covers. The release's shorter result path
brings the reuse and egress covers of the reach task 2 cycles earlier than
the previous revision of the arbiter and reorder buffer (there the same
reuse was in cycle 12), so the depth of 16 now reaches 2 cycles further past
the first wrap. Each added cycle about doubles the time of the bounded run,
which accounts for most of its growth from about 7 to 48 minutes.

The progress task checks only the two bounds (the labels ``handoff_bound``
and ``release_bound``) and takes every other assertion of the harness as an
assumption. This is sound because the prompt environment only adds
assumptions to that of the safety task, which proves those assertions over
the same 16 cycles. The depth must therefore not exceed the safety task's.
In 16 cycles the prompt environment hands off 8 vectors, so every slot is
reused. The ``progress_induction`` task of ``make formal-induction`` proves
the same bounds from every reachable state (see `Progress from every
reachable state`_).

The release wait counts the cycles in which the oldest vector not yet out
has had its row written and no egress beat moves. The harness keeps, for
each slot, the index plus one of the vector whose row was written last, and
compares it with the oldest vector. The hand-off wait counts the cycles in
which a vector waits in the queue while fewer than 4 vectors hold a slot.

The reach task needs a depth of 13, because its last cover (the third
vector out) is first reached in cycle 12.

The proof script maps the memories of the block to flops before it gives
storage that is never reset a start value of zero. The harness fills only
the tag, slot and credit fields of the 512-bit reorder rows and the 205-bit
queue entries, so their other bits stay zero and drop out of the model. In
the model files of ``make formal`` the safety task shrinks from 1,214 flop
bits and 3,610 memory bits to 1,036 flop bits. As memories they kept their
full width and were not covered by the zero start value. The a priori part
of the harness adds 666 flop bits, 519 of them the copy of the last cycle's
head that the hold assumption compares with, so the safety task's model now
has 1,702 flop bits.

The times below were measured with ``make formal`` on an 8-core machine
that other jobs kept busy, not pinned to a core. Right before it, the same
three tasks ran on the harness and design files of the revision before the
a priori part was added. Each task's times are those its proof tool
reports.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Task
     - Wall time (s)
     - Processor time (s)
     - Without the a priori part, wall (s)
     - Without, processor (s)
   * - ``safety``
     - 204
     - 203
     - 176
     - 174
   * - ``progress``
     - 8
     - 8
     - 3
     - 3
   * - ``reach``
     - 6
     - 7
     - 5
     - 5
   * - all of ``make formal``
     - 219
     - 218
     - 187
     - 182

The a priori part therefore adds about 32 s of wall time, most of it in the
safety task. An earlier run with the a priori part, at a higher load, took
332 s (313 s of wall time and 276 s of processor time in the safety task).
Earlier runs without it took 390 s on one core (``taskset -c 3``), 247 s
and 241 s of it in the safety task, and 1,160 s of wall time and 523 s of
processor time on a core that other jobs shared (``taskset -c 7``).

The last run of ``make formal``, with the progress task's head two cycles
late and its record of written vectors, passed in 692 s of wall time and
292 s of processor time at a load average of 21 to 33 (safety 670 s and
275 s, progress 9 s and 8 s, reach 11 s and 9 s). The safety task of the
harness before these changes, run beside it, took 669 s and 274 s, and its
model has the same registers, inputs, assumptions and assertions.

With the release's harness, which checked every assertion again in the
progress task and kept the memories as arrays, the safety and progress tasks
of ``make formal`` took 47 to 49 minutes each on the same kind of loaded
machine, and the reach task 90 s.

The ``induction`` task proves the safety properties without a bound, by
k-induction at depth 3. It adds strengthening invariants, written as
assertions over the harness's state and the design's state under the
``INVARIANTS`` define. They relate the vector queue to the source, the grant
FIFO and the pool to the reference ledger's chain of grants, each slot's
stored cap or credit to the slot's state, the result arbiter's beats to the
engines, the egress buffer to the vectors released, and the source and the
slot store rows to the whole a priori vectors and the hand-offs. You run it
with:

.. code-block:: sh

   make formal-induction

The target then runs the ``progress_induction`` task (see `Progress from
every reachable state`_). The proof passes, with the a priori part of the
harness included. It took 437 s of wall time and 389 s of processor time on
the busy machine, not pinned to a core, and 441 s and 393 s in the last run,
with the head left free in the job's first cycle. Without
the a priori part and with the memories mapped to
flops it had taken 826 s and 696 s, and before the mapping 27 minutes on a
loaded machine (18 minutes of processor time), so the load of the machine
weighs more in these figures than the model. It stays out of ``make
formal``, because the bounded safety task checks the same assertions over 16
cycles in less processor time. The progress proof takes only 20 s, but it
stands on the invariants of the ``induction`` task, so it runs beside that
task and not in CI.

Solver trials for moving the proofs into CI gave the following results, all
on the loaded machine.

* Bounded safety at depth 16 with Yices, Boolector or ABC's ``bmc3``
  instead of Bitwuzla was slower at every depth reached (cycle 11 after
  64 s, cycle 10 after 32 s and cycle 12 after 104 s, against 56 s to
  cycle 13 with Bitwuzla).
* The induction task with Yices, on the model with the memories as arrays,
  had not finished after 18 minutes.
* ABC's ``pdr`` with the invariants did not converge in 6 minutes, and
  without them it had not converged in 40 minutes, nor in 23 minutes once
  the job-length limit was in the harness.
* Induction at depth 1 needs two more invariants (the egress buffer's count
  with a read in flight stays at most 2, and no counter passes the one
  behind it). With them the step had not finished with Yices after 15
  minutes.
* Before the harness kept the index of each slot's written vector, the
  progress bounds by k-induction at depth 8 failed (see `Progress from every
  reachable state`_).

Progress from every reachable state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``progress_induction`` task proves the two bounds by k-induction at
depth 8, in the prompt environment of the progress task. It takes every
other assertion of the harness, the invariants included, as an assumption.
This is sound because the ``induction`` task proves them for every reachable
state of the wider environment, and ``make formal-induction`` runs the two
tasks one after the other. Beside the bounds it proves one invariant of its
own (``written_tags``): the tag of each slot is zero before the slot's
first hand-off and at most the index plus one of its latest vector after
it, and a slot still held carries its own vector's tag exactly while the
reorder buffer marks it done.

The last run of ``make formal-induction`` passed and took 462 s of wall
time and 411 s of processor time on the shared machine (load average about
20): 441 s for the ``induction`` task and 20 s for ``progress_induction``.

The longest waits were found with copies of the harness whose bounds were
lowered, run in the same task. Both bounds set to 2 are proved, so neither
wait passes 1 cycle in any reachable state. A hand-off bound of 1 fails in
the base case in cycle 5: an a priori vector enters the queue as its a
priori becomes whole and waits one cycle for the head. A release bound of 1
fails the bounded ``progress`` task in cycle 9. The copies are not kept.
The bounds of 6 and 5 are therefore met with a wide margin, but only in the
prompt environment. No proof bounds a wait that slow engines or egress
backpressure cause.

An earlier harness counted the release wait with one flag per slot, set at
the write of the slot's row and cleared when the slot's vector left the
egress. k-induction at depth 8 failed on it with the release wait rising
from 0 to 5, from a state in which the flag of the oldest slot (slot 1,
vector 9) was set, but vector 9 had not been written,
its slot was not done and the egress buffer was empty, so there was nothing
to release. By reading the harness, no run from reset reaches that state.
The flag is set only by a write to the slot and is cleared as each vector
of the slot leaves, so a set flag at the oldest vector's slot always
follows that vector's own write. The induction found the flag unconstrained
because no invariant tied it to the reorder buffer. The flag could also
hide a write, which is a
separate weakness and cannot cause this failure, because a hidden write only
shortens the counted wait. A cover in the safety environment reached a
hidden write in cycle 14: vector 0 left the egress while vector 4 had
already written slot 0, so the flag of slot 0 was cleared under vector 4's
row. The same cover was not reached within 24 cycles of the progress
environment. The tag of the written vector removes both problems, and the
``written_tags`` invariant ties it to the reorder buffer.

A priori head assumptions
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness's assumptions on the a priori FIFO head are assertions at the
end of ``kur_prior``. They are placed in the module rather than in its
bench because two of them need the unit's own record of the vector at the
head and of the pops of the job, and because there they also run in every
top-level case, where the real dispatcher pops. The cycle of a job start is
left out of each, as it is in the unbounded proofs. They run in simulation
only, in ``unit_prior`` (both RAM builds) and in every top-level case, and
are not proved. They passed ``unit_prior`` and the 41 top-level a priori
entries of the regression (the 39 ``top_prior_*`` cases, rate, slot hold
and accuracy runs included, and the two ``sim4_*`` a priori cases), and
have not yet run in the whole regression. A probe assertion on a copy of ``kur_prior``
found the head of an earlier job still valid in the first cycle of an a
priori job twice in the unit bench, once after a job aborted after 20 pops,
so the bounded tasks' assumption for that cycle does not hold for the unit.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Assumption of the harness
     - Assertion of ``kur_prior``
   * - the head stays valid and unchanged until it is popped
     - "FIFO head changed before it was popped"
   * - in an a priori job the head is valid only while a whole vector of
       the job has not been popped
     - "head shown after N pops with N whole vectors"
   * - the head is the vector popped next (its index plus one in the
       harness's LLR bytes)
     - "head of vector N shown after N pops", with "differs from the vector
       written" for its bytes
   * - the whole count starts at zero, rises by at most one a cycle and
       never falls within the job
     - "FIFO not emptied at the job start", "whole vector count rose by
       more than one in a cycle", "whole vector count went down within a
       job"
   * - ``progress`` tasks only: the head shows two cycles after its vector
       is whole
     - "whole for two cycles and not at the head"

The other assumptions of the harness are not about the prior unit. The
source offers an a priori vector only once its a priori is whole, which the
stream unit's admission assertion checks in the block, and the progress
tasks take an a priori vector in every cycle.

Each new assertion was seen to fail on a copy of ``kur_prior`` with a
one-line fault, run in the unit bench (behavioural RAMs, seed 1) with the
simulator's error limit raised so that every failing assertion shows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Assertions that failed
   * - the head is not cleared at a pop
     - "head shown after", "head of vector N shown after", and the existing
       "popped as vector" and both "lost or duplicated"
   * - the head is not reloaded in the cycle of a pop
     - "whole for two cycles and not at the head" only
   * - the whole count steps by 2
     - "rose by more than one", "head of vector N shown after", "whole for
       two cycles", and the existing "pointers differ", "popped as vector",
       "more vectors than taken" and "lost or duplicated between the FIFO
       write and the pop"
   * - the head is reloaded whenever the read register holds a vector
     - "head of vector N shown after", "whole for two cycles", and the
       existing "changed before it was popped", "popped as vector" and both
       "lost or duplicated"

The progress tasks assumed before that the head shows in the cycle its
vector becomes whole, which ``kur_prior`` does not do. With the two cycles
it takes, a vector can wait for its head (the hand-off wait of 1 cycle
above), and the bounds still hold.

Storage that is never reset starts at zero in the proof (``setundef -init
-zero``): the queue and grant FIFO entries, the ledger's slot values, the
reorder rows and read register, the arbiter's beat registers and the
harness's own tables. The harness holds the block in reset in its first
cycle, so every control register starts from its reset value. No behaviour
depends on the zeros, because every one of these elements is read only after
a write in the same job: a FIFO entry after its push, a slot value after the
hand-off or credit write, a row after the write that marks the slot done,
and a beat register only under its valid flag. The cases of the four-state
simulator that start from unknown state (``sim4_x_start_*``) can show a
read before a write as an unknown value.

Every property of the proof also runs as a concurrent assertion in
simulation, either at the end of an RTL module or in the checker
``dv/tb/kur_dispatch_check.sv``, which ``dv/tb/tb.f`` binds into
``kur_dispatch``. Both therefore run in every top-level case of ``make test``,
in Verilator (``top_*``) and in the four-state simulator (``sim4_*``). The
RTL assertions also run in the dispatch unit bench (``unit_dispatch``).

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Property of the proof
     - Concurrent assertion
   * - at most one engine gets a vector, and only a ready one
     - ``kur_dispatch``: "vector handed to more than one engine", "hand-off
       to an engine that is not ready"
   * - vectors are handed off in index order
     - ``kur_dispatch``: "vectors out of order at hand-off";
       ``kur_dispatch_check``: "handed off as number"
   * - vector ``v`` goes to slot ``v mod depth``
     - ``kur_dispatch``: "slot is not the vector index modulo the depth"
   * - a hand-off goes into a released slot
     - ``kur_dispatch_check``: "hand-off into slot before its release";
       ``kur_dispatch``: "hand-off into an occupied slot"
   * - each cap equals the reference ledger's
     - ``kur_dispatch_check``: "reference ledger gives"
   * - no grant exceeds the credit limit
     - ``kur_ledger``: "grant above the credit limit"
   * - the oldest waiting record is served first
     - ``kur_result_arb``: "passed over for a younger one"
   * - a record's first beat carries cap minus nodes, at least zero
     - ``kur_dispatch_check``: "returns credit"
   * - no slot is written again before its release
     - ``kur_rob``: "slot written twice before its release";
       ``kur_dispatch_check``: "written while free or twice"
   * - every vector leaves once, in order, with its own row and ``last``
       on its last beat
     - ``kur_dispatch_check``: "released out of order or unwritten", "with
       none released or a wrong last", "differs from its row"
   * - in an a priori job a pop comes with every hand-off and only then,
       and only with a valid head, so the pops equal the hand-offs; a plain
       job never pops
     - ``kur_dispatch``: "a priori pop apart from an a priori hand-off", "a
       priori FIFO popped with no head", "a priori pops after"
   * - ``la`` and ``a_max`` of an a priori hand-off equal the FIFO head and
       belong to the vector handed off, and both are zero in a plain job
     - ``kur_dispatch``: "handed off without the FIFO head", "a priori LLRs
       handed off in a plain job"; ``kur_prior``: "popped as vector"
   * - a slot store write comes with every a priori hand-off and only then,
       at the vector's slot with the LLRs handed off
     - ``kur_dispatch``: "slot store write apart from an a priori
       hand-off", "slot store write unlike the hand-off"
   * - every beat of an a priori record finds its own vector's row in the
       slot store
     - ``kur_soft_output``: "written again before its record", "with no slot
       store row", "differs from its write"
   * - ``progress``: hand-off within 6 cycles
     - ``kur_dispatch``: "ready engine left waiting with a vector offered";
       ``kur_ledger``: "no cap one cycle after a slot became available"
   * - ``progress``: release within 5 cycles
     - ``kur_rob``: "oldest finished slot not released with room in the
       buffer"
   * - ``progress_induction``: a held slot's record of its written vector
       agrees with the reorder buffer's done flag (``written_tags``)
     - none of its own; ``kur_rob``: "slot written twice before its
       release" and ``kur_dispatch_check``: "released out of order or
       unwritten" check the order of writes and releases, and a write that
       does not mark its slot done shows only as missing egress

The two ``progress`` bounds have no simulation twin of their own. Their
assertions check the same rules cycle by cycle, from which the bounds
follow for a prompt environment.

Copies of the dispatcher with one fault each in the a priori hand-off fail
the safety task within 4 cycles when its depth is lowered to 8: a hand-off
that does not wait for the FIFO head, a pop and slot store write in plain
jobs too, ``la`` shifted by a byte, the slot store written one slot ahead or
with shifted LLRs, no pop for vector 0, and ``a_max`` passed on in a plain
job. With the check of the write's slot also taken out of a copy of the
harness, the slot fault fails the check of the rows that records find in
the store, at step 7.

A priori FIFO and slot store assertions
---------------------------------------

The prior unit and the soft-output unit check their stores with concurrent
assertions at the end of each module, over a shadow of the store that is
kept in simulation only.

In ``kur_prior`` each FIFO entry is tagged at its write with the number of
whole vectors of the job written before it, and a copy of its row and
``A_max`` is kept. The entry is marked unread from its write until the RAM
read, and the tag and copy follow it through the read register to the head.
In ``kur_soft_output`` each row of the slot store is marked pending from its
write at a hand-off until the last beat of that slot's record, and a copy of
the row is kept. A record reads the row on every beat in extrinsic output
and not at all in posterior output, but its last beat ends the row's wait in
both.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Assertion
     - Fails when
   * - ``kur_prior``: "written before its vector was read"
     - a FIFO write lands on an entry that has not been read
   * - ``kur_prior``: "read with no vector written since its last read"
     - the RAM is read at an entry that holds no unread vector
   * - ``kur_prior``: "pointers differ from the vectors written and read"
     - the write or read address is not the job's count of vectors written
       or read, modulo 128
   * - ``kur_prior``: "unread count differs"
     - the count of unread entries differs from the entries marked unread
   * - ``kur_prior``: "lost or duplicated between the FIFO write and the
       pop", "lost or duplicated between the RAM read and the pop"
     - the vectors written (or read) less the vectors popped differ from the
       vectors held in the RAM, the read register and the head (or in the
       two registers)
   * - ``kur_prior``: "popped as vector"
     - the head popped is not vector p of the job, where p is the number of
       pops of the job before it
   * - ``kur_prior``: "differs from the vector written"
     - the head's LLRs or ``A_max`` differ from the copy taken at the write
   * - ``kur_prior``: "bytes past the job's vector", "its bytes give"
     - the head has a non-zero byte at or above B, or its ``A_max`` is not
       the largest magnitude of its bytes, computed from the head alone
   * - ``kur_soft_output``: "written in a job without a priori LLRs"
     - the slot store is written in a plain job
   * - ``kur_soft_output``: "written again before its record"
     - a row is written while the previous write to it still waits for its
       record's last beat
   * - ``kur_soft_output``: "with no slot store row"
     - the first beat of a record of an a priori job finds no row waiting at
       its slot, which also catches a write in the cycle of that beat
   * - ``kur_soft_output``: "has a slot store row in a plain job"
     - a beat of a plain job finds a row waiting at its slot
   * - ``kur_soft_output``: "differs from its write"
     - a row read differs from the copy of the last write to its slot

Because the dispatcher writes row ``v mod 128`` at the hand-off of vector v
and hands off in vector order (see `Formal proofs`_), these assertions
together cover the order of both stores. They run in the unit benches of
the prior unit (``unit_prior``, with behavioural RAMs and with the RAM
macros), of the soft-output unit (``unit_soft_output``, both builds) and of
the dispatcher (``unit_dispatch``), and in every top-level case of ``make
test``.

Each assertion of the table and each new dispatcher assertion of `Formal
proofs`_ was seen to fail on a copy of the tree with a one-line fault, run
in the unit bench named below. The copies are not kept in the repository.

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Fault
     - Bench
     - Assertions that failed
   * - ``kur_prior``: the FIFO never full
     - ``unit_prior``
     - "written before its vector was read", "lost or duplicated between the
       FIFO write and the pop", "unread count differs", and the existing
       "FIFO occupancy out of range"
   * - ``kur_prior``: the read address steps by 2
     - ``unit_prior``
     - "pointers differ", "unread count differs", "popped as vector", "read
       with no vector written", and the head checks
   * - ``kur_prior``: the unread count steps up by 2
     - ``unit_prior``
     - "lost or duplicated between the FIFO write and the pop", "unread
       count differs", and the existing "FIFO occupancy out of range"
   * - ``kur_prior``: the head is not cleared at a pop
     - ``unit_prior``
     - both "lost or duplicated", "popped as vector"
   * - ``kur_prior``: the RAM is read one entry ahead
     - ``unit_prior``
     - "differs from the vector written", "its bytes give", "bytes past the
       job's vector"
   * - ``kur_prior``: bytes at or above B not zeroed
     - ``unit_prior``
     - "bytes past the job's vector"
   * - ``kur_prior``: ``A_max`` takes one of the last two byte groups only
     - ``unit_prior``
     - "its bytes give"
   * - ``kur_soft_output``: store written at the slot with bit 0 flipped
     - ``unit_soft_output``
     - "differs from its write"
   * - ``kur_soft_output``: store read at the previous record's slot on a
       first beat
     - ``unit_soft_output``
     - "differs from its write"
   * - ``kur_dispatch``: slot store written whenever a vector is offered
     - ``unit_dispatch``
     - "written again before its record", "slot store write apart from an a
       priori hand-off"
   * - ``kur_dispatch``: pop and slot store write in plain jobs too
     - ``unit_dispatch``
     - "a priori pops after", "has a slot store row in a plain job",
       "written in a job without a priori LLRs", "a priori FIFO popped with
       no head", "slot store write apart from an a priori hand-off", and
       the existing "a priori pop apart from an a priori hand-off"
   * - ``kur_dispatch``: slot store written one slot ahead
     - ``unit_dispatch``
     - "slot store write unlike the hand-off", "with no slot store row",
       "written again before its record"
   * - ``kur_dispatch``: ``la`` shifted by one byte at the hand-off
     - ``unit_dispatch``
     - "handed off without the FIFO head", "slot store write unlike the
       hand-off"
   * - ``kur_dispatch``: ``a_max`` halved at the hand-off
     - ``unit_dispatch``
     - "handed off without the FIFO head"
   * - ``kur_dispatch``: no pop at the hand-off of vector 0
     - ``unit_dispatch``
     - "a priori pops after", and the existing "a priori pop apart from an a
       priori hand-off"

A dispatcher that hands off an a priori vector without waiting for the FIFO
head passes ``unit_dispatch``, because that bench always shows the head
before the vector reaches the dispatcher, as the prior unit does in the
block. The proof's head may be late, and ``make formal`` fails on that fault
(see `Formal proofs`_).

Mutants
-------

The mutant run checks that the unit benches and the equivalence proofs
catch one-line faults in the RTL. The faults are deliberate test bugs. Each
one is applied to a copy of the tree under ``build/mutants/<id>/`` and never
to the design itself. The table ``dv/mutants/mutants.tsv`` holds one row per
fault, with the file and line, the old and new text and the check that
settles it: a test of ``dv/mutants/tests.list``, or a proof, either
``equiv`` (``dv/mutants/equiv.ys``) or ``eqy`` (``dv/mutants/eqy/<id>.eqy``).
Run it from the repository root:

.. code-block:: sh

   make mutants

It runs one row per core, or ``JOBS`` rows when you set it.

``dv/mutants/draw.py`` draws the rows, half from control logic and half from
datapath lines. Rows are drawn and committed before any run, and a later
draw only adds rows. A draw can be limited to some files and to the lines
that changed since a revision. Rows ``m33`` to ``m42`` were drawn that way
from the lines that the a priori mode added or changed in the a priori unit,
the engine, the soft-output unit and the dispatcher. That draw put no row on
the dispatcher's a priori hand-off nor on the engine's nearest-index search,
so rows ``m43`` to ``m46`` were drawn from the changed lines of those two
files alone. A row counts as follows:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Outcome
     - When
   * - killed
     - its test fails on the mutated copy and passes on an unmutated copy;
       a build error or a wall-clock time-out is never a kill, but a bench's
       cycle watchdog is
   * - proved
     - the row's proof shows the mutated module equivalent to the original
   * - waived
     - the row survives and ``dv/mutants/waived.tsv`` gives the reason (at
       most two rows)
   * - survived
     - the test passes, or the proof fails, stays undecided or times out
       (1,500 s)
   * - removed
     - the mutated copy does not build, or the line is gone
   * - error
     - the test also fails without the mutant

Killed, proved and waived rows pass, survivors and errors fail, and removed
rows are not counted. A failed test whose bench executable is missing did
not build, so that row is removed. The run ends with ``N passed, N failed``
and its run time. CI runs every row.

Each row names the smallest test that kills it. Only the unit benches
qualify, because building the top-level testbench for each copy would take
longer than the whole run. A test of ``dv/mutants/tests.list`` is a whole
regression entry or one bench of it. The linear datapath rows run only the
bench of ``unit_linear`` that holds their file and kills them, and the Gram
and Cholesky rows use the tolerance run, which builds the same bench as the
exact run. The benches are built through the compiler cache, each baseline
ahead of the rows of its test, so a mutated copy recompiles only the C++
files that its line changed. The cache is ``build/ccache``, which the
regression fills with the same objects, because both runs build each bench
on one core.

Proofs
~~~~~~

A proof runs on the smallest module that holds the line, or on a wrapper of
that module that limits an input to the values its parent can drive. The
original module is elaborated once for every ``equiv`` proof on it. The ``equiv``
proof pairs the ports, registers and wires of the original and the mutated
module by name and proves every pair equal with the Yosys ``equiv`` passes,
with each undefined value a free input, so it shows sequential equivalence
from any common state for every value an X could stand for. Seven controls,
faults that change the behaviour of each module or wrapper it proves, must
fail it in every run. ``dv/mutants/README.rst`` describes the proof and the controls.

Rows ``m25``, ``m27``, ``m29``, ``m45`` and ``m46`` add one pass to a loop.
A write with an out-of-range index has no effect and a read returns X (IEEE
1800-2017, sections 7.4.6 and 11.5.1). The extra passes of ``m27``,
``m29``, ``m45`` and ``m46`` only write out of range (``square_q[Layers]``,
``a1_prod[LaneAMults]``, ``near[4]`` and ``far_cost[4]`` of the
nearest-index search, ``quads[4]`` of its comparison tree), so the X from
the reads that feed them goes nowhere. The extra pass of ``m25``
(``s = 8``) is guarded by ``s < 2 * pam_bits(...)``, which is false since
``pam_bits`` is at most 4, so it neither reads ``bits[8]`` nor writes. None
of the five can change a port in a four-state simulation, so no test can
kill them, and their proofs confirm that they are equivalent.

Rows ``m33`` to ``m42`` lie on the a priori lines, and ``m33`` to ``m37``
are control rows. Two of them survived the benches as they were. Row
``m35`` sets the
a priori unit's beat register valid in reset, which only makes its idle
output low for two cycles after reset. The a priori unit bench now checks
that the unit is idle after reset and at the end of every job. Row ``m42``
activates the level below a skipped child. The step never selects that
level, because its distance lies at or above the radius, so no port shows
the change. The engine bench now checks the rule of the detection
specification (Search, Step) that a skip leaves every other level as it
was, on the level registers of the path. Row ``m33`` keeps the a priori
FIFO's head from ever loading, and the a priori unit bench reached its
watchdog of 20 million cycles only after 474 s. That bench now ends at the
first job that passes its own cycle watchdog, which takes seconds.

Rows ``m43`` and ``m44`` are control rows on the dispatcher's a priori
hand-off. Row ``m43`` fills the slot-store write record with ones before its
fields are set. The record holds only the slot and the LLRs, and the next
two lines set both, so the row is equivalent and its proof on
``kur_dispatch`` confirms it. Row ``m44`` hands off an ``a_max`` of all ones
in a plain job, where :doc:`dispatch` requires zero. The dispatcher's own
assertion on that rule stops the bench right after reset. The engine models
of the dispatch bench check the same rule at every hand-off, and with that
assertion deleted from a copy of the mutant they failed the run at the first
hand-off, so the bench kills the row without the assertion too.

Row ``m40`` sets the read view of the engine's unused path slots 6 and 7 to
all ones. Those slots reach a port of ``kur_tse_update`` only when
``turn_i`` is 6 or 7, so its proof on that module fails. The step unit's
turn count resets to zero and wraps after path 5, so the row is proved on
the wrapper ``kur_tse_update_turns``, which folds turns 6 and 7 onto paths 2
and 3 and leaves every other input free.

Results
~~~~~~~

The last run of ``make mutants JOBS=2`` under ``taskset -c 0,1`` on the
8-core machine took 911 s (1,638 s of processor time) and ended
``44 passed, 0 failed``. Its compiler cache held only the dispatch bench's
objects, so every other baseline was compiled in the run (440 hits, 157
misses). Other jobs kept the machine busy (load average 10 to 22). The
run of the 32 earlier rows on a quieter machine, with the cache filled by
the regression's unit entries as in CI, took 523 s (1,032 s of processor
time), and from an empty cache 1,117 s (2,223 s). In the last run, rows
``m33`` to ``m42`` with their three baselines, the wrapper's original and
control ``c05`` took 457 s of the two jobs' time, and ``c05`` puts the
controls' lint into a second copy (63 s for both copies). Rows ``m43`` to
``m46`` took 73 s, and their controls ``c06`` and ``c07`` with the two
originals 70 s. The dispatch bench's baseline was already run for earlier
rows. Of the 46 rows, 32 are killed by unit benches, 10 are proved
equivalent, 2 are waived (``m10``, ``m19``) and 2 are removed (``m02`` does
not build, and the line of ``m16`` is gone). All seven controls were caught.
The proved rows are listed below, and each time leaves out the elaboration
of the original, which the proofs on one module or wrapper share. The times
of ``m17`` to ``m29`` are from the run on the quieter machine, and the
others from the last run:

.. list-table::
   :header-rows: 1
   :widths: 8 24 52 16

   * - Row
     - Module
     - Fault
     - Proof, time
   * - ``m17``
     - ``kur_soft_output``
     - a wider cast of the product before the left shift; the product is
       zero-extended either way and the extra upper bits are cut off
     - ``equiv``, 3 s
   * - ``m23``
     - ``kur_tse_update``
     - ``<=`` for ``<`` in the radius minimum; on a tie both choices give
       the same radius
     - ``equiv``, 41 s
   * - ``m24``
     - ``kur_float_norm``
     - all-ones default of the leading-one search
     - ``eqy``, 1 s
   * - ``m25``
     - ``kur_tse_update``
     - one more pass of the bit packing loop
     - ``equiv``, 40 s
   * - ``m27``
     - ``kur_chol_array``
     - one more pass of the squaring loop
     - ``equiv``, 27 s
   * - ``m29``
     - ``kur_subst``
     - one more pass of the product clearing loop
     - ``equiv``, 71 s
   * - ``m40``
     - ``kur_tse_update_turns``
     - all-ones read view of the unused path slots
     - ``equiv``, 50 s
   * - ``m43``
     - ``kur_dispatch``
     - all-ones default of the slot-store write record, whose every field
       is set after it
     - ``equiv``, 59 s
   * - ``m45``
     - ``kur_tse_nearest``
     - one more pass of the loop that picks the nearer half of each code bit
     - ``equiv``, 3 s
   * - ``m46``
     - ``kur_tse_nearest``
     - one more pass of the quad level of the comparison tree
     - ``equiv``, 2 s
