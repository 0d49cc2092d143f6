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
 s_axis --->| hrl_ingest |-------->| hrl_idstore, contexts 0 and 1   |
            +------------+         | context 0          context 1    |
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
  for any sequence of frame sizes while the frames accepted and not yet sent
  fit the commit queue and the 4,096 frames of the emission rings. A commit
  queue of 2,048 entries holds a whole frame while its context is still
  walked, the ID stack and record rings are shared by consecutive frames, and
  the F payload is a ring of 12 segments of 2,048 words that consecutive
  frames share, in banks that serve a write and a read in the same cycle.
- Every RAM is built from the fakeram7 shape that fits it best, and every
  macro row sits behind a clock gate whose enable comes from flops. Each
  cell bank, table row, payload bank and ring RAM is clocked only in the
  cycles of its own accesses, with flops loaded a cycle ahead for the walk's
  bank reads, so an idle context, a payload bank without an access or an
  unused ring part sees no clock edge.
- APB4 registers: identification, control, status, counters and drain
  measurement. The C header is `sw/hrl_tce_regs.h`.

The specification is the Horley-TCE interface specification
(`doc/interface.rst`), and the design is described in Horley-TCE
architecture (`doc/architecture.rst`). The Design review
(`doc/design_review.rst`) lists the review findings with the test or run
that checks each, and Horley-TCE verification (`doc/verification.rst`) gives
the test plan and the proofs.

## Running

```
make lint     # Verilator -Wall and slang, both builds
make test     # reference-model cases in both builds, label check, model self-tests
make elab     # Yosys elaboration, latch, loop and driver checks, both builds
make coverage # line, branch and cover-point coverage, merged from the runs of make test
make formal   # SymbiYosys proofs of the walk and of emit at the small size
make formal-emit-faults  # the deliberate emit order faults of formal/emit_order_faults.md (outside CI)
make mutants  # the deliberate test bugs of dv/mutants/table.md
make synth    # ASAP7 synthesis and slow-corner timing of both builds (outside CI)
make -C syn macros  # macros per shape, both builds, checked against the flow configs
make power    # OpenSTA report_power from simulation activity, both builds (outside CI)
make pnr      # layout of every unit of both builds at full size, with gls and sta-top on it (outside CI)
make -C syn synth-F_ingest  # one unit synthesized alone and timed against the port budgets (outside CI)
make -C syn sta-top-F  # timing of the assembled block over the routed units at WC and BC (outside CI)
make -C syn pnr-cells  # standard cells and macros per module, both builds (outside CI)
make -C syn gate-audit # no clock-gate enable depends on RAM read data, both builds
make gls      # gate-level test from X of the full-size netlists in Icarus (outside CI)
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
with random input gaps and output backpressure from generators of its own,
seeded per case, or with handshakes that alternate every cycle, from random
flop and RAM state, compares every output beat, runs the APB accesses and
resets of the case, offers a word throughout every reset, reads STATUS in the
first cycle after INIT, checks every STATUS and counter read under traffic
against the port timing of the specification, and stops on a cycle watchdog.
At the ports it also checks that APB has no wait states, that s_axis_tready
stays low through INIT and never follows s_axis_tvalid within a cycle, and
that a stalled output beat is held. Four cases of each build run again from
all-zero and all-one state and must give the same output beats on the same
cycles. Checker modules with concurrent assertions are bound into every unit
and the top (`dv/checkers/`). Every case of both builds also passes a check
with `scipy.ndimage.label` that each unbranched component leaves as one
cluster. In F each cluster must also lie in one component, and in S each
such component must match one cluster record in hit count, extents and
charge. The walk and emit units have testbenches of their own in
`dv/tests/`.

## Measured results

Each figure names the make target that measured it. Figures are from this
revision unless the row says otherwise. A layout row names the revision it
was run on.

| figure | value | target | measured by |
|---|---|---|---|
| top-level cases against the model, both builds | 363 passed, 0 failed: every case of both builds (88 each) with its label check, the runs of smoke, random_mix, double_abort and reset_fill from all-zero and all-one state compared cycle for cycle with the random run, the model self-tests and the walk and emit unit benches | all pass | `make test` |
| drain of a frame of n hits, every topology | 5n + 1 cycles (DRAIN_LAST against the model) | at most max(W, 5n) + 64, equal across topologies | `make test` (drain_topology) |
| gap between back-to-back walks | 0 cycles (bound assertion) | 0 | `make test` (back_to_back_small) |
| sustained input, every rate case below, both builds | 99.8% to 100.3% of the bound | at least 98% of the bound | `make test` (rate_*) |
| STATUS bits and counters under traffic | 473,388 STATUS reads and 638,726 counter and drain register reads in the 174 runs of revision 21031a6 (87 cases of each build), each checked at its access phase against the port-event rules of the specification, no mismatch. ctl_drain_clear: every DRAIN_MAX write that meets a drain end keeps the drain, 164 writes in each build | no mismatch | `make test` |
| enabled-flop fraction at 10% input load | 4.98% (F), 4.25% (S) | at most 15% | `make test` (power_low) |
| enabled-flop fraction at full load | 12.34% (F), 10.11% (S) | for comparison | `make test` (power_full) |
| cell-bank accesses per hit, fill and walk | 1.99 and 6.93 | at most 2 and 7 | `make test` (power_low) |
| macro clock enables per cycle | 0.87 of 104 macros (F), 0.41 of 60 (S) at 10% load; 7.80 (F), 3.55 (S) at full load | no edge to a RAM that no frame holds, every macro row's gate open in every cycle with an access to that row (bound assertions) | `make test` (power_low, power_full) |
| clock-gate enables | no enable depends on RAM read data, both builds | none | `make -C syn gate-audit` |
| line and branch coverage, both builds | 99.4% of 355 line points, 99.7% of 578 branch points (F and S merged, on 73016b6), every cover point hit. The points left are the constant functions of hrl_emit_div, which run only at elaboration | 90% | `make coverage` |
| deliberate test bugs (30 one-line RTL mutants) | all 30 killed, none equivalent, none waived | every row killed or proved equivalent, at most 2 waived | `make mutants` |
| CI run, clean clone, empty HOME | on 7adfaf8, whose RTL is this revision's: passed in 1,201 s on this 8-core machine, with a layout run of ingest finishing beside it for its first minutes. make test 363 passed, coverage 99.4% of 356 lines and 99.7% of 578 branches, formal all PASS unbounded, 30 of 30 mutants killed | under 30 minutes | `.ci/run` |
| walk proof at 16 channels, 8 bins, 16 hits | unbounded, 1-induction on the real hrl_walk, hrl_pend and hrl_idstore, frames of up to 16 hits in both contexts, aborts and scrub included, with the walk's bank gates and row select proved against its accesses; cover reached at step 82 | each hit once, neighbors, no context mixing, release at 5n | `make formal` |
| emit proof at 16 channels, 8 bins, 16 hits | build F: frame order, tlast, output hold and frame done proved unbounded (3-induction); order of hits, cluster records and frame records proved unbounded with watched entries (1-induction, 170 harness invariants) until the 65,537th frame after reset starts; bounded response proved unbounded on the results of the order proof (7-induction, 27 response invariants): the watched frame's frame record, and its watched hits and cluster record before it, leave within 6,874 ready cycles of the end of its walk. E1 to E4 of `formal/emit_order_faults.md` each stop the order proof, and E5, a stall at the ID stack wrap, passes it and stops the response proof. All seven results of make formal pass on this revision, the response task the longest. See known issues | each hit once, end-to-end order, frames in order, each hit out within a bound | `make formal`, `make formal-emit-faults` |
| macros, full size | F: 104 (56 fakeram7_2048x39, 16 of 128x64, 32 of 256x32), 206,685 um2, 65.3% of macro bits used. S: 60 (28 of 2048x39, 32 of 128x64), 106,392 um2, 54.6% | shapes that fit the arrays | `make -C syn macros` |
| synthesis, F, full size | 69,383 cells, 9,048 flops, 104 macros, 213,265 um2, worst setup slack +409.0 ps (an APB read), +813.2 ps register to register (the commit queue's write index to a queue macro address), worst clock-gate enable +1,049.1 ps, ideal clocks | 2,083 ps at the slow corner | `make synth` |
| synthesis, S, full size | 58,851 cells, 7,230 flops, 60 macros, 112,417 um2, worst setup slack +411.2 ps, +846.6 ps register to register, worst clock-gate enable +1,088.9 ps, ideal clocks | 2,083 ps at the slow corner | `make synth` |
| synthesis of each unit alone, full size | every budget row met with ideal clocks. Worst port path 78.3 ps (F ingest, the collision check), then 130.1 ps (F hitbuf, the walk's pointer-table request); register to register at least +809.7 ps. Every unit of both builds was synthesized on 21031a6, before the collision check moved into the loop, and not since (see known issues). Figures per unit and row in Horley-TCE architecture (Layout partitions) | no negative slack | `make -C syn synth-F_ingest` and the like |
| power, F, slow corner, 480 MHz | 17.8 mW at 10% load and 27.8 mW at full load, of which the macros take 80.7% and 81.5% (13.4 mW of macro leakage) | printed | `make power` |
| power, S, slow corner, 480 MHz | 10.6 mW at 10% load and 14.6 mW at full load, of which the macros take 76.1% and 75.0% (7.7 mW of macro leakage) | printed | `make power` |
| layout, loop of F at full size (walk, cell banks, hit tables, both pending registers) | not routed on this revision. A run on 08ddb63 (32 macros, core 127,676 um2) reached detailed routing after 32 minutes with WC setup -129.2 ps after global routing, from ingest_store_cell_en through the collision check to a hit table macro, and its detailed routing with 8 threads was killed by the kernel at 24.4 GB in the first iteration. This revision's RTL removes that path (Design review, R8-3), but the loop has not been laid out on it | every net routed, 0 router violations, no negative setup or hold slack at WC and BC | `make -C syn pnr-F_loop` |
| layout, ctl of F and S at full size | routed on this revision (d07fe37 inputs, checksums pass): F 3,477 cells after synthesis, 4,312 routed, 0 router violations, WC setup +83.4 ps, hold +53.6 ps, BC setup +206.4 ps, hold +13.6 ps, flow 1,039 s; S 3,577 and 4,384 cells, 0 violations, WC +56.9/+53.4 ps, BC +177.1/+15.2 ps, flow 1,061 s. Recovery and removal met at both corners | as for the loop | `make -C syn pnr-F_ctl`, `pnr-S_ctl`, `make -C syn pnr-report` |
| layout, ingest of F at full size, 25% utilization | routed on this revision: 7,474 cells after synthesis, 9,222 routed, 24 macros, 0 router violations, WC setup +111.4 ps, hold +81.3 ps, BC setup +216.2 ps, hold +20.7 ps, recovery and removal met. Flow 2,162 s, detailed routing 24:23 at a peak of 13.8 GB | as for the loop | `make -C syn pnr-F_ingest` |
| layout, emit of F and S (hand-placed macros) | not routed. Runs through global routing on the floorplan of this revision (emit RTL unchanged): macro placement passes, core 76,000 um2 (F) and 57,868 um2 (S), WC setup +122.1 ps and +118.5 ps, WC hold +73.2 ps and +53.4 ps, BC hold +20.0 ps, 0 routing overflow, 1.3 GB | as for the loop | `make -C syn pnr-F_emit`, `pnr-S_emit` |
| layout, hitbuf of F (hand-placed macros) | not routed. Floorplan and placement pass on a core of 105,000 um2 | as for the loop | `make -C syn pnr-F_hitbuf` |
| layout, loop and ingest of S | not run on this revision | as for the loop | `make pnr` |
| timing of the assembled block, hrl_top over the unit netlists | F with the routed ctl (8af5606) and ingest (7c889f2) and the other units synthesized (STA_STAGE=mix): the reference flops of ctl arrive at 125.3 to 136.7 ps (WC) and 67.1 to 72.4 ps (BC), those of ingest at 283.5 to 295.8 ps and 163.3 to 170.8 ps, so the skew between the two is 170.5 ps at WC and 103.7 ps at BC, and rows between ctl, ingest and emit and the s_axis port miss hold by up to 147.5 ps. With every unit synthesized and ideal clocks (STA_STAGE=unit_synth) no class of path has negative slack in F or S, worst setup +368.5 ps (F, APB), worst hold +1.4 ps (inside emit, BC). The nets of hrl_top are ideal | every unit routed, skew within 25 ps (hold) and 50 ps (setup), no negative slack at WC and BC | `make -C syn sta-top-F`, `sta-top-S` |
| gate-level test from X, full-size netlists of `make synth` | smoke and record_mix PASS in both builds (61 and 725 output beats in F, 28 and 152 in S), every beat compared bit for bit, no unknown output bit. flow_ring_wrap_short, which takes the ID stack ring (F) and the cluster record ring round in 27,604 cycles (F) and 27,208 (S), PASS in both builds (16,910 and 16,620 beats, 10 and 7 minutes of Icarus) | PASS, control outputs known from the first cycle of reset | `make gls` |
| gate-level test from X, hrl_top over the synthesized netlists of its units | F and S: smoke, record_mix and flow_ring_wrap_short PASS with the same beats and cycles as on the full netlists (flow_ring_wrap_short 10 and 7 minutes). The units ingest, loop, emit and ctl run under hand-written adapters (Horley-TCE verification, Gate-level test), ctl with the ports of the reset synchronizer that it holds. The units of S are built with BUILD = BUILD_S, their own default under HRL_BUILD_S | PASS | `make gls GLS_STAGE=unit_synth` |
| gate-level test from X, hrl_top with routed units and the RTL of the others | F with the routed ctl (8af5606) and the routed ingest (7c889f2): smoke, record_mix and flow_ring_wrap_short PASS with the same beats and cycles as on the full netlists (flow_ring_wrap_short 6 minutes). F and S with the routed ctl alone: the same three PASS (4 to 5 minutes each for flow_ring_wrap_short). The ctl RTL of 8af5606 is this revision's but for a comment in hrl_pkg. The ingest of 7c889f2 still holds the collision check that 08ddb63 moved into the loop, and the routed ingest of this revision has not been simulated. No run with a routed loop, hitbuf or emit, or with every unit routed (`make gls GLS_STAGE=final`), has been made, because those units are not routed. The RTL units are elaborated by Yosys, because Icarus cannot compile the RTL | PASS for every routed unit | `make gls-F GLS_STAGE=final GLS_NETLIST_UNITS="ctl ingest"`, `make gls GLS_STAGE=final GLS_NETLIST_UNITS=ctl` |

Sustained input with the output always ready and the input always valid, in
words per cycle, measured at the output as the specification defines it,
over frames 10 to 209 or, for the last three rows, over the last three of the
four groups, against the bound of the ideal schedule (`make test`, cases
rate_*). The limit column names the term of the schedule that sets the
bound.

| case | F measured | F bound | F limit | S measured | S bound | S limit |
|---|---|---|---|---|---|---|
| 15 samples, n = 1 | 0.5556 | 0.5556 | output | 0.6250 | 0.6250 | output |
| 15 samples, n = 2 | 0.6693 | 0.6693 | output | 1.0030 | 1.0000 | input |
| 15 samples, n = 3 | 0.7353 | 0.7353 | output | 1.0003 | 1.0000 | input |
| 15 samples, n = 4 | 0.7831 | 0.7831 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 8 | 0.8634 | 0.8634 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 16 | 0.8977 | 0.8977 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 64 | 0.9388 | 0.9388 | output | 1.0000 | 1.0000 | input |
| 15 samples, n = 1,024 | 0.9381 | 0.9381 | output | 1.0000 | 1.0000 | input |
| random sizes 1 to 1,024 | 0.9416 | 0.9416 | output | 0.9470 | 0.9470 | context |
| alternating 1,024 and 1 | 0.7144 | 0.7144 | output | 0.7144 | 0.7144 | context |
| rising then falling ramp | 0.9408 | 0.9409 | output | 0.9914 | 0.9914 | output |
| 1 sample, n = 1 | 0.3077 | 0.3077 | context | 0.2500 | 0.2500 | output |
| 1 sample, n = 64 | 0.4000 | 0.4000 | walk | 0.4000 | 0.4000 | walk |
| 1,024 hits of 15 samples, then 16 frames of one hit, 4 times | 0.7157 | 0.7153 | context | 0.7153 | 0.7153 | context |
| 1,024 hits of 28 samples, then 200 frames of one 1-sample hit, 4 times | 0.7734 | 0.7750 | output | 1.0000 | 1.0000 | input |
| 1,024 hits of 1 sample, then 100 frames of one 1-sample hit, 4 times | 0.2876 | 0.2876 | context | 0.2876 | 0.2876 | context |

A measured figure can exceed its bound by a few parts in a thousand, because
the window starts and ends on output beats while the ideal schedule counts
whole frames. The testbench fails a case below 98% of its bound or more than
1% above it.

The enabled-flop fraction is counted by the bound power checker from the flop
enables and clock gates themselves, over every register bit that the RTL
declares: 9,192 in F and 7,606 in S. Synthesis at full size (`make synth`)
keeps 9,048 and 7,230 flops of them. The
others are constant or unused in their build, for example the committed field
of the parse summaries or, in S, the payload pointers of the parse pipeline.
Synthesis slack is taken after synthesis with ideal clocks and without the
reset-synchronizer paths, which are timed only once the reset tree is
buffered.

Every macro row sits behind its own clock gate, whose enable comes from flops
(`make -C syn gate-audit`). Each cell bank, hit table row, pointer table
row, payload bank and ring or queue RAM is clocked only in a cycle in
which it is accessed. The walk's bank gates are flops loaded one cycle ahead
of each access of the slot, and its table row select is decoded from the
slot phase and its registered choices, so no enable depends on the bank read
of the same cycle. A bank gate opens without an access only for a commit
write that the collision check drops, and a table row only when the walk's
candidate fails its pend check. Most of the macro power at 10% load is the
leakage of the fakeram Liberty models, which does not depend on load.

The layout is made unit by unit at full size (1,024 hits, 256 channels, 64
bins), because both builds are over 40,000 cells. Each instance of hrl_top
(hrl_loop, hrl_ingest, hrl_emit, hrl_hitbuf in F and hrl_ctl, which holds
the reset synchronizer) is laid out as its own top from the build's one
config and SDC, chosen by `HRL_UNIT` (run names such as F_loop, `make -C syn
pnr-F_loop`). hrl_top holds only these instances and their wiring. hrl_loop
holds the walk, both contexts' cell banks and hit tables, and both pending
registers with their encoders, so the loop that limits the walk is laid out
whole. Each unit's ports are timed against the clock pin of one flop on its
ungated clock. Every connection between two units takes its split of the
2,083 ps period from one row of `syn/hrl_budget.tcl`, read by the
constraints of both units: the driver's launch share by the logic it has
before the port, a 50 ps allowance for the wire and the skew between the
units, and the rest to the receiver. For hold, a unit takes its inputs as
changing 25 ps before its own reference edge. The block's own ports keep 30%
of the period outside the block with a minimum delay of 0. A run keeps the
checksums of its unit's RTL files, the SDC, the budget table and the unit's
macro placement script where it has one, and its config settings, and the
layout report fails a run whose inputs or port delays have changed since
(Horley-TCE architecture, Layout partitions). Every
timing result prints the clock period it was timed at. The fakeram Liberty has no
corners, so memory paths use the same figures at WC and BC.

The layout report counts standard cells after synthesis (synth) and in the
routed design (cells). The routed count includes the buffers, inverters and
clock tree that the flow adds, and one tie cell for each unused set pin of
an asynchronous-reset flop, but no tap, end cap or fill cells. Both counts
must stay below 40,000.

## Known issues

- `make pnr` fails on this revision, because most units are not routed, so
  this revision is a release candidate. The collision check of a commit now
  stays inside the loop (Design review, R8-1 to R8-3), which removes
  the ingest path that missed WC setup by 15.8 ps in the last ingest layout.
  The ctl units of both builds and the ingest of F are routed on this
  revision and pass every check of the layout report (Measured results). The loop of F needs more
  memory in detailed routing than the machine has with 8 threads (killed at
  24.4 GB, 21.3 GB with 4 threads in an earlier run), so its layout must run
  with at most 4 threads and nothing beside it. Emit of both builds and
  hitbuf of F now have floorplans that place their macros (emit failed
  macro placement with MPL-0003 on the square core at 50%), but were not
  routed. The loop, ingest and emit of S, the loop, emit and hitbuf of F,
  the gate-level test of the routed block and the timing of the assembled
  block (both now part of `make pnr`) were not run on this revision.
- The port budgets of every unit are set by class in `syn/hrl_budget.tcl`
  from the logic each driver has before the port, not from a timed layout of
  the neighbors. The unit synthesis was not run again after the collision
  check moved into the loop, so the per-row figures of Horley-TCE architecture
  (Layout partitions) are those of revision 21031a6, where the collision
  check through ingest had 78.3 ps and the walk's pointer-table request
  130.1 ps at hitbuf.
- The assembled block is timed by `make -C syn sta-top-F` and `sta-top-S`,
  but only ctl and the ingest of F are routed, so the block has no sign-off
  timing. The clock trees of the units break the budget's assumption that
  their reference clocks arrive within 25 ps. The reference flops of the
  routed ingest of F arrive 170.5 ps after those of ctl at WC and 103.7 ps
  at BC, and in the loop's unrouted run (afa3285) its reference flops
  arrived about 770 ps (WC) and 548 ps (BC) after the clock root after
  clock tree synthesis, so every row between two units loses the
  difference from its hold or its setup, and s_axis moves against APB by
  the same amount (Horley-TCE architecture, Port timing). A parent clock tree
  that delays each unit's clock to a common insertion delay keeps the budget
  table and the unit layouts, but with the trees as they are it cannot
  balance the loop at both corners, so the loop's insertion delay must come
  down as well.
  The rst_sync_n row of that run fails by up to 8.1 ns because the
  synchronizer then drives the unbuffered reset pins of every synthesized
  unit. The nets of hrl_top are ideal, because the block has no floorplan,
  so the wire allowance and the 2 fF port load are still not checked
  (Design review, R6-2, R6-3 and R6-10).
- The payload of F reuses the sent words of its oldest segment only when
  the frame that fills that segment has been sent, so the input can be held
  back with up to 2,047 of its 24,576 words unused (Design review,
  R7-3). No rate case is affected.
- The term of the ideal schedule that holds a frame's last beat until the
  end of its walk never moves the bound inside the windows of the rate
  cases, so only the unit test of the schedule checks it.
- Most of the power at 10% load is the leakage of the fakeram Liberty
  models (13.4 mW of 17.8 mW in F), which the clock gates cannot reduce.
- The gate enables of the context RAMs and payload banks are deep. Those of
  the hit and pointer tables have a 3-bit row decode after the walk's
  address multiplexer, and those of the payload banks have the beat issue
  and segment adder of emit with the lane compare of hitbuf's held word
  after it. With ideal clocks after `make synth` the worst enable has
  +1,049.1 ps (F) and +1,088.9 ps (S), which leaves room for a gate clock
  that arrives earlier than the macro clock. The loop run timed the loop's
  gates with its clock tree through global routing, with no negative slack.
  The gates of the other units have not been timed with a clock tree. At the formal size every RAM is
  flops without a gate, so the walk proof checks the walk's gate outputs
  (a_walk_bank_gate_exact) but not that each access meets an open gate,
  which the bound assertions check in simulation alone.
- The bounded response of emit (make formal, emit order response_prove) is
  proved with a bound of 6,874 ready cycles at the formal size, four times the
  1,690 cycles that the order checker's response_in_time assertion checks in
  simulation. The proof's rank charges every read, pop and beat the same
  number of cycles, so its bound is loose. The tighter bound, 106,526 ready
  cycles at full size against 418,142 for the proved terms, is argued from
  the design and not proved, and the assertion still catches an emitter that
  stops but not one that is merely slow. The response proof assumes the
  results of the order proof and five rules on the words the walker reads.
  They follow from the order checks in the real design by an argument that
  no tool checks (Horley-TCE verification, Bounded response). The response task
  is the longest of make formal (6.7 minutes in the CI run of this
  revision).
  An independent review of the order proof showed two gaps with faults that
  passed it (Horley-TCE verification, Review of the order proof). Both are
  closed. The stop at an ID stack wrap (E5 of `formal/emit_order_faults.md`)
  passes the order proof and stops the response proof, and the windows of
  the watched hits are exactly as long as the hits, so the proof fails on
  the fault that drops a short hit followed right after by the next hit of
  its cluster (E4).
- The emit order proof (make formal, emit order prove) covers build F at the
  formal size, hits of zero position, charge and peak, one reset at the start
  and the run until the 65,537th frame after reset starts, because the
  watched frame is the first one with its 16-bit sequence number. It assumes rules on the
  entries that are not watched. Why they hold is argued in
  Horley-TCE verification (Soundness of the rules), but no tool checks that
  argument. The order covers start from states that meet every check, not
  from reset, and on E1 to E4 the proof fails in its
  induction step, not with a trace from reset. The same checks run in
  simulation in the bound checker hrl_emit_order_checker in every case of
  make test and in the emit unit testbench, which passes with seed 1 and
  reaches every cover point of the order checker in both builds.
- The emit proof covers build F only. Build S has no ID stack, and its frame
  and record order is checked in simulation by the same checker.
- The proof of the watched frame's record (emit task records) and the cover
  that runs a watched frame to its frame record (emit task cover_frame) run
  with make formal-emit-full, not in CI. Both passed on this revision, in 7.6
  and 7.9 minutes.
- The cell banks use 11 of the 39 bits of their fakeram7_2048x39 macros,
  because every smaller shape needs at least eight
  macros for 2,048 words and costs more once the placement halo is counted.
  They hold a quarter of the macro area in F and half of it in S at full
  size.
- s_axis_tready falls up to four entries before the commit queue is full,
  because the ready flop reserves room for two words of two entries each and
  ignores a pop in the same cycle. No rate case is affected.
- The power checker counts every declared register bit, 144 more than
  synthesis kept in F and 376 more in S, so the enabled-flop fraction it
  prints is low by about 2% (F) and 5% (S) of its value. The widths follow
  the declarations, but a register added to the RTL must still be added to
  the checker with its enable.
- The eight stress cases and the seed sweep (Horley-TCE verification, Seed
  sweep) ran before the port checks and the spec cases were merged. On this
  revision the stress cases ran at SEED 0 only. They run in `make test` and
  count in the coverage figures, but no row of `make mutants` takes one as
  its test. The seven payload cases and the three rate cases of long and
  short frames are newer than the seed sweep and ran at SEED 0, the payload
  cases of F also at two more testbench seeds.
- After a DRAIN_MAX write under traffic the model cannot tell which walks
  end before the write, so a later DRAIN_MAX read of the stimulus expects
  only the bits on which every outcome agrees. The exact value is checked by
  the testbench alone, against the port events.
- Between 12 cycles after a frame's input tlast and its first output beat the
  specification lets STATUS.EMIT_BUSY read either value, because the start of
  the walk is not seen at the ports. A late rise inside that window cannot be
  caught by the testbench.
- Of the routed netlists only those of the ctl units of F and S (8af5606)
  and an earlier ingest of F (7c889f2, before the collision check moved)
  have been simulated, with the other units from RTL. The routed ingest of
  this revision has not been simulated, and the loop, hitbuf and emit are
  not routed, so they and the block with every unit routed have not been
  run. The RTL units of such a run are elaborated by Yosys and written out
  as Verilog, because Icarus cannot compile the RTL, so an unknown select
  there gives an unknown result where an RTL simulator would take one
  branch. The gate-level test
  runs without delays, so it checks the function of the netlists from
  unknown state and not their timing, and the clock tree of a routed unit
  adds no skew. The units ingest, loop, emit and ctl run under hand-written
  adapters in `dv/gls`, because Icarus fails on a parameter given to a
  netlist module. In flow_ring_wrap_short no cluster's ID stack entries
  straddle the end of the ring (stack_wrap_cover of the order checker is not
  reached in it), so at gate level that corner is not covered.
- A review of the RTL before release left the following in units that were
  being laid out, because a change voids their layouts:
  - The local parameters of ingest are in mixed case (HasPayload,
    QueueCountW) where the other units use upper case, and three mutant rows
    name lines that carry them.
  - A few fields of hrl_ingest_parse and hrl_ctl_regs are sized by literal
    widths.
  - The scrub pick of hrl_ctl assumes two contexts and at most one waiting
    scrub, with no assertion on it.
  - group_changed_s1 of hrl_pend_enc loads on every gated edge without an
    enable of its own.

  The power checker counts emit's output register as loaded whenever it is
  free, so its enabled-flop fraction is high, on the safe side.
- Three rules of the interface specification have no check. The format
  row for a CHANNEL of NUM_CHANNELS or more can only be met at the formal
  size, where ingest is never run. A wrap of the 32-bit counters needs 2^32
  events. The four fill counters must change in one cycle, but reads are two
  cycles apart, so a skew of one cycle between them cannot be seen at the
  ports (a skew of two or more fails the counter check).
- STATUS.CTX_BUSY, WALK_ACTIVE and SCRUB_ACTIVE are specified by windows at
  the ports in which they may read 1, because fill, scrub and walk can run
  any number of cycles ahead of a frame's output. No cycle in which they
  must read 1 can be stated, so the testbench checks that they read 0
  outside their windows and not that they rise. The fill, drain and
  CTX_BUSY windows open about one cycle before anything the RTL was seen to
  do, so a change of one cycle there is not caught.
