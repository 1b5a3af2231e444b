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
and `make test` runs the regression of `dv/tests/regression.list`. `make
synth` synthesizes the design at the ASAP7 slow corner.
