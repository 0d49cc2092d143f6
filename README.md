# Horley-TCE

Horley-TCE is a cluster-ordering engine for the readout concentrator of a gas
TPC with 256 pads. It takes frames of up to 1,024 hits over 64 time bins on a
64-bit AXI4-Stream input, holds two frames in flight, and sends every frame
out again so that each cluster leaves as one contiguous, end-to-end ordered
group. Build F sends the hits word for word with a two-word record after each
cluster. Build S sends one summary record per cluster. Configuration and
status use APB4. The target clock is 480 MHz on ASAP7.

```
            +------------+ commit  +---------------------------------+
 s_axis --->| hrl_ingest |-------->| context 0          context 1    |
            +------------+         | hrl_idstore        hrl_idstore  |
                  |                | hrl_pend           hrl_pend     |
                  |                +---------------------------------+
                  |                      | walk
                  |  payload (F)   +----------+     +----------+
                  +--------------->| hrl_walk |---->| hrl_emit |---> m_axis
                  |                +----------+     +----------+
                  |                                      ^
                  |       +------------------------+     | payload (F)
                  +------>| hrl_hitbuf: 3 slots    |-----+
                          +------------------------+
            +-----------------------------------------------------+
 APB4 ----->| hrl_ctl: sequencing, INIT, scrub, registers         |
            +-----------------------------------------------------+
```

## Features

- Both builds from one RTL, selected by the `BUILD` parameter of `hrl_top`
  (file lists `rtl/hrl_f.f` and `rtl/hrl_s.f`).
- Format checks with drop and count, abort on loss of step, overflow with a
  keep or drop policy, run-time time-bin shift.
- Collision detection per cell, collision hits emitted as flagged
  singletons.
- A walk of exactly five cycles per hit with a return register, so
  unbranched components leave as one cluster, and an ID stack that turns the
  walk order into end-to-end order.
- Cluster records with charge, peak, extents, flags and charge-weighted
  centroids from a pipelined divider. Frame records with sequence number,
  counts and flags.
- Two frame contexts, two emission buffers and three payload slots, with a
  commit queue that lets the input run ahead of a context still being
  walked.
- APB4 registers: identification, control, status, counters and drain
  measurement. The C header is `sw/hrl_tce_regs.h`.

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, `doc/design_review.rst` lists the review
findings and the tests that cover them, and `doc/verification.rst` gives the
test plan.

## Running

```
make lint     # Verilator -Wall and slang, both builds
make test     # reference-model cases in both builds, label check, model self-tests
make elab     # Yosys elaboration, latch, loop and driver checks, both builds
make coverage # line, branch and cover-point coverage over every case
make formal   # SymbiYosys proof of the walk at the small size
make mutants  # the deliberate test bugs of dv/mutants/table.md
make synth    # ASAP7 synthesis and slow-corner timing of both builds (outside CI)
make power    # OpenSTA report_power from simulation activity (outside CI)
```

`.ci/run` installs what these need and runs every target but synth and
power. The EDA tools
(Verilator 5.052, slang, Yosys with read_slang) and the OpenROAD flow
platform files, read through `FLOW_HOME`, are expected on the machine.

## Verification

The reference model (`dv/model/hrl_model.py`) is written from the
specification alone and produces the exact output stream and register values
for each case of `dv/tests/cases/hrl_cases.py`. The testbench
(`dv/tb/hrl_tb.sv`) drives the case with random input gaps and output
backpressure, from random flop and RAM state, compares every output beat,
runs the APB accesses and resets of the case, and stops on a cycle watchdog.
Checker modules with concurrent assertions are bound into every unit and the
top (`dv/checkers/`). Every F case also passes a check with
`scipy.ndimage.label` that each cluster lies in one component and each
unbranched component leaves as one cluster. The walk has a unit testbench of
its own in `dv/tests/walk/`.

## Measured results

Figures from the runs of this revision. Each names the make target that
measured it.

| figure | value | target | measured by |
|---|---|---|---|
| top-level cases against the model, both builds | all pass, label check included | all pass | `make test` |
| drain of a frame of n hits, every topology | 5n + 1 cycles | at most max(W, 5n) + 64, equal across topologies | `make test` (drain_topology) |
| gap between back-to-back walks | 0 cycles (bound assertion) | 0 | `make test` (back_to_back_small) |
| S input at W = 5n, frame sizes rising, output ready | 15,530 beats in 15,530 cycles | one word per cycle | `make test` (throughput_s) |
| F input, equal n and W, output ready: end-entry tracks, mid-entry tracks, scattered singletons | 7,680 beats in 7,719, 7,680 and 7,976 cycles | within W / (W + 2C + 2) (bounds 7,768, 7,768, 10,828) | `make test` (throughput_f) |
| enabled-flop fraction at 10% input load | 4.73% (F), 3.70% (S) | at most 15% | `make test` (power_low) |
| enabled-flop fraction at full load | 10.12% (F), 8.18% (S) | for comparison | `make test` (power_full) |
| cell-bank accesses per hit, fill and walk | 1.99 and 6.93 | at most 2 and 7 | `make test` (power_low) |
| line and branch coverage, both builds | 99.4% of line blocks, 99.8% of branches, every cover point hit | 90% | `make coverage` |
| deliberate test bugs (30 one-line RTL mutants) | 29 killed, 1 proved equivalent (M24), none waived | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| walk proof at 16 channels, 8 bins, frames of up to 3 hits | bounded, passes to depth 36; every cover reached | each hit once, neighbors, no context mixing, release at 5n | `make formal` |
| synthesis, F | 65,410 cells, 56 fakeram7_2048x39 macros, 196,442 um2, worst setup slack +670 ps | 2,083 ps at the slow corner | `make synth` |
| synthesis, S | 59,954 cells, 28 macros, 101,775 um2, worst setup slack +674 ps | 2,083 ps at the slow corner | `make synth` |
| power, F, slow corner, 480 MHz | 82.9 mW at 10% load, 84.1 mW at full load | printed | `make power` |

The enabled-flop fraction is counted by the bound power checker from the flop
enables and clock gates themselves, over 9,222 flop bits in F (synthesis keeps
8,844 flops). Synthesis slack is taken after synthesis with ideal clocks and
without the reset-synchronizer paths, which are timed only once the reset tree
is buffered. About 95% of the power figure is the clock power that the
fakeram Liberty model charges every macro on every cycle, so it barely changes
with load.

## Known issues

- In S a frame with more hits than the next one stalls the input for up to
  five cycles per hit of the difference, as the specification states, since
  the frame after next must wait for its context.
- The arrays are built from fakeram7_2048x39 macros only, so most macro bits
  are unused (cell banks use 11 of 39 bits, 1,024-deep arrays half of the
  depth) and the macros take 96% of the area.
- The macro clocks are not gated, so the power figure is dominated by macro
  clock power at any load.
- `make pnr` (placement, routing, both corners, hold with real clocks, gate-level
  test from X) is not built. Timing is checked after synthesis at the slow
  corner only.
- Frames of very few hits are limited by the per-frame latency of the walk,
  record and emission chain rather than by the walk slot. A probe during
  development saw about 16 cycles per one-hit frame in S, below the stated
  min(1, W / 5n). No make target measures this yet.
- The formal proof of the walk (`make formal`) is bounded: depth 36, frames of
  at most three hits, with spec-level models of the banks, hit table and pend
  register. Rings need four hits and are covered by simulation only.
