Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and worked concrete cases through it. A second review of the plan
against the requirements followed. Each finding below names its failing case,
its severity, the fix and the test or run that checks it. Test names are the
cases of the modules ``dv/tests/cases/hrl_cases*.py``, run by ``make test`` in
both builds unless the row says otherwise.

Cases traced and found sound in the first review: straight tracks, channel
turn-backs at the entry and in mid-chain, rings of four and six hits, a Y
branch, a 2x2 block, singletons, entry selection right after a cluster ends,
bank and row conflicts in the walk slot, channels 0 and 255, bins 0 and 63,
two-cycle commits on one bank, ID stack and record RAM sizes, INIT after
reset and a TBIN_SHIFT write in mid-frame.

The frame flow was changed later to remove two rate weaknesses found by
measurement (P-1, P-2): the commit queue was made to hold a whole frame, the
emission buffers became rings shared by consecutive frames, and the macro
clocks were gated. The changed plan was reviewed in the same way before its
RTL was written (R3-1 to R3-6). Cases traced and found sound in that review:
equal frames of 1 to 1,024 hits in S, equal singleton frames of two or more
hits in F, size ramps, zero-hit frames back to back, the commit queue at any
pattern of pushes and pops, reservations straddling a ring end, a stalled
output with every ring and queue full, aborts with two frames queued, and
reset with the queue holding frames.

A third change moved every clock-gate enable onto flops, built each RAM from
the fakeram7 shape that fits it, divided the centroids at one pair every four
cycles, merged the two RAM queues into one module and stated the STATUS busy
bits at the ports. It was reviewed in the same way before its RTL (R4-1 to
R4-6). Cases traced and found sound in that review: the back-to-back prefetch
into the other context, a scrub while the other context walks, a payload
segment freed and taken again in consecutive cycles, frames of zero and one
hit, collision hits, a reset during an access, the divider's bit count,
latency and issue interval, and both queues of the merged FIFO.

A fourth change made the gates of the context RAMs and payload segments
follow each access again, from flops loaded a cycle ahead, and was reviewed
in the same way before its RTL (R5-1 to R5-3). The two points that review
left open were settled from the RTL. The beat issue of emit, which opens a
payload segment for a read, is decided from flops and does not depend on
m_axis_tready or on ID stack read data in the same cycle, so the segment
gates follow their accesses without the registered fallback. In the release
cycle the walk is idle, or in C0 of the next frame's first slot when that
frame's entry was read in the last slot, so the idle term of the table row
select opens only the rows of an offered frame's context.

A fifth change lays the block out unit by unit at full size, with every
connection between two units timed from one budget table, and moves the reset
synchronizer into ``hrl_ctl``. It was reviewed in the same way while the first
unit run was being prepared (R6-1 to R6-12). Cases traced and found sound in
that review: every path that passes straight through a unit (the collision
check through ingest, ctl_walk_frame through the loop to hitbuf, emit's frame
done through ctl to ingest, the init flag through ctl to s_axis_tready and
the fill grant through ingest to the bank gates) closes in one period with the
wire allowance on each crossing, every flop and ram row matches its driver,
every port of the five units matches exactly one row, and no clock-gate
enable that crosses a unit depends on RAM read data.

A sixth change lets consecutive frames share the payload segments of F and
interleaves consecutive payload words over four RAM banks, so that a parse
write and an emitter read can meet on one segment. It was reviewed in the
same way before its RTL (R7-1 to R7-6). Cases traced and found sound in that
review: a take and a free in one cycle, the free count staying within 0 to
12, a frame ending exactly at a segment end, a frame whose first stored word
starts a segment, frames without stored words, a hit cut short by tlast
across a segment end, the 1,025th hit, the wrap from segment 11 to 0, all 12
segments taken with the output stalled, 24,576 words in use, the four-segment
bound of a frame, a reset in mid-operation, the held word's wait and the
PAYLOAD_BUSY frame counts with frames with and without stored words
interleaved.

A seventh change moves the collision check of a commit from ingest into
``hrl_idstore``, so that no path leaves a unit and returns in the same cycle.
It was reviewed in the same way before its RTL ran at the top level (R8-1 and
R8-2), and the first global routing of the changed loop gave R8-3. Cases
traced and found sound in that review: a second and third hit in one cell
back to back, consecutive commits on one bank and on two banks, the last
commit of a frame followed by the first of the next frame in the other
context, the walk of one context while the other fills, the first commit
after INIT, the scrub of a frame with collision hits, overflow truncation,
the read data hold rule, the bank accesses per hit, the clock-gate rule and
the cycle timing at the block's ports.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 32 20

   * - id
     - severity
     - failing case
     - fix
     - checked by
   * - DR-1
     - high
     - A context held until its emission ended. In F at full load a 256-hit
       track sent in channel order is entered at channel 255, so nothing
       leaves until its walk ends, and the input accepts only 67% of full
       load while scattered singletons of the same n and W do not stall.
     - The frame context is released when its walk ends. Two emission
       buffers and three payload slots carry the frame to the output.
     - drain_topology (equal drain across topologies), throughput_f (F, input
       acceptance of end-entry tracks, mid-entry tracks and scattered
       singletons at equal n and W), stall_long
   * - DR-2
     - high
     - F sends W + 2C + 2 beats per frame on a 64-bit output at the input
       clock, so 256 singletons of 15 samples need 1,794 beats for 1,280
       input words.
     - None possible at the required width. The specification states that F
       sustains W / (W + 2C + 2) of full input load.
     - throughput_f checks input acceptance against W / (W + 2C + 2), and
       throughput_s shows that S has no trailer term
   * - DR-3
     - medium
     - A payload slot of 8,192 words could not hold 1,024 hits of 32
       samples, so a legal frame overflowed.
     - The sample count is limited to 1 to 28, so every hit fits in eight
       words. A count above 28 is a format error, and since the second
       review (R2-1) it aborts the frame.
     - corners (1,024 hits of 28 samples), formats (count 29)
   * - DR-4
     - high
     - The walk could start before the last commit reached the pending
       register, so a one-hit frame into an idle engine was never visited
       and leaked into frame k+2.
     - Fill ends only after the last commit is written, the encoder settles
       before the walk may start, and the walk ends when the visited count
       equals the accepted count.
     - idle_one_hit and the release assertion of the walk checker
   * - DR-5
     - high
     - A 1,025-hit frame was aborted, losing 1,024 good hits, and the emitter
       waited for a walk that never came, so the block deadlocked.
     - OVF_POLICY keep (reset value) truncates to hits 0 to 1,023. OVF_POLICY
       drop aborts and scrubs. Every aborted frame passes the walk as a
       frame of zero hits.
     - overflow_keep, overflow_drop, formats (reserved word type)
   * - DR-6
     - medium
     - Reset in mid-frame with a stream partner that is not reset made
       phantom hits from the cut frame's samples.
     - The stream partners share the reset, as AXI4-Stream requires. The
       first frame record after reset carries FIRST_AFTER_RESET.
     - reset_fill, reset_walk, reset_emit, reset_init, reset_scrub, each
       with a beat and an APB read in the first cycle allowed after reset
   * - DR-7
     - low
     - The context clock gate was off in the cycle that starts a frame, so a
       null frame into an idle context reported the previous frame's
       fields.
     - The gate is also enabled in the cycle a context is granted.
     - idle_one_hit and the gate assertion of the store checker
   * - DR-8
     - medium
     - The walk start-up between back-to-back walks became input deadtime at
       rated load (144 cycles for 16 hits in 80 words).
     - The next frame's entry row is read in the last slot of the previous
       walk, so consecutive walks have no gap.
     - back_to_back_small and the zero-gap assertion of the top checker
   * - DR-9
     - medium
     - One clock gate per context could not meet the 15% enabled-flop target
       at 10% load, since the pending register and encoder of the filling
       context loaded every cycle.
     - Each 32-bit pend group has its own enable, and a first-level encoder
       register loads only when its group changed.
     - power_low and power_full (enabled-flop fraction printed by the power
       checker) and the enable assertions of the store checker
   * - R2-1
     - high
     - After a sample count of 0 or over 28 the hit was dropped and parsing
       went on, so the hit's sample words were parsed as headers and could
       become false hits that split real clusters.
     - A count of 0 or over 28 is loss of step. The frame is aborted,
       discarded up to tlast and scrubbed.
     - formats (count 0 and count 29 followed by sample words that look like
       headers)
   * - R2-2
     - high
     - At W = 5n the two contexts had no slack, so with a source that never
       pauses the fill of every second frame waited for the walk of the
       frame before the previous one, and the input fell behind without
       limit.
     - Ingest parses into a commit queue, and only the commits wait for the
       context.
     - throughput_s (S, 15-sample hits with the input always valid, one word
       per cycle). The specification states the remaining stall when a frame is
       larger than the next one
   * - P-1
     - high
     - Frames of one hit in S took about 16 cycles each where the output needs
       eight beats. An emission buffer was held from the start of its walk to
       the end of its emission, so the walk, accumulation, divider and
       emission latencies of every second frame were paid in series.
     - The emission buffers became rings shared by consecutive frames. A
       walk waits only for room for its own reservation.
     - rate_n1, rate_n2, rate_n3, rate_n4, rate_one_sample_n1 (both builds)
   * - P-2
     - high
     - In S a frame larger than the next stalled the input by up to five
       cycles per hit of the difference, because the four-entry commit queue
       could not hold the frame after next while its context was walked. At
       W = 5n this was never made up.
     - The commit queue holds 2,048 entries in RAM, so a whole frame waits in
       it and the input is held back only by the three limits of the
       specification.
     - rate_random, rate_alternate, rate_ramp (both builds)
   * - R3-1
     - high
     - In F, with frames of one hit, each of the three payload slots was held
       for about 36 cycles from the frame's first word to its last beat, so a
       frame took at least 12 cycles against the output bound of 9 (0.42
       words per cycle against 0.56).
     - The payload became a ring of 12 segments of 2,048 words. A frame
       starts on the next free segment and takes up to four, and segments are
       freed in frame order. Small frames then hold one segment each, so up
       to 12 are in flight.
     - rate_n1, rate_n2, rate_one_sample_n1 (F) and flow_ring_wrap
   * - R3-2
     - high
     - Rings of 4,096 ID entries and 2,048 records held exactly two
       reservations of 1,024 hits. With 1,024-hit chains and one-hit frames
       alternating, the next large frame waited for the previous one's
       emission (0.50 against 0.72).
     - The rings hold 8,192 ID entries and 4,096 records, room for three
       maximum reservations and more.
     - rate_alternate, flow_rings_full
   * - R3-3
     - high
     - With an emit frame queue of 8 entries, a 1,024-hit chain followed by
       seven small frames made the next large frame wait for the chain's last
       beat, and the output then idled for most of that frame's walk.
     - Up to 4,096 frames are held between walk start and emission end. 4,096
       queued frames give the output at least 8,192 beats of work, more
       than the longest walk.
     - flow_chain_small
   * - R3-4
     - medium
     - s_axis_tready depended only on queue room and payload room, both of
       which read as free during reset, so a word offered in reset was
       accepted.
     - s_axis_tready is also gated by a ready flop that is reset low, and
       commits wait for INIT.
     - flow_reset_queue, reset_init (no word accepted in reset)
   * - R3-5
     - high
     - With the macro clock gated by the access, the read-tracking flop of
       the RAM wrapper on the gated clock stayed set after the last read, so
       the commit-queue head could load the same entry twice.
     - The tracking and hold flops run on the free-running clock and only
       the array clock is gated. An assertion ties the tracking flop to the
       previous cycle's read.
     - every case (assertion in the RAM wrapper checker) and flow_queue_full
   * - R3-6
     - low
     - A power assertion defined idle by contents would fire in INIT and on
       the first write into an empty ring part.
     - Idle is defined by ownership: no frame granted to the context, INIT
       done, no frame holding the segment.
     - power_low, power_full and every case with the macro clock checker
   * - R4-1
     - high
     - With the context gate flop reset low and set one cycle ahead of its
       phase, the first INIT write after reset got no clock edge, so address
       0 of every bank kept the cells of the frame cut by the reset.
     - The INIT writes trail INIT_BUSY by one cycle, so the gate flop is
       open for all 2,048 writes. A bound assertion requires the gate open in
       every cycle with an access.
     - reset_init, reset_walk, reset_emit and every case (gate assertion in
       the RAM wrapper checker), and a_reset_bank_unclocked
   * - R4-2
     - medium
     - The shape rule depended on a halo the plan did not give. Without a
       halo a cell bank became 32 macros of 64 x 21, adding a 32-way read
       multiplexer to the walk loop.
     - The rule counts the flow's halo of 5 um by 2 um, which keeps every
       cell bank in one fakeram7_2048x39.
     - make -C syn macros (shapes per build against the config)
   * - R4-3
     - low
     - The flow's macro list could not name exactly the shapes used when the
       two sizes use different shapes.
     - The config lists the shapes used at either size, and the macros
       target fails when elaboration uses a shape the config does not list.
     - make -C syn macros
   * - R4-4
     - medium
     - The rise of EMIT_BUSY follows the start of the walk, which depends on
       the fill rate and cannot be predicted from the port events alone.
     - EMIT_BUSY is given by two rules at the ports, one that forces 1 from
       the first output beat to the last and one that forces 0 outside the
       span from 12 cycles after the input tlast to the output tlast.
       PAYLOAD_BUSY is exact.
     - every case (STATUS reads under traffic in the testbench)
   * - R4-5
     - low
     - A layout of a unit without the reset synchronizer has no pin to time
       its ports against.
     - Each unit laid out alone times its ports against the clock pin of one
       flop on its ungated clock (in the loop, the flop that drives
       walk_ctl_active), with port budgets that follow from the neighboring
       units' flops (Horley-TCE architecture, Layout partitions). The SDC of
       each build takes this reference when a unit is the top module.
     - make pnr. The units that are not yet routed are listed in the README
       known issues
   * - R4-6
     - low
     - With the plan's own figures the layout size was still above 40,000
       cells.
     - The layout size is 128 hits a frame, chosen from the per-module cell
       count, and the layout report fails a layout of 40,000 cells or more.
       S is 33,243 cells at that size. F is 44,782, because most of its
       cells do not depend on the hits per frame, so F is open until it is
       laid out unit by unit. Both builds are now laid out unit by unit at
       full size and the reduced size is gone (R6-1 to R6-12).
     - make pnr, and the layout report fails a run of 40,000 cells or more
   * - R5-1
     - high
     - A hit at channel 255, bin b, whose only neighbor is at channel 254,
       bin b. Built from the C0 set, which holds no row at the last channel,
       the C1 bank set is empty, so the C1 read of channel 254 meets closed
       gates and the pair is split or a stale cell is visited.
     - The C1 set is loaded in C0 from the slot hit alone. It holds the banks
       of channel - 1 at bin - 1, bin and bin + 1 within 0 to NUM_BINS - 1,
       for every non-collision hit off channel 0. The limit NUM_CHANNELS - 1
       applies to the C0 row only.
     - gate_edges (new, pairs at channels 254 and 255 and at 1 and 0 at
       bins 0, 10 and 63) and corners, a_walk_bank_gate_exact in every case,
       in the walk unit testbench and in make formal-walk, and
       a_row_gate_open_on_access. With the C1 set built under the C0 rule,
       gate_edges and corners fail on a_walk_bank_gate_exact
   * - R5-2
     - medium
     - In C3 of the slot that ends a first side, the plan chose the row
       address between the return hit and the encoder candidate on the
       return hit's pend bit, a 1,024-to-1 select, and the row gates of the
       hit table (8 rows) and pointer table (4 rows, 2 at the layout size)
       are decoded from that address. The plan also said that only make
       synth times the row decode, which the 2-row pointer table at the
       layout size contradicts.
     - The return choice is registered at the end of C2 (return_ok_s3), so
       the address is steered by flops. The table address multiplexers are
       steered by walk_store_row_sel instead of the read enable, and cand_ok
       and frame_ready stay on en.
     - make -C syn gate-audit in both builds, a_walk_row_sel_covers and
       a_table_one_source in every case, a_ptr_one_source in every F case and
       inv_return_ok in make formal-walk. The enable slack is measured by make
       synth and the layout only
   * - R5-3
     - low
     - At the formal size every array is flops without a gate, so make
       formal-walk checks no gate.
     - The harness asserts the walk's gate outputs, which are walk logic
       alone (a_walk_bank_gate_exact, a_walk_row_sel_covers). That every
       access meets an open gate is checked in simulation only.
     - make formal-walk, and the RAM wrapper, store and hitbuf checkers in
       every case
   * - R6-1
     - high
     - The flow reads a copy of the SDC from its results folder, where the
       budget table is not found, so every unit run stopped in synthesis.
     - The SDC finds the table through HRL_ROOT, which the config exports.
     - make pnr (run F_loop passed synthesis and floorplan)
   * - R6-2
     - high
     - Each unit is timed against its own reference clock and nothing
       aligns the units' clocks. With minimum delays of 0 on both sides, a
       loop input such as ingest_store_cell_wdata, which had +0.39 ps of
       hold at BC, fails as soon as the loop's clock lags ingest's by about
       40 ps.
     - A receiving unit takes every input as changing 25 ps before its own
       reference edge (budget_skew_ps), so hold is fixed inside the unit
       for that much skew, and the 50 ps allowance of each connection covers
       the wire and the remaining skew for setup. The assembled block is
       timed with each unit's own tree, and the skew between the reference
       clocks of every pair of joined units is compared with these
       allowances. After clock tree synthesis ctl, ingest and the loop differ
       by 223 to 649 ps at WC, and no parent tree balances them yet.
     - make pnr (hold at BC of every unit), make -C syn sta-top-F and
       sta-top-S (skew of every joined pair at WC and BC). Open, see README
       known issues
   * - R6-3
     - high
     - The 50 ps wire allowance, the 2 fF port load and the BUFx2 input
       drive are never checked against a floorplan of the block. A 300 um
       unbuffered net between two units takes about 250 ps.
     - None yet for the wires. The assembled block times every path between
       two units in one cycle, but with the nets of ``hrl_top`` ideal,
       because the units' pins and the nets between them need a top-level
       floorplan, which the unit runs do not make.
     - make -C syn sta-top-F and sta-top-S for the paths. Open for the wires
       and loads, see README known issues
   * - R6-4
     - high
     - With the synchronizer inside ctl, the reference pin of ``hrl_top``
       (u_reset_sync) and the reset paths of the synthesis report no longer
       match any pin, so make synth stops.
     - Both name ``u_ctl.u_reset_sync``.
     - make synth, both builds
   * - R6-5
     - high
     - ctl's output rst_sync_n, the synchronized reset, matched no row, so
       the ctl run stopped.
     - Row rst_sync_n (flop). The receiving ports keep the name rst_n and
       their own row.
     - make -C syn synth-F_ctl and synth-S_ctl
   * - R6-6
     - medium
     - In the ctl run, the block's asynchronous rst_n fell under the flop
       row of the synchronized reset.
     - rst_n is a false path in the ctl run, as in ``hrl_top``.
     - make -C syn synth-F_ctl and synth-S_ctl
   * - R6-7
     - medium
     - Ingest ports driven by a flop or a flop and a multiplexer were in the
       decode class, which moved their arrival at the loop from 417 ps to
       1,196 ps, outside what the earlier loop run had shown.
     - Class select (25%) for the cell and row addresses, contexts, write
       data and pend sets. Decode stays for cell_en, cell_we, row_wdata and
       the bank gates. R8-2 later gave cell_we and row_wdata the flop class.
     - make -C syn synth-F_ingest, make pnr (run F_loop)
   * - R6-8
     - medium
     - The collision check of a commit leaves the loop on store_cell_rdata
       and comes back on ingest_store_cell_en, cell_we and row_wdata in the
       same cycle, which leaves ingest 263 ps.
     - Ingest selected the cell's valid bit with a one-hot flop and an
       AND-OR, which left 78.3 ps at synthesis. R8-1 to R8-3 then moved the
       check into hrl_idstore, which removes the round trip.
     - make -C syn synth-F_ingest for the interim select, then R8-1 to R8-3
   * - R6-9
     - medium
     - A unit's result would still count after a later change to its RTL or
       to a budget row that it shares with another unit.
     - Each run keeps the checksums of its unit's RTL files, the SDC, the
       budget table, the unit's macro placement script where it has one and
       its config settings, and the layout report compares
       every port delay of the run with what the SDC and the table give now.
       Either difference fails the report.
     - make pnr-report
   * - R6-10
     - medium
     - s_axis, m_axis and APB are timed against the reference flops of
       ingest, emit and ctl, so any latency difference between those units
       shifts the 30% outside budget of one interface against another.
     - The assembled block reports the reference clocks of ingest, emit and
       ctl against the synchronizer in ctl that times the block's ports.
       After clock tree synthesis ingest's arrives about 210 ps after it. The
       parent's clock tree must still balance the three.
     - make -C syn sta-top-F and sta-top-S. Open, see README known issues
   * - R6-11
     - low
     - The reference pattern of emit (u_axis.out_valid) matched no flop,
       because synthesis names the flop after the port it drives.
     - The reference is u_axis.m_axis_tvalid. Every unit's reference is
       checked by its unit synthesis.
     - make -C syn synth-F_emit and synth-S_emit
   * - R6-12
     - low
     - The request class was described as decoded from a bank read in the
       same cycle, which walk_store_row does not do.
     - The class is described as the walk's choice from its slot state and
       the pending registers. Its share stays at 80%, the share of the
       earlier loop run. walk_store_row_sel, which opens the pointer-table
       gates and steers their address, has its own decode row.
     - make pnr (run F_loop), make -C syn synth-F_hitbuf
   * - R7-1
     - high
     - The plan stated the ready rule as needing a segment when the open
       segment is full. With the last write at offset 2,046 and a word
       accepted that goes to 2,047, the next word would take a segment with
       none free and overwrite unsent words.
     - The ready flop counts the word accepted in the cycle, so the next word
       needs a segment when no segment is open or the accepted word fills
       the open one. A take at a free count of zero is asserted against.
     - a_payload_segment_free and a_payload_take_with_free in the ingest
       checker, payload_fill_release and payload_fill_reset
   * - R7-2
     - high
     - An aborted frame was taken to be scrubbed and never sent, so the
       segments it fills would never be freed, or freed early under words
       of the frame before it.
     - None needed. An aborted frame is walked as a frame without hits and
       sends its frame record, so its emission ends in order and returns the
       segments it filled like any frame.
     - payload_errors (aborts whose stored words reach, cross or end on a
       segment end), stress_abort_overflow
   * - R7-3
     - medium
     - The words of the oldest taken segment that have been sent are reused
       only when the frame that fills it has been sent, so the input can be
       held back with up to 2,047 words unused.
     - None in the design. Release by word would carry a 15-bit end address
       through ctl and emit instead of a 3-bit count. The specification
       states the loss (Frame flow and throughput), and the rate cases show
       that it costs no rate with the output always ready.
     - rate_long_short, rate_long_burst
   * - R7-4
     - medium
     - One held word in hitbuf would overflow if the emitter read one lane in
       four or more consecutive cycles.
     - None needed. Every hit has at least two words, which the emitter reads
       at consecutive addresses once each, so it reads one lane in at most
       two consecutive cycles. The overflow is asserted against.
     - hold assertions and cover points in the hitbuf checker, every F case
   * - R7-5
     - medium
     - A frame of more than 8,192 words would fill more than four segments
       and wrap the 3-bit count.
     - None needed. The sample count is limited to 28, so a hit has at most
       eight words and a frame at most 8,192.
     - a_payload_frame_segments in the ingest checker and payload_ring_edges
       (8,192-word frames at offsets 0 and 20)
   * - R7-6
     - low
     - PAYLOAD_BUSY depends on one free pulse for every frame, including
       frames without stored words.
     - None needed. Every frame sends a frame record, and the free pulse is
       the done pulse of that record.
     - a_payload_busy in the ingest checker, payload_busy_edges and the
       STATUS checks of every case
   * - R8-1
     - high
     - A commit could meet the INIT writes after reset, or the scrub of its
       own aborted frame, and lose its bank access to them, leaving a cell
       set or cleared wrongly for the next frame.
     - None needed in the RTL. s_axis_tready is low through INIT, so the
       first commit reaches a bank after the last INIT write, and ctl starts
       the scrub of an aborted frame only after its fill done, which follows
       the write cycle of the frame's last commit.
     - a_cell_source_exclusive in the store checker, reset_init,
       flow_abort_queued, stress_abort_overflow and stream_commit_collisions
   * - R8-2
     - medium
     - The rows of ingest_store_cell_we and ingest_store_row_wdata kept the
       decode class after both became flops of ingest, which takes time from
       the loop on the paths that replaced the failing one.
     - Both rows take the flop class. The minimum delay of every row between
       units is the 25 ps skew allowance, whatever its class, so hold was not
       affected.
     - make -C syn synth-F_loop and synth-F_ingest, not run since the change
       (see README known issues)
   * - R8-3
     - high
     - After global routing the loop of F missed WC setup by 129.2 ps from
       ingest_store_cell_en (decode class, late in the cycle) through the
       collision check to the data pins of a hit table macro.
     - The check decodes ingest_store_cell_we, a flop of ingest, and the
       cell context and bank, a multiplexer on flops, instead of the enable.
     - make -C syn pnr-F_loop (not rerun, see README known issues)
