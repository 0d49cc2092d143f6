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
`doc/architecture.rst`, and `doc/design_review.rst` lists the review
findings and the tests that cover them.

## Running

```
make lint     # Verilator -Wall and slang, both builds
make test     # reference-model cases in both builds, label check, model self-tests
make elab     # Yosys elaboration, latch, loop and driver checks, both builds
```

`.ci/run` installs what these need and runs all three. The EDA tools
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

| figure | value | target | measured by |
|---|---|---|---|

## Known issues

