# kuressaare-mimo

A soft-output MIMO detector and regularized zero-forcing precoder for a
32-antenna, 8-layer TDD base station, in SystemVerilog for one 333 MHz clock
(ASAP7). In uplink slots it turns received subcarriers into 8-bit LLRs with
twelve tuple-search sphere-detection engines. In downlink slots it turns
layer symbols into antenna samples with the same channel preprocessing.

```
 APB ──> kur_regs ──> kur_job ─────────────────────────────┐ completion, irq
                         │ descriptor, job constants        │
 AXI <──> kur_dma <──────┼─── channel fetch ──> kur_context (4 contexts)
                         │                        ^    │ broadcast R
                         │                kur_gram_chol │
 s_axis ──> kur_stream ──┴─> admission ──> kur_mac_array ──> kur_trisolve ──> kur_dispatch
            (128-vector buffer)             (UL: D H^H y)     (UL: R^H z = b)  (ledger, ROB)
                                                                  │        ^
                                                                  v        │
 m_axis <── kur_stream <── reorder buffer <── kur_soft_output <── kur_tse x12
```

## Features

- 1 to 8 layers, 8 to 32 antennas, QPSK to 256-QAM per layer, tuple size
  1 to 16, all set per job by a 64-byte descriptor in a memory ring.
- APB4 registers, AXI4 master (256-bit data, 64-bit address, 16 outstanding
  reads), 512-bit AXI4-Stream ingress and 256-bit egress.
- Gram matrix and pivoted Cholesky with a block exponent per channel, the
  most reliable layer at the tree root, reciprocal square root without a
  divider; four channel contexts so that preprocessing overlaps detection.
- Twelve engines of six interleaved paths, one node a cycle each, exact
  Schnorr-Euchner enumeration from generated per-PAM tables, leaf level
  resolved in one step, sorted tuple with sphere and LLR clipping.
- A node-budget ledger whose caps depend only on the data, and a 128-entry
  reorder buffer that releases LLRs in input order.
- Per-job error codes with stop positions, abort by job sequence number,
  and stream resynchronization by start markers.

## Documents

The specification is in `doc/`: `interface.rst` (ports, registers,
descriptor and completion formats, streams, errors), `preprocessing.rst`,
`linear_path.rst`, `detection.rst` and `dispatch.rst` (the arithmetic, bit
for bit), `verification.rst` (test plan) and `design_review.rst`. The C
register header is `sw/kur_regs.h`. Tool versions and the tool behind each
step are listed in `tools/README.rst`.

## Building and testing

The test command is

```
make lint elab test
```

`make lint` runs Verilator and slang on both builds (behavioural RAMs and
RAM macros), `make elab` reads the whole design through synthesis
elaboration and refuses latches, loops, undriven and multiply driven nets,
and `make test` builds the top-level testbench, generates every case from
the reference model and runs the regression of `dv/tests/regression.list`
(unit benches, top-level cases, random and unknown initial state in both
simulators, and the three rate runs). Tests listed in
`dv/tests/known_failures.list` run and are reported but do not fail the
build. CI (`.ci/run`) runs the test command and then the longer checks:
`make formal` (bounded proofs of the dispatcher, ledger and reorder buffer),
and `make coverage` (line, branch and cover point coverage, at least 90
percent). `make mutants` runs the one-line faults of
`dv/mutants/mutants.tsv`; it is not yet part of CI (see the known issues).
`make synth` synthesizes the design at the ASAP7 slow corner, and `make
synth-units` and `make pnr` synthesize and lay out units one by one; these
run outside CI.
The tools behind each step are listed in `tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| uplink, 8 layers 64-QAM, 32 antennas, budget 48, channel every 96 vectors, 16,384 vectors | at most 4.4 cycles a vector | 4.139 cycles a vector, 80.4 % of vectors at their cap, bit-exact | `make test` (`top_rate_ul_8x64`) |
| uplink, 4 layers 64-QAM, budget 24, same conditions | at most 2.2 | 2.132, 70.9 % at their cap, bit-exact | `make test` (`top_rate_ul_4x64`) |
| downlink, 8 layers, 32 antennas, 16,384 vectors | at most 4.4 | 4.025, bit-exact | `make test` (`top_rate_dl_8`) |
| Gram and Cholesky, 8 layers 32 antennas (4 layers) | at most 384 (192) cycles a channel | 324 (177) | `make test` (`unit_gram_chol_tolerance`) |
| precoder EVM against a floating-point regularized zero-forcing precoder, condition number up to 30 | at most -40 dB | -60.1 dB worst | `make test` (`unit_linear`) |
| Gram and Cholesky results against the reference model, 214 channels | bit-exact | bit-exact | `make test` (`unit_gram_chol_exact`) |
| engine against fixed-point exhaustive ML and clipped max-log with no cap | equal | equal on 63 of 63 checks | `make test` (`unit_tse_big`) |
| RTL line and branch coverage over the regression and unit benches | at least 90 % | 97.7 % lines, 95.6 % branches before exclusions (99.6 % and 99.4 % after 76 excluded points, each with its reason); all 68 cover points hit | `make coverage` |
| bounded proofs of the dispatcher, ledger and reorder buffer (4-entry buffer, 2 engines) | pass | pass at depth 16 | `make formal` |

Synthesis and layout are described in `syn/README.rst`. With the engine
built once, the whole design is about 3.75 million cells at the slow corner;
that run is the kept-engine command in `syn/README.rst`, not yet a make
target, and `make synth` (flat) did not finish within nine minutes on the
shared machine. Five units (register unit, job unit, DMA, context store,
soft-output unit) were laid out one by one and pass routing, both corners
and equivalence (`make pnr`); the rest were not laid out (see the known
issues).

## Known issues

- Timing at the slow corner before layout (the kept-engine synthesis of the
  whole design in `syn/README.rst`): the MAC array misses 3.0 ns by
  217 ps on the bank select into the multipliers (`kur_mac_bank.sv`, then
  `kur_mac_array.sv`), and the path from the stream unit's admitted count
  into the job unit's error selection misses by up to 669 ps under the
  pessimistic area wire load (`kur_stream_admit.sv` into `kur_job.sv`); one
  engine misses by 6 ps in its cost stage. Several units meet the clock by
  under 20 ps. Found by the first synthesis of the whole design; not fixed.
- Layout: `kur_stream` and `kur_dispatch` end with 6 and 3 router DRC faults
  at the RAM macro pins; the Gram and Cholesky unit, the MAC array, the
  solver and the engines were not laid out, and the engine has no reduced
  size because its path count, layer count and tuple size are fixed in its
  RTL. No top-level test has run on a netlist.
- Area: about 3.75 million cells in all, of which the twelve engines are
  about 3 million, the MAC array 0.33 million and the solver 0.16 million.
- Regularized uplink metric: the regularization weight and the corrected
  slicing scale are published in Q2.16, which leaves up to 3.5 LSB of LLR
  error against a floating-point max-log with `rho > 0` on mixed QPSK and
  256-QAM layers; the full model self-test fails its 1 LSB check
  (`model_selftest_full`, listed in `dv/tests/known_failures.list`).
- LLR accuracy and hard decisions were measured on the reference model,
  which matches the RTL bit for bit on every case run, but not on RTL
  output directly. Hard decisions at 3-layer 64-QAM and 8 dB are close to
  the 99.9 percent limit: `make model-selftest` (seed 1) gives 99.93
  percent, and runs of its checks on four more seeds gave 99.93 to 100
  percent.
- At 4 layers the longest time a vector holds its reorder slot is 226 cycles
  against the design review's bound of about 225 (one vector of 16,384, with
  oldest-first result arbitration; 241 with round robin), measured with a
  monitor outside the repository; the testbench does not report slot-hold
  times.
- The formal proof of the dispatcher, ledger and reorder buffer is bounded
  at 16 cycles (`make formal`); abc pdr timed out and k-induction needs
  strengthening invariants that are not written.
- On a tie between a channel read or pivot error and a stream or abort error
  at the same stop position, the code depends on the order of detection
  (`doc/interface.rst`, Errors).
- Synthesis elaboration warns that 20 reads of the engine's six-entry path
  arrays could pass their end; the path index wraps at five, so they do
  not, but no assertion checks it yet.
- Mutants are not yet in CI. Of the 30 drawn faults (`make mutants`,
  `dv/mutants/README.rst`), 20 are killed by unit benches, 3 are proved
  equivalent by eqy, 2 are waived with written reasons (`m10`, `m19`), and
  2 left the table (one does not build, one line is gone). Three survive:
  `m23` and `m25` in `kur_tse.sv` and `m29` in `kur_subst.sv` read as
  equivalent, but their eqy proofs did not finish within 1,500 s, so they
  count as failures, and the last whole-table run ends 25 passed, 3
  failed. Two replacement rows are still to be drawn.
