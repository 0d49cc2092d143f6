Horley-TCE verification
=======================

The block is verified at the top level against one transaction-level
reference model, ``dv/model/hrl_model.py``, written from
``doc/interface.rst`` without reference to the RTL. For every case the model
gives the exact output stream of each epoch and the register values read
after each quiesce. The directed testbench ``dv/tb/hrl_tb.sv`` drives the
case, compares every output beat and register read, and fails on a mismatch,
a bound assertion or its cycle watchdog. The walk and the emitter, the two
hardest units, also have testbenches of their own in ``dv/tests/walk`` and
``dv/tests/emit``, each with an independent expected-value computation.

Test cases
----------

The cases are defined in ``dv/tests/cases/hrl_cases.py`` and written out by
``dv/model/hrl_mkcases.py``. Every case runs in both builds from random flop
and RAM state, with an input gap and an output stall probability drawn from a
hash of its name, unless the case sets its own traffic shape.

.. list-table::
   :header-rows: 1

   * - case
     - content
   * - smoke
     - a track, a 2x2 block with a collision, a null frame
   * - random_mix
     - 40 frames of 1 to 1,024 hits back to back, with a TBIN_SHIFT change,
       so both contexts, both emission buffers and all three payload slots
       are in use
   * - topologies
     - singletons, straight and diagonal tracks, turn-backs, rings,
       branches, 2x2 blocks, collisions
   * - dense
     - crowded frames with many touching clusters
   * - corners
     - channels 0 and 255, a cluster crossing bin 63, two and three hits in
       one cell, null frames, a 1,024-hit zigzag cluster, 1,024 hits of 28
       samples
   * - sequence_wrap
     - 65,540 null frames and a hit frame, across the 16-bit sequence wrap
   * - idle_one_hit
     - one-hit and two-hit frames into an idle engine in each context
   * - formats
     - every row of the format table between normal frames while the
       previous frame is still leaving, bad counts followed by a false
       header, reserved word types
   * - overflow_keep, overflow_drop
     - 1,025 and more hits under each OVF_POLICY between normal frames
   * - double_abort
     - two aborted frames in a row, the second ending its fill while the
       first is scrubbed
   * - regs
     - reset values, CTRL with pstrb, unmapped addresses, counters, drain
       registers, TBIN_SHIFT and OVF_POLICY written in mid-frame
   * - drain_topology
     - frames of equal n and W with singletons, a track entered at either
       end, rings and branches, DRAIN_LAST read after each
   * - back_to_back_small
     - many 16-hit frames of two-word hits, zero gap between walks
   * - reset_fill, reset_walk, reset_emit, reset_init, reset_scrub
     - reset in each state under traffic, then normal frames, with a beat and
       an APB access in the first cycle allowed after reset
   * - throughput_s, throughput_f
     - input acceptance at full load against the rates of the
       specification
   * - stall_long
     - 15-sample hits at full load with the output stalled for 5,000 cycles
       between frames
   * - power_low, power_full
     - realistic frames at 10% and at full input load for the power checker

Every case's output also passes ``dv/model/hrl_label_check.py``, which checks
with ``scipy.ndimage.label`` that each emitted cluster lies in one component
and each unbranched component leaves as exactly one cluster.

Checkers
--------

Checker modules are bound into the top and into each unit
(``dv/checkers``). They hold concurrent assertions on both AXI4-Stream
handshakes, APB4, the commit queue and the emitter FIFOs, source exclusivity
on every bank, the walk slot (five cycles, at most seven cell accesses, no
bank access for a collision hit, release 5n cycles after take, zero gap
between walks), the encoder latency, the clock gates and the flop enables of
idle contexts, and the sequencing of contexts, emission buffers and payload
slots. Their cover properties form the cover points of the test plan, and
``make coverage`` fails if any is never hit.

The power checker counts, every cycle, the flop bits whose enable is on and
whose clock gate is open, and the cell-bank accesses of fill and walk. It
prints the average enabled-flop fraction and the accesses per hit at the end
of each case.

Other runs
----------

.. list-table::
   :header-rows: 1

   * - target
     - content
   * - ``make coverage``
     - line and branch coverage of the RTL over every case in both builds,
       target 90%, exclusions with a reason in ``dv/coverage_waivers.txt``
   * - ``make formal``
     - SymbiYosys proofs on the walk at the small size (``formal/``)
   * - ``make mutants``
     - the 30 deliberate test bugs of ``dv/mutants/table.md``, each applied
       to a copy of the RTL and run against its named case
   * - ``make power``
     - OpenSTA ``report_power`` on the synthesized F netlist with activity
       from the power_low and power_full cases
