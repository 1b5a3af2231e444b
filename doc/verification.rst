Verification
============

The top-level testbench ``kur_tb`` drives ``kur_top`` through four
bus-functional models and runs exactly one case per simulation. A case is a
folder of text files written by the reference model (``dv/model``): a memory
image, a register script, the ingress beats, and the egress beats and memory
words the block must produce. The testbench executes the script, compares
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
     - 512-bit ingress source with random idle cycles
   * - ``kur_axis_sink.sv``
     - 256-bit egress sink with random TREADY, comparing beat by beat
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
``ingress.txt`` or ``egress.txt`` means no beats. A line that does not parse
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
       AWREADY and WREADY is low);
       ``timeout_cycles N``; ``rate_check NAME MAX VECTORS`` (optional,
       repeatable, MAX may have a fraction)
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
   * - ``drain MAXCYCLES``
     - waits until every expected egress beat has arrived
   * - ``check_memory``
     - compares every line of ``expect_memory.txt`` with the memory now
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
whose emitted vector count depends on when the abort took effect. A beat past
the end of the file fails at once, so a ``wait`` before ``end`` catches
extra beats.

Resets in a case
~~~~~~~~~~~~~~~~

A reset discards the block's buffered beats, so the number of beats that
leave before it depends on timing. Mark the point with a ``reset`` line in
``egress.txt``. At a reset the sink drops the expected lines up to and
including the next mark, and the beats seen before the reset need only match
the lines before the mark. In ``ingress.txt`` a ``reset`` line works the same
way for the source, which also stops until the next ``stream_start``. Without
a mark the source drops only the beat it was presenting, because no beat
offered before a reset may reach the block after it, and the sink keeps its
place.

The memory keeps its contents over a reset and drops every burst in flight.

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
   * - memory word
     - ``(mem & MASK) != DATA`` for a line of ``expect_memory.txt``
   * - APB command
     - read data, ``pslverr``, a poll or ``wait_irq`` limit
   * - rate
     - cycles from the first ingress beat to the last egress beat, divided by
       VECTORS, exceed MAX, or no beat was seen
   * - watchdog
     - the run reaches ``timeout_cycles`` (default 1,000,000)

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
   * - ingress
     - TREADY low in reset and known out of it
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
   * - ingress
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
   * - downlink precoding
     - 8 layers, rho zero and non-zero, saturation
     - egress beats, completion ``saturated``
   * - recovery
     - each completion code, two errors in both detection orders, each
       followed by a job checked bit-exact
     - completion records, egress, ``IRQ_STATUS``
   * - abort
     - abort in mid-job and swept over the window around a job's last beat
     - ``any MIN MAX``, completion record under mask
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
   * - random initial state
     - any case, started from random state
     - all of the above

Testing the testbench
---------------------

The models were tested against ``kur_tb_stub_top``, a stand-in block with
the ports of ``kur_top``. It holds 16 scratch registers with 0 to 3 wait
states, copies memory words over AXI in bursts of up to four beats on four
read IDs when its control register is written, and loops every ingress beat
back as two egress beats. ``make_selftest_cases.py`` writes cases whose
expected files follow from that behavior alone. Run it all with:

.. code-block:: sh

   python3 dv/tb/run_selftest.py

It builds ``kur_tb`` around the stand-in in Verilator and runs four good
cases, each also from three random initial states, six cases that must fail
(a wrong data byte, a wrong memory bit, the watchdog, a missing beat, a rate
limit and a bad command), and five planted protocol faults (payload changed
under a stall, a write burst across 4 KB, ``pready`` in reset, a misplaced
WLAST and egress TVALID in reset), and one run that refuses the stand-in's
APB wait states. Each failing run must end with a
non-zero exit code and the error of the checker that should catch it.
