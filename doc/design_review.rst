Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. Each row below is a fault they showed with a
concrete case, the fix taken into the plan or the specification, and the test
or run that covers it. Each test named is in ``dv/tests/regression.list``.
Rows 13 to 17 came from a second reading of the plan, and row 18 was found in
the unit constraints after release 1.0. Rows 19 to 27 came from the review of
the plan for a priori LLRs, and rows 28 and 29 were found while that mode was
specified. Row 30 was found in the engine's layout after release 1.1,
rows 31 to 33 in a later reading of the design and its constraints, and row
34 in a search of the precoder's accuracy over correlated channels.

.. list-table::
   :header-rows: 1
   :widths: 4 36 9 27 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A vector bound early to a path takes its reorder slot a whole run
       before it starts, so the 128-slot window holds too few vectors and
       the rate falls to 2.35 to 3.3 cycles a vector at 4 layers.
     - serious
     - Late binding: vectors wait in the dispatcher queue without a slot and
       take slot and cap at hand-off (:doc:`dispatch`).
     - rate cases ``rate_ul_8x64`` and ``rate_ul_4x64`` meet 4.4 and 2.2
       cycles a vector; the testbench's slot-hold monitor checks the longest
       slot-to-release time in ``top_slot_hold_ul_8x64`` (461 cycles against
       450.56, listed as a known issue) and ``top_slot_hold_ul_4x64`` (217
       against 225.28)
   * - 2
     - ``D H^H H D + rho I`` penalizes integer symbols, so a 64-QAM layer's
       regularization is 42 times too strong.
     - serious
     - Form ``D (H^H H + rho I) D`` (:doc:`preprocessing`).
     - ``make model-selftest`` (regularized metric against floating point
       within 1 LSB, see row 14), ``top_corner_mixed_qpsk_256qam`` (``rho >
       0`` on mixed modulations, bit-exact) and ``top_accuracy_mixed_20db``
       (``rho = N0`` on the block's egress)
   * - 3
     - One clip distance per job is wrong by 2x on a channel whose block
       exponent differs by one.
     - serious
     - Each context holds its own LLR scale and clip distance, shifted by its
       exponent at publication.
     - ``top_exponent_steps`` (channels whose exponents differ, bit-exact)
   * - 4
     - Four paths end within four cycles; the fourth record is overwritten
       before the soft-output unit takes it.
     - serious
     - Result FIFO per engine written in the path's last step; a full FIFO
       holds the path's next start (:doc:`detection`).
     - ``unit_tse`` (small caps with a stalled result port) and
       ``top_corner_paths_end_together`` (small caps, egress backpressure)
   * - 5
     - A short frame seen before a pivot failure of an earlier channel either
       hangs admission or makes the code depend on timing.
     - serious
     - Every error carries a stop position; the smallest wins, ties by code;
       a failed context stops admission (:doc:`interface`).
     - ``top_error_pivot_short_stream_first``, ``..._late``,
       ``top_error_read_short_stream_first``, ``..._late``,
       ``top_error_pivot_then_read``, ``top_error_read_then_pivot``, and
       the twelve ``top_tie_*`` cases, one for each pair of errors that can
       tie at one stop position, in both orders of detection
   * - 6
     - A factorization left running when a job ends early publishes stale R
       into the next job's context.
     - serious
     - A job closes only when preprocessing is idle; a factorization past the
       stop publishes nothing.
     - ``top_cov_abort_preprocessing_early``, ``..._late``, ``..._steps``,
       ``..._downlink`` and ``top_error_read``, each followed by a bit-exact
       job
   * - 7
     - An abort after the last egress beat but before the completion write
       produced an extra one-beat frame.
     - serious
     - The job's code freezes when the egress first presents the frame's
       last beat; later aborts are ignored.
     - ``top_abort_sweep_end`` and ``top_cov_abort_sweep_commit``; the
       control bench ``unit_ctrl`` sweeps the abort across the last beat
   * - 8
     - Frames bound to jobs by TLAST count alone: a lost TLAST shifts every
       later job onto another job's data.
     - serious
     - Start marker with the job's sequence number in TUSER; a job seeks its
       own marker (:doc:`interface`).
     - ``top_framing_lost_tlast``, ``top_framing_missing``,
       ``top_framing_stale_tail_reset``, ``top_framing_wrong_tag``,
       ``top_framing_short``, ``top_framing_long``, each followed by a
       bit-exact job
   * - 9
     - A reset of the block alone lets stale AXI beats reach the first
       descriptor fetch after reset.
     - minor
     - The specification requires the AXI and stream peers to be reset with
       the block.
     - ``top_reset_mid_job``, ``top_reset_after_completed_job`` and
       ``top_reset_idle_first_access`` (access in the first cycle after
       reset)
   * - 10
     - Smallest-pivot-first ordering puts layer 2 at the root of the matrix
       ``g00 = 1``, ``g11 = g22 = 2``, ``g12 = 1.8``, although layer 0 is the
       most reliable.
     - minor
     - Root chosen by the smallest ``(G^-1)_jj`` with a second factorization
       where needed (:doc:`preprocessing`).
     - ``unit_gram_chol_tolerance`` (ordering case)
   * - 11
     - Level 0 selectable: a one-layer search re-resolves the same root and
       fills the tuple with copies.
     - minor
     - Level 0 is never selected; a one-layer search is one step.
     - ``unit_tse`` one-layer cases and ``top_corner_one_layer`` (one node
       per vector)
   * - 12
     - Side fields (done flag, credit, TLAST) do not fit the macro rows.
     - minor
     - Side fields in small flop arrays.
     - no test needed beyond the above
   * - 13
     - An ingress frame of a job that closed without taking it (aborted or
       malformed) is found by every later job, which all fail with the tag
       error until the 8-bit tag wraps.
     - serious
     - The stream tag is the job's sequence number; a job drops whole frames
       of earlier jobs and stops only at a later job's marker.
     - ``top_malformed_then_two_jobs``; ``unit_stream`` (old frame of an
       earlier job)
   * - 14
     - Uplink regularization adds ``rho ||D x||^2`` to the search metric, so
       amplitude-bit LLRs of 16-QAM are off by 6.4 LSB and decisions lean
       inwards.
     - serious
     - Each level's metric subtracts its rho-weighted symbol energy plus a
       constant; slicing uses the corrected scale ``e_ll``, formed from a
       weight carried in Q2.24 (:doc:`detection`, :doc:`preprocessing`).
     - ``make model-selftest`` (regularized metric within 1 LSB of floating
       point, also swept over rho, noise level and modulation mix) and the
       five ``top_accuracy_*`` cases on the block's egress
   * - 15
     - Metrics that saturate just above the clip range collapse the ML leaf
       on noisy 8-layer vectors.
     - serious
     - Absolute metrics sized for any input (40 bits); only stored
       differences saturate at the clip distance.
     - ``unit_tse`` and ``unit_tse_big`` (exhaustive ML and clipped max-log
       with no cap, up to 8 layers)
   * - 16
     - With T = 16 the tuple radius prunes counter-hypotheses whose LLR lies
       inside the clip (about 8 percent of LLRs at 3-layer 64-QAM).
     - serious
     - At T = 16 the radius also keeps nodes below the clip radius and below
       some bit's counter metric (:doc:`detection`).
     - ``unit_tse_big`` (clipped max-log at T = 16 against exhaustive
       search), and the five ``top_accuracy_*`` cases (LLRs of the block's
       egress within 2 LSB of floating-point max-log)
   * - 17
     - An abort written for job 5 arrives after job 5 closed and kills job 6.
     - serious
     - The abort names the job's sequence number and is ignored unless it
       matches the active job.
     - ``top_abort_late_closed_job`` and the abort cases of ``unit_ctrl``
   * - 18
     - The engine takes the dispatcher's hand-off (``start_valid_i``,
       ``start_i``) as launched by logic and arriving at 1,550 ps, while the
       dispatcher may drive it through logic until 2,470 ps. The engine's
       results leave its logic at 1,450 ps, and the dispatcher takes them as
       launched by a register, with 2,440 ps of its own: 1,450 + 500 + 2,440
       ps against a 3,000 ps period. Each unit met its own constraints, and
       no run timed the path between two units.
     - serious
     - Every crossing is defined once, with launch, wire and capture shares
       that add up to the period, and both units' constraints are read from
       that row. A port in no crossing or in two stops the run (Synthesis
       and layout, Unit constraints).
     - ``make pnr`` (``make pnr-<unit>``): all twelve units pass their
       layouts against the rows, and ``make synth`` synthesizes each unit
       alone against the same rows and passes. ``syn/crossings.tcl`` checks
       that every row adds up to the period. No run times the wire between
       two units or the difference of their clock trees (README, Known
       issues).
   * - 19
     - 3 layers 64-QAM, orthogonal channel, one lattice step worth 20 LLR
       LSB, clip 127, T = 16, no cap, and an a priori LLR of +100 that
       agrees with the root's I sign bit. The 16th tuple entry sets the
       radius at 100, the sibling that flips that bit lies at 120 and is
       never visited, so the bit's extrinsic LLR comes out 127 instead of 20.
     - serious
     - With extrinsic output the radius and the clip distance are widened by
       ``Wa = rnd(Amax * w, 8)`` (:doc:`detection`, A priori LLRs, Radius).
     - ``unit_tse_prior`` (this case and five variants, with a larger
       a priori LLR that only the widening keeps exact),
       ``top_prior_tuple_radius``, ``model_prior_check``, and the extrinsic
       ``top_prior_accuracy_*`` runs
   * - 20
     - An a priori job aborted before its a priori frame arrives leaves the
       frame at the port. Plain jobs never take it, and the job 256 jobs
       later, with the same 8-bit tag, takes it as its own.
     - serious
     - Every job drops a priori frames older than its own, and a plain job
       also drops a frame with its own tag (:doc:`interface`, A priori
       stream).
     - ``top_prior_abort_waiting`` (aborted while waiting for its a priori,
       two plain jobs, then an a priori job), ``top_prior_stopped_before_first``,
       ``unit_prior`` and ``model_prior_stream``
   * - 21
     - A block exponent of 2 divides the LLR scale by 4. Shifting the a
       priori weight the same way weighs every penalty 16 times too little,
       while a zero a priori still passes every check.
     - serious
     - The weight moves with the clip distance, so that weight times scale
       is 1 on every channel (:doc:`preprocessing`, Job constants).
     - ``top_prior_exponent_steps``, ``unit_gram_chol_exact`` (the weight
       against the model and against N0 / scale times 4^-exp over block
       exponents from -8 to 18), and the ``top_prior_accuracy_*`` runs
   * - 22
     - A capped search leaves a bit with no counter-hypothesis. Treating it
       as a posterior just beyond the clip gives an extrinsic LLR of
       128 - 100 = 28 for an a priori LLR of +100, where the exact value is
       at least 127.
     - serious
     - Such a bit gets the clip value with the sign of its hypothesis in
       both output modes (:doc:`dispatch`, Soft output).
     - ``top_prior_corner_cap_without_counters`` (both modes, strong a
       priori LLRs) and ``unit_soft_output``
   * - 23
     - A store of a priori LLRs indexed by reorder slot and freed at the
       soft output makes vector v wait at admission for the soft output of
       vector v - 128, which at 4 layers adds the admission-to-hand-off
       latency to a slot hold of 227 against a 281.6-cycle window.
     - serious
     - A 128-vector FIFO in vector order, popped at hand-off, and a copy
       written at hand-off into a store indexed by the reorder slot
       (:doc:`dispatch`, A priori LLRs).
     - the a priori rate runs with their slot-hold figures,
       ``top_prior_rate_*`` and ``top_prior_slot_hold_*``
   * - 24
     - Posterior output widened the radius as extrinsic output does, and so
       spent capped nodes on counters that it never needs.
     - minor
     - Only extrinsic output widens the radius.
     - the rate runs in both output modes (``top_prior_rate_*``)
   * - 25
     - An a priori job with an LLR scale of zero has no defined weight.
     - minor
     - It is a malformed descriptor, as every uplink job with a zero LLR
       scale already is.
     - ``unit_ctrl`` (every flags byte and the flag bits next to other
       broken fields against the job model) and
       ``top_prior_stopped_before_first``
   * - 26
     - Clearing the a priori stores at a job's end cannot clear a macro,
       whose rows are unknown after reset.
     - minor
     - Plain jobs hand the engines zero LLRs and never read the stores, and
       the FIFO is emptied by its pointers.
     - ``top_prior_plain_after_abort_and_reset``, ``unit_dispatch`` (a plain
       job after a priori ones) and ``unit_soft_output`` (plain and
       posterior jobs over stale rows), each with the FIFO and slot store
       assertions (:doc:`verification`), and ``make formal`` (zero LLRs and
       no pop in a plain job, whatever the FIFO head holds)
   * - 27
     - Penalties, the widened radius, a second metric per level and the
       staged start grow the engine's metrics and storage.
     - minor
     - The widths follow from the largest a priori LLR, clip and weight:
       31-bit penalties, 40-bit metrics and 25-bit differences
       (:doc:`detection`, Metric).
     - ``unit_tse_prior`` (weights up to 2^32 - 1 and the widening at and
       past its limit, with the engine's bound assertions),
       ``model_prior_check`` (widths) and ``top_prior_widening_capped``
   * - 28
     - A kept prior tag or prior short code stops the ingress from being
       read, so a stream tag or stream short error at the same stop, which
       has the lower code, is raised only if the ingress was seen first.
       The code then depends on the order of detection.
     - serious
     - While the kept code is 9 or 10 the ingress frame is still read up to
       the vector at the stop, and the error beat waits for that check
       (:doc:`interface`, Errors).
     - ``top_prior_ties_streams_first``, ``top_prior_ties_channel_first``,
       ``unit_stream`` and ``unit_ctrl``
   * - 29
     - With an LLR clip of 32 and a large clip distance, a penalty
       saturated at 2^24 - 1 is worth 82 LSB instead of 127, and a bit with
       a channel LLR of -100 and an a priori LLR of +127 is decided as 1.
     - serious
     - Penalties are never saturated (below 2^31); only the widening is,
       and the detection chapter says what that costs.
     - ``unit_tse_prior`` (extreme weights), ``model_prior_check`` and the
       floating-point checks of ``make model-selftest``
   * - 30
     - The engine, laid out against its crossings, misses WC setup on
       ``res_o``: the beat leaves the result FIFO's read multiplexer and the
       beat multiplexer behind the clock tree, and ``res_ready_i`` arrives
       late into the FIFO's count and pointers. Inputs that go straight into
       registers (``start_i``) carry hundreds of picoseconds of hold buffers,
       because the minimum input delay of 100 ps stands for no clock tree.
       The flat netlist of some 380,000 cells is too large for an equivalence
       proof to be decided.
     - serious
     - The result port leaves an output register, and the ready drives only
       the enables of that register and a skid register, with no added
       cycle into an empty path (:doc:`detection`, Engine structure). The
       minimum input delay of every crossing is the launching unit's
       earliest clock arrival plus the fastest clock-to-output at each
       corner, read by both sides (``syn/README.rst``, Unit constraints).
       The hand-off register loads ``start_i`` while ``start_ready_o`` is
       high, so its enable leaves a register and the grant drives only the
       waiting flag and the ready register (:doc:`detection`, Engine
       interface). The engine's synthesis may not use the full-adder cell,
       whose ripple chains in the six-operand cost sum missed WC setup by
       66 ps at sign-off, and its router repairs setup to 60 ps above the
       clock after the clock tree and keeps that margin through hold repair
       (``syn/kur_tse/config.mk``). The engine keeps five parts as modules
       through synthesis and layout, and each part is proved alone, all 17
       jobs of its routed netlist included.
     - ``unit_tse`` (output stage assertions, wait cases, random values on
       ``start_i`` outside the grant cycle), ``top_corner_result_fifo_full``,
       the rate and slot-hold runs, ``make pnr-kur_tse`` (every check met,
       WC setup 13.3 ps and BC hold 9.2 ps, with the wires of every part
       read at sign-off) and the layouts of the other units
       (``syn/README.rst``, Layout)
   * - 31
     - A downlink job aborted just after its last channel's final broadcast
       row closes while the MAC array's weight loader still reads that
       channel from the H store, because the job's close takes its
       preprocessing idle flag from the context store, which counts no load
       running or able to start. The next job then starts with the linear
       path busy.
     - moderate
     - The loader reports idle only with no load running and none able to
       start (``load_idle_o``), and the context store's idle flag waits for
       it (:doc:`linear_path`). A new assertion in the job unit states that
       nothing runs once the close condition has held.
     - ``top_abort_sweep_last_channel`` (abort swept around the end of the
       last channel's preprocessing, downlink and uplink shapes)
   * - 32
     - The release of the synchronized reset was a false path in every unit
       run, so no layout checked recovery or removal at the unit's reset
       registers, though the release leaves a register of the top level on
       a clock edge.
     - serious
     - The false path stays on the block port only. Every unit's ``rst_ni``
       has a crossing row (``reset_release``), and the sign-off reports and
       checks recovery and removal at both corners (``syn/README.rst``).
     - ``make pnr-<unit>``
   * - 33
     - The register-file macro has one typical-corner table, read at both
       WC and BC, so every macro path was timed with typical arcs.
     - moderate
     - The macro arcs are derated at each corner from the spread of the
       kit's own register between TT and that corner, with margins on the
       macro's setup and hold checks (``syn/macro_corners.tcl``).
     - ``make pnr-<unit>`` of the units with macros
   * - 34
     - A downlink job on two nearly parallel columns of one norm (2 layers,
       8 antennas, condition number 29.5, QPSK at 16,384 LSB rms) comes out
       1.4 percent small, at -36.9 dB EVM. The pivot reciprocal's relative
       error of up to 2.33e-5 enters both r_tt and the row, so R^H R moves
       the smallest eigenvalue by about ``e K^2 / 2`` at condition number K.
     - serious
     - The pivots take a second-order polynomial on the seed table, rounded
       to Q8.20 with a relative error below 1.2e-6, and the products of the
       step keep its extra bits (:doc:`preprocessing`, Reciprocal square
       root).
     - ``unit_linear`` (``dl_corr_pair``, ``dl_corr_min``), the correlated
       kind of ``make precoder-evm``
