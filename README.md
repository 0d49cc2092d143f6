# Horley-TCE

Horley-TCE is a cluster-ordering engine for the readout concentrator of a gas
TPC with 256 pads. It takes frames of up to 1,024 hits over 64 time bins on a
64-bit AXI4-Stream input, holds two frames in flight, and sends every frame
out again so that each cluster leaves as one contiguous, end-to-end ordered
group. Build F sends the hits word for word with a two-word record after each
cluster. Build S sends one summary record per cluster. Configuration and
status use APB4. The target clock is 480 MHz on ASAP7. This revision is a
release candidate for 1.0 (VERSION register 0x0001_0000). It is not released,
because its layouts do not yet meet the sign-off rules (see known issues).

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
                  +------>| hrl_hitbuf: 12 segments|-----+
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
  centroids from a pipelined divider that takes a pair of dividends every
  four cycles. Frame records with sequence number,
  counts and flags.
- Input held back only by the output, the walk and the two frame contexts,
  for any sequence of frame sizes. A commit queue of 2,048 entries holds a
  whole frame while its context is still walked, the ID stack and record
  rings are shared by consecutive frames, and the F payload is a ring of 12
  segments of 2,048 words.
- Every RAM is built from the fakeram7 shape that fits it best, and every
  macro row sits behind a clock gate whose enable comes from flops. A frame
  context's RAMs are clocked around its commits and through its walk, a
  payload segment while it holds a frame and the ring RAMs only when
  accessed, so an idle context, a free payload segment or an unused ring part
  sees no clock edge.
- APB4 registers: identification, control, status, counters and drain
  measurement. The C header is `sw/hrl_tce_regs.h`.

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, `doc/design_review.rst` lists the review
findings and the tests that cover them, and `doc/verification.rst` gives the
test plan and the proofs.

## Running

```
make lint     # Verilator -Wall and slang, both builds
make test     # reference-model cases in both builds, label check, model self-tests
make elab     # Yosys elaboration, latch, loop and driver checks, both builds
make coverage # line, branch and cover-point coverage, merged from the runs of make test
make formal   # SymbiYosys proofs of the walk and of emit at the small size
make mutants  # the deliberate test bugs of dv/mutants/table.md
make synth    # ASAP7 synthesis and slow-corner timing of both builds (outside CI)
make -C syn macros  # macros per shape, both builds and sizes, checked against the flow configs
make power    # OpenSTA report_power from simulation activity, both builds (outside CI)
make pnr      # placement and routing of both builds at 128 hits a frame (outside CI)
make -C syn pnr-cells  # standard cells and macros per module at the layout size
make -C syn gate-audit # no clock-gate enable depends on RAM read data, both builds
make gls      # gate-level test from X of the layout-size netlists in Icarus (outside CI)
```

`.ci/run` installs what these need and runs lint, test, elab, coverage,
formal and mutants. The EDA tools (Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, Icarus Verilog, OpenROAD) and the OpenROAD flow
platform files, read through `FLOW_HOME`, are expected on the machine.

## Verification

The reference model (`dv/model/hrl_model.py`) is written from the
specification alone and produces the exact output stream and register values
for each case of `dv/tests/cases/hrl_cases*.py`. It also computes each rate
case's bound from the ideal schedule of the specification
(`dv/model/hrl_rate.py`). The testbench (`dv/tb/hrl_tb.sv`) drives the case
with random input gaps and output backpressure, from random flop and RAM
state, compares every output beat, runs the APB accesses and resets of the
case, offers a word throughout every reset, reads STATUS in the first cycle
after INIT, and stops on a cycle watchdog. Checker modules with concurrent
assertions are bound into every unit and the top (`dv/checkers/`). Every F
case also passes a check with `scipy.ndimage.label` that each cluster lies in
one component and each unbranched component leaves as one cluster. The walk
and emit units have testbenches of their own in `dv/tests/`.

## Measured results

Figures from the runs of this revision. Each names the make target that
measured it.

| figure | value | target | measured by |
|---|---|---|---|
| top-level cases against the model, both builds | 183 passed, 0 failed: every case of both builds with its label check, the model self-tests and the walk and emit unit benches | all pass | `make test` |
| drain of a frame of n hits, every topology | 5n + 1 cycles | at most max(W, 5n) + 64, equal across topologies | `make test` (drain_topology) |
| gap between back-to-back walks | 0 cycles (bound assertion) | 0 | `make test` (back_to_back_small) |
| sustained input, every rate case below, both builds | 100.0% to 100.3% of the bound | at least 98% of the bound | `make test` (rate_*) |
| enabled-flop fraction at 10% input load | 4.29% (F), 3.49% (S) | at most 15% | `make test` (power_low) |
| enabled-flop fraction at full load | 10.13% (F), 8.50% (S) | for comparison | `make test` (power_full) |
| cell-bank accesses per hit, fill and walk | 1.99 and 6.93 | at most 2 and 7 | `make test` (power_low) |
| macro rows clocked per cycle | 14.38 of 66 (F), 11.02 of 36 (S) at 10% load; 26.16 (F), 19.23 (S) at full load | no edge to a RAM that no frame holds (bound assertions) | `make test` (power_low, power_full) |
| line and branch coverage, both builds | 100.0% of 331 line points, 99.8% of 556 branch points (F and S merged), every cover point hit | 90% | `make coverage` |
| deliberate test bugs (30 one-line RTL mutants) | all 30 killed, none equivalent, none waived | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| walk proof at 16 channels, 8 bins, 16 hits | unbounded, 1-induction on the real hrl_walk, hrl_pend and hrl_idstore, frames of up to 16 hits in both contexts, aborts and scrub included; cover reached at step 82 | each hit once, neighbors, no context mixing, release at 5n | `make formal` |
| emit proof at 16 channels, 8 bins, 16 hits | frame order, tlast, output hold and frame done proved unbounded (3-induction, build F); hit and cluster order bounded to 15 cycles only, see known issues | each hit once, end-to-end order, frames in order | `make formal` |
| synthesis, F, full size | 71,989 cells, 66 fakeram7_2048x39 macros, 230,862 um2, worst setup slack +412 ps | 2,083 ps at the slow corner | `make synth` |
| synthesis, S, full size | 61,834 cells, 36 macros, 128,862 um2, worst setup slack +421 ps | 2,083 ps at the slow corner | `make synth` |
| power, F, slow corner, 480 MHz | 13.3 mW at 10% load, 23.0 mW at full load; macros 71.5% and 77.6% of it (8.5 mW of macro leakage) | printed | `make power` |
| power, S, slow corner, 480 MHz | 8.0 mW at 10% load, 12.6 mW at full load; macros 63.0% and 68.3% of it (4.6 mW of macro leakage) | printed | `make power` |
| layout, F, 256 hits a frame | not routed. Best of two runs: after clock tree synthesis, worst setup slack +0.4 ps and hold +0.2 ps at WC on the RTL before the rate change; −124 ps setup (135 end points) and 61 hold violations on this RTL. See known issues | routed, 0 router violations, no negative setup or hold slack at WC and BC | `make pnr` |
| layout, S, 256 hits a frame | not routed (detailed routing did not finish in the session). After global routing on this RTL: worst setup slack +19.3 ps at WC, no setup or hold violation, 30 macros. See known issues | routed, 0 router violations, no negative setup or hold slack at WC and BC | `make pnr` |
| gate-level test from X, layout-size netlist | PASS in both builds (case smoke, 61 and 28 output beats) | PASS, control outputs known from the first cycle after reset | `make gls` |

Sustained input with the output always ready and the input always valid, in
words per cycle, measured at the output over frames 10 to 209 as the
specification defines it, against the bound of the ideal schedule
(`make test`, cases rate_*). The limit column names the term of the schedule
that sets the bound.

| case | F measured | F bound | F limit | S measured | S bound | S limit |
|---|---|---|---|---|---|---|
| 15 samples, n = 1 | 0.5556 | 0.5556 | output | 0.6250 | 0.6250 | output |
| 15 samples, n = 2 | 0.6693 | 0.6693 | output | 1.0030 | 1.0000 | input |
| 15 samples, n = 3 | 0.7353 | 0.7353 | output | 1.0003 | 1.0000 | input |
| 15 samples, n = 4 | 0.7831 | 0.7831 | output | 1.0000 | 0.9990 | output |
| 15 samples, n = 8 | 0.8634 | 0.8634 | output | 1.0000 | 0.9990 | output |
| 15 samples, n = 16 | 0.8977 | 0.8977 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 64 | 0.9388 | 0.9388 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 1,024 | 0.9381 | 0.9381 | output | 1.0000 | 1.0000 | input |
| random sizes 1 to 1,024 | 0.9416 | 0.9416 | output | 0.9470 | 0.9462 | output |
| alternating 1,024 and 1 | 0.7144 | 0.7144 | output | 0.7144 | 0.7144 | context |
| rising then falling ramp | 0.9408 | 0.9409 | output | 0.9914 | 0.9906 | output |
| 1 sample, n = 1 | 0.3077 | 0.3077 | context | 0.2500 | 0.2500 | output |
| 1 sample, n = 64 | 0.4000 | 0.4000 | walk | 0.4000 | 0.4000 | walk |

A measured figure can exceed its bound by a few parts in a thousand, because
the window starts and ends on output beats while the ideal schedule counts
whole frames. Before the commit queue, the rings and the payload segments,
the same cases measured 38% to 92% of their bounds for n of 1 to 4, random
and alternating sizes.

The enabled-flop fraction is counted by the bound power checker from the flop
enables and clock gates themselves, over every register bit that the RTL
declares: 9,069 in F and 7,576 in S. Synthesis at full size (`make synth`)
keeps 8,925 and 7,200 flops of them. The others are constant or unused in
their build, for example the committed field of the parse summaries or, in
S, the payload pointers of the parse pipeline. Synthesis slack is taken after
synthesis with ideal clocks and without the reset-synchronizer paths, which
are timed only once the reset tree is buffered.

Every macro row sits behind its own clock gate, whose enable comes from flops
(`make -C syn gate-audit`). A frame context's cell banks, hit table and
pointer table are clocked around each of its commits and through its walk, a
payload segment while it holds a frame, and the ring and queue RAMs only in a
cycle in which they are accessed. Before this revision the gates of the
context RAMs followed each access, which gave 0.93 macro clock enables per
cycle at 10% load and 7.92 at full load in F, and 13.3 and 23.0 mW. That
enable was decoded from the walk's neighbor choice, which depends on the
previous bank read, and missed setup after clock tree synthesis (see known
issues). Most of the macro power at 10% load is the leakage of the fakeram
Liberty models, which does not depend on load.

The layout is made at 128 hits a frame (HIT_W = 7 under the define
`HRL_LAYOUT`, make variable `HRL_SIZE=layout`) with all 256 channels and 64
bins, from the same config and SDC as `make synth`, because both builds are
over 40,000 cells at full size. This is the smallest size at which every RAM
indexed by hit number is still built from macros. The hits per frame set the
depth of the hit tables, pointer tables, commit queue, ID stack and its ring,
record ring, frame queue and payload segments, the width of hit numbers and
counts, and the width of the pending registers and their encoders, which
hold 128 bits here against 1,024 at full size. The cell banks, the walk's
neighbor logic and the channel and bin arithmetic of ingest and emit,
including the centroid divider, do not depend on it and keep their full
size. The layout therefore times the loop from a bank's read data through
the neighbor choice to the next bank access, the bank clock-gate enables and
the record arithmetic as they are at full size. It does not time the
full-size pending register and its two-level encoder on the way to the
walk's choice of the next hit, nor the deeper tiling and wider read
multiplexers of the full-size RAMs. Only `make synth` times these, with
ideal clocks. Ports are timed against the clock at the reset synchronizer
with 30% of the period as the maximum and 0 as the minimum delay. The
fakeram Liberty has no corners, so memory paths use the same figures at WC
and BC. `make gls` runs the cases smoke and record_mix on the synthesized
netlist of each build at the layout size, in Icarus, from X, with the
project's own models of the fakeram macros, and fails on any unknown bit of
an output that the specification defines in that cycle.

The layout report counts standard cells after synthesis (synth) and in the
routed design (cells). The routed count includes the buffers, inverters and
clock tree that the flow adds, and one tie cell for each unused set pin of
an asynchronous-reset flop, but no tap, end cap or fill cells. Both counts
must stay below 40,000.

## Known issues

- `make pnr` has not produced a routed layout of either build. Two runs were
  made at 256 hits a frame. The first, on the RTL before the rate change,
  stopped in routing because detailed routing of one build needs about 18 GB
  and the two builds ran at once (the target now runs them one after the
  other). The second, on this RTL, reached detailed routing in S (worst setup
  slack +19.3 ps at WC after global routing, no setup or hold violation) and
  was stopped at 30% of the first routing pass, at 19.8 GB, to leave memory
  for the test run; F was stopped after clock tree synthesis. Router DRC, hold
  after routing and the BC corner are therefore not measured, and the
  gate-level test has run on the synthesized netlist only, not on a routed
  one.
- F misses timing after clock tree synthesis at 256 hits a frame: worst setup
  slack −124 ps (period 2,207 ps) and 61 hold violations at WC. The worst path
  runs from a cell-bank read-data flop through the walk's neighbour choice to
  the enable of the clock gate in front of the next bank's macro, which must
  arrive before the clock reaches the gate, earlier than the macro's own
  clock. The bank gates of a context are now opened by a flop for as long as
  the context holds a frame, which removes that path, but neither build has
  been synthesized or laid out again since.
- The synthesis, power and layout figures above predate the frame-context and
  payload gates that are opened for a whole frame. Macro clock power rises
  with them, because a held context's banks and a held payload segment see an
  edge in every cycle, and has not been measured with `make power`.
- At 256 hits a frame F is 52,063 cells after synthesis and S 42,232, so the
  reduced size does not bring either build under 40,000 cells. Layout unit by
  unit was not tried.
- The order of a frame's hits and clusters at the emit output is checked
  formally only by bounded model checking, 15 cycles from reset (make formal,
  emit task cluster). That reaches the first hit words of the first frame, but
  no reversed first side of two or more hits (about 20 cycles), no cluster
  record (about 25), no frame with hits behind another one and no wrap of the
  ID stack or record ring. Two attempts at an unbounded result did not close.
  abc pdr on the whole harness was still undecided after 25 minutes, with 12
  of 17 outputs open. k-induction closes for the frame checks (tlast, frame
  order, output hold, frame_done, and the watched frame's record and counts)
  with 43 and 63 harness invariants, but the cluster checks would also need
  invariants on the ID stack ring contents, the walker, the item queue and the
  beats in flight. The same checks run in simulation in the bound checker
  hrl_emit_order_checker, in every case of make test and in the emit unit
  testbench, where all three rings wrap several times.
- The emit proof covers build F only. Build S has no ID stack, and its frame
  and record order is checked in simulation by the same checker.
- The proof of the watched frame's record (emit task records, 13 minutes) and
  the cover that runs a watched frame to its frame record (emit task
  cover_frame, 12 minutes) run with make formal-emit-full, not in CI.
- The cell banks use 11 of the 39 bits of their fakeram7_2048x39 macros
  (9 at the layout size), because every smaller shape needs at least eight
  macros for 2,048 words and costs more once the placement halo is counted.
  They hold a quarter of the macro area in F and half of it in S.
- The emit accumulators (moment sums and cluster charge) have no reset. A
  gate-level run from X on an earlier netlist showed an unknown centroid bit
  from X pessimism in Icarus; the current netlists pass.
- s_axis_tready falls up to four entries before the commit queue is full,
  because the ready flop reserves room for two words of two entries each and
  ignores a pop in the same cycle. No rate case is affected.
- The power checker counts every declared register bit, 373 more than
  synthesis keeps in F and 603 more in S, so the enabled-flop fraction it
  prints is low by about 4% (F) and 7% (S) of its value. The widths follow the
  declarations, but a register added to the RTL must still be added to the
  checker with its enable.
- STATUS.EMIT_BUSY and STATUS.PAYLOAD_BUSY are compared with the model only at
  idle. Under traffic only the bits that the specification fixes at zero are
  checked.
