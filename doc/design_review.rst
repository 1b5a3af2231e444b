Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan. Each row below is a fault they showed with a
concrete case, the fix taken into the plan or the specification, and the test
or run that covers it. Each test named is in ``dv/tests/regression.list``.
Rows 13 to 17 came from a second reading of the plan, and row 18 was found in
the unit constraints after release 1.0.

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
       slot-to-release time in ``top_slot_hold_ul_8x64`` (435 cycles against
       450.56) and ``top_slot_hold_ul_4x64`` (227 against 225.28, listed as a
       known issue)
   * - 2
     - ``D H^H H D + rho I`` penalizes integer symbols, so a 64-QAM layer's
       regularization is 42 times too strong.
     - serious
     - Form ``D (H^H H + rho I) D`` (:doc:`preprocessing`).
     - ``model_selftest_full`` (regularized metric against floating point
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
     - ``model_selftest_full`` (regularized metric within 1 LSB of floating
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
     - The unit layouts with the new budgets (``make pnr-<unit>``): ten of
       the eleven units pass. The engine misses by 66.8 ps at WC on its
       far inputs, a known issue (Synthesis and layout, Layout).
