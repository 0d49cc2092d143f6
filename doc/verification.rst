Horley-TCE verification
=======================

The block is verified at the top level against one transaction-level
reference model, ``dv/model/hrl_model.py``, written from the interface
specification without reference to the RTL. For every case the model
gives the exact output stream of each epoch and the register values read
after each quiesce. Under traffic it gives only the STATUS bits that read
zero at every time (4, 6 and 7, and 5 in S), and it refuses any other read
that is not preceded by a quiesce. After a DRAIN_MAX write under traffic it
cannot tell which of the frames since the last quiesce end their walks
before the write, so a later DRAIN_MAX read expects only the bits on which
every possible outcome agrees. The testbench checks the whole value (see
Counters under traffic). The directed testbench ``dv/tb/hrl_tb.sv``
drives the case, compares every output beat and register read, and fails on
a mismatch, a bound assertion or its cycle watchdog. Under traffic it checks
STATUS and the counters itself, from the port events of each frame and the
per-frame counts that the model writes to ``frames.txt``. The walk and the
emitter, the two hardest units, also have testbenches of their own in
``dv/tests/walk`` and ``dv/tests/emit``, each with an independent
expected-value computation.

Test cases
----------

The cases are defined in the modules ``dv/tests/cases/hrl_cases*.py`` and
written out by ``dv/model/hrl_mkcases.py``. Every case but throughput_f (F)
and throughput_s (S) runs in both builds from random flop and RAM state,
with an input gap and an output stall
probability drawn from a hash of its name, unless the case sets its own
traffic shape. A gap or stall of 101 (``TRAFFIC_ALTERNATE`` of the model)
alternates instead of drawing: every input word follows one cycle with
s_axis_tvalid low, and m_axis_tready is high in every second cycle.

.. list-table::
   :header-rows: 1

   * - case
     - content
   * - smoke
     - a track, a 2x2 block with a collision, a null frame
   * - record_mix
     - a multi-hit cluster with fractional centroids as the first record after
       reset, singletons at the grid corners, blocks, rings, branches,
       turn-backs, zero and full-scale charge, a collision hit taken first,
       dropped hits and a frame at TBIN_SHIFT 1. ``make gls`` runs it with
       smoke and flow_ring_wrap_short in both builds
   * - random_mix
     - 40 frames of 1 to 1,024 hits back to back, with a TBIN_SHIFT change,
       so both contexts, the commit queue, the emission rings and several
       payload segments are in use
   * - topologies
     - singletons, straight and diagonal tracks, turn-backs, rings,
       branches, 2x2 blocks, collisions
   * - dense
     - crowded frames with many touching clusters
   * - corners
     - channels 0 and 255, a cluster crossing bin 63, two and three hits in
       one cell, null frames, a 1,024-hit zigzag cluster, 1,024 hits of 28
       samples
   * - gate_edges
     - hit pairs at channels 254 and 255 and at channels 1 and 0, each at
       bins 0, 10 and 63, with the hit at channel 255 or 0 walked first, and
       diagonal pairs at both bin edges with a collision at channel 255, in
       order and shuffled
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
     - reset in each state under traffic, then normal frames. reset_init
       resets twice inside INIT
   * - reset_prefetch
     - a reset in each of the 17 cycles around the cycle in which the last
       walk slot of an eight-hit frame reads the entry of the next frame,
       with the frames in either context. Every epoch starts with a one-hit
       frame at full rate, so its first word is accepted in the first cycle
       after INIT
   * - walk_handover
     - a six-hit frame followed at full rate by a five-hit frame that is
       ready for its walk from four cycles before to five cycles after the
       release of the first, so the second walk starts through the prefetch
       in the release cycle or from idle in a later cycle, in either context.
       Then one-hit frames at the rate of the two contexts, so each fill
       starts in the cycle after the release of the frame two before it
   * - throughput_s, throughput_f
     - input acceptance at full load against the rates of the
       specification
   * - rate_n1 to rate_n1024
     - 210 equal frames of 1, 2, 3, 4, 8, 16, 64 or 1,024 hits of 15
       samples, placed as random clusters, measured against the rate bound
   * - rate_random, rate_alternate, rate_ramp
     - 210 frames of 15-sample hits in random sizes from 1 to 1,024, in
       1,024 and 1 hits by turns, and in sizes rising from 1 to 1,024 and
       falling back, measured against the rate bound
   * - rate_one_sample_n1, rate_one_sample_n64
     - 210 frames of 1 or 64 one-sample hits, measured against the rate
       bound
   * - rate_long_short, rate_long_burst
     - a 1,024-hit frame of 15-sample hits followed by 16 one-hit frames of
       15-sample hits, and a 1,024-hit frame of 28-sample hits followed by
       200 one-hit frames of one sample. The short frames share the last
       segment of the long one, so the input must not wait for a segment
       per frame. Each group is sent four times with every hit in a cell of
       its own and measured over the last three against the rate bound
   * - rate_short_hits
     - a frame of 1,024 one-sample hits followed by 100 one-hit frames of
       one sample, so the beats of the long frame are ready well before its
       walk ends, sent and measured like rate_long_short
   * - stall_long
     - 15-sample hits at full load with the output stalled for 5,000 cycles
       between frames
   * - power_low, power_full
     - realistic frames at 10% and at full input load for the power checker
   * - flow_ring_wrap
     - about 2,700 frames that take the ID stack ring, the cluster record
       ring and the payload segments round at least three times, with at
       least three reservations straddling the end of each. Twelve frames of
       2,048 to 8,192 words lie among small frames, and a 1,024-hit frame of
       eight-word hits holds a dropped hit and null words
   * - flow_ring_wrap_short
     - four frames of 1,000 two-word hits and one of 300, singletons with
       ten four-hit tracks in each frame, whose last frame's entries run over
       the end of the ID stack ring (F) and of the cluster record ring. It is
       short enough for the gate-level test
   * - flow_rings_full
     - three rounds under a 40,000-cycle output stall, with long single
       clusters and one-hit frames. Two-word hits fill the rings first,
       eight-word hits fill the payload segments first (F), and the last
       stall starts while the previous round is still leaving. In the first
       round, and in F the second, the words that the buffers can hold must
       be taken within a bound worked out from the specification
   * - flow_chain_small
     - 1,024-hit single clusters, each followed by about 850 one-hit and
       zero-hit frames and runs of null frames with a frame end every cycle
   * - flow_queue_full
     - under a stalled output, the rings full with four 1,024-hit frames, two
       more in the contexts and the commit queue filled to exactly 2,048
       entries, then 7,000 null frames back to back, then the queue split
       between two frames at other sizes, each with a fill-time bound
   * - flow_abort_queued
     - frames with a reserved word type after 400 hits and at the first
       word, an overflow under the drop policy and a loss of step on a bad
       count, all while earlier frames wait in the commit queue
   * - flow_reset_queue
     - a FILL reset with one frame walking, one in its context and one and a
       half in the queue, then again with an aborted frame first in the queue
   * - flow_reset_scrub
     - a SCRUB reset while the first frame still walks and two frames wait in
       the queue
   * - flow_reset_rings_full
     - a FILL reset under a stalled output with the rings full, two frames in
       the contexts and two in the queue
   * - flow_status
     - STATUS and FRAMES_IN at idle after loads of every kind, STATUS bits
       fixed at zero read in mid-frame, under a stalled output and with null
       frames queued, then STATUS at idle after the rings were full
   * - payload_share_ready
     - 6,000 frames of 1 to 4 hits of 2 to 8 words with the output always
       ready, under alternating input, input gaps of 50% and 30% and full
       rate, so consecutive frames share segments and the emitter reads the
       segment that parse writes. Then 900 frames of one straight track of
       2, 8 or 16 eight-word hits, offered just below the output rate so
       that both payload ports are busy in nearly every cycle. The words go
       round the payload at least three times
   * - payload_share_stall
     - 6,000 such frames under output stalls of 10% to 70%, alternating
       output and alternating input and output, with a stall of 500 to 6,000
       cycles every 250 frames and a frame without stored words after about
       one frame in 33, at least three times round the payload
   * - payload_ring_edges
     - three rounds of frames that end exactly on a segment end, one word
       before it and one word after it, frames of 2,048, 2,047 and 2,046
       words, 1,024 hits of 28 samples from a non-zero offset (words in five
       segments) and from offset 0, small frames across segment ends up to
       segment 11, and the wrap from segment 11 to segment 0 inside an
       8,192-word frame, inside a hit or on a frame end
   * - payload_errors
     - two rounds of hits cut short by tlast across a segment end with the
       header on either side, aborts on a reserved word type or a loss of
       step after stored words that reach, cross or end on a segment end,
       runs of frames without stored words at a segment end, and 1,025 to
       1,064 hits under each OVF_POLICY near segment ends, whose headers
       past the 1,024th are never stored
   * - payload_fill_release
     - from ring positions 0, 5,000 and 22,628, under a 40,000-cycle output
       stall, frames of five- to eight-word hits with 2,000 words more than
       the payload holds, then 400 null, one-hit and short frames. The
       payload fills and holds the input back, and every frame leaves in
       order once the stall ends
   * - payload_fill_reset
     - a FILL reset after 23,976 input words under a 100,000-cycle output
       stall, an EMIT reset while the emitter reads the segment that parse
       writes, and a LAST reset with the payload full and null frames
       waiting behind it. Each epoch starts with a one-hit frame that meets
       the end of INIT, followed by 300 short frames with STATUS reads. On a
       design that holds one frame per segment the input stops far short of
       the FILL reset point, and the case stops on the cycle watchdog
   * - payload_busy_edges
     - 300 frames of every kind (short, null words and failed headers before
       the first stored hit, no stored word, cut short, aborted, 100 to 3,000
       words, one hit), each with STATUS reads before, among and after its
       first words, a quiesce every third frame and output stalls of 40% in
       the second half
   * - stream_edges
     - a full-scale 1,024-hit cluster over channels 0 to 255 that ends in
       bin 63, entered at either end and inside, rows along bins 0 and 63
       over every channel, corner blocks and diagonals entered at each hit,
       full-scale blocks of 16 channels by 64 bins at either channel edge,
       and hits that would join if a channel or bin wrapped round
   * - stream_collisions
     - a second hit in the cell of every hit of a two-sided cluster, sent
       last, first or straight after that hit, for tracks, a turn-back, a
       ring, a diagonal, a block and a track in the top corner, then three
       hits in the cells of the first and last emitted hits
   * - stream_cell_reuse
     - under either OVF_POLICY, the overflow hit and the hits dropped after
       it, and hits dropped by the format checks, whose cells are then taken
       by the next frame in the same context. The same cells with collisions
       in three frames running, and after an aborted frame
   * - stream_commit_collisions
     - collision hits committed two cycles apart, at full input rate with
       the output always ready. Short runs place a second, third or fourth
       hit straight after the owner of a track cell, alternate collisions
       between two cells of one bank at different addresses, between an even
       and an odd channel at one bank address, and among three such cells,
       in two-word, three-word and mixed hits. In 24 frames that wait in the
       commit queue and fill while the frame before walks, each frame starts
       on the cells of the last run of the frame before (the other context)
       and reuses a run of the frame two before, and every third frame
       starts with an owner and a collision hit. Frames aborted on a
       reserved word type or a COUNT of 0 after their runs, overflows under
       the keep policy with dropped hits on the runs' cells and an overflow
       under the drop policy are each followed by two frames on the same
       cells. The first frames after INIT, and again after a FILL reset
       inside a frame of runs, hold runs at bank addresses 0 and 2,047
   * - stream_full_frames
     - under either OVF_POLICY, frames of exactly 1,024 and 1,025 hits with a
       frame straight behind each, the 1,025th hit on the last word or
       followed by more hits or by dropped hits, dropped hits before the
       1,025th, 1,024 eight-word hits (8,192 words, the most that a frame
       stores) with a 1,025th behind them, all under long output stalls
   * - stream_formats
     - COUNT of 0, 29, 30 and 31 in mid-frame, on the first word and on a
       header with tlast, every reserved header bit, reserved bits on the
       frame's last hit and on a header with tlast, a dropped hit in a cell
       taken later, FE_FLAGS values, the last good and first bad raw time at
       every TBIN_SHIFT, every reserved word type in mid-frame, first and
       last, tlast on every sample word of a 28-sample hit, and sample words
       that look like headers
   * - stream_zero_hits
     - every kind of frame that sends no hit, each straight behind a
       1,024-hit frame, then in shuffled runs under output stalls
   * - stream_shift
     - a CTRL write before every frame, with every TBIN_SHIFT twice and
       OVF_POLICY changing, raw times at the edges of bins 0 and 63, writes
       inside frames, and null words, aborts and null frames as the first
       word at a new shift, with frames waiting behind a stalled output
   * - stream_stall_alternate
     - 50 frames of 0 to 1,024 hits back to back at full input rate, with
       output stalls of 500 to 30,000 cycles at random frame boundaries and
       inside input frames
   * - stream_dropped_limit
     - DROPPED at the top of its field: 1,024 kept hits and 65,541 dropped
       after them under the keep policy, followed by a frame with one drop,
       65,601 dropped headers in a frame aborted on a header with COUNT 0,
       and exactly 65,535 drops made up of format drops, overflow drops and
       a header with tlast. HITS_DROPPED is read after each group. Every hit
       is two words long
   * - ctl_reset_values
     - every register read during INIT after a FILL, WALK, EMIT, LAST and
       SCRUB reset and after a reset inside INIT, each following traffic that
       moved CTRL, every counter and both drain registers away from reset
   * - ctl_address_map
     - a read of every unmapped word and a write of all ones to it, with CTRL,
       DRAIN_MAX and FRAMES_IN read every 16 writes, writes of zero, all ones
       and two byte lanes to every read-only register, mapped reads through
       each value of paddr bits 1:0, then counters that count on
   * - ctl_back_to_back
     - 600 random accesses back to back at idle (writes read back in the next
       transfer, errors next to mapped accesses, read-only writes), then
       accesses between the words of frames in flight
   * - ctl_drain_clear
     - a DRAIN_MAX write moved cycle by cycle across the release of a frame
       of 0 to 3 hits. The case runs twice, first with a DRAIN_LAST read in
       place of each write, and the run with the writes must keep every
       drain that the read in the cycle of its write did not yet show, the
       write in the release cycle included (see Counters under traffic)
   * - ctl_config_drain
     - CTRL written before every frame while earlier frames wait, walk and
       leave behind a 15,000-cycle output stall, with 1,027-hit frames under
       either overflow policy and frames built for a larger shift, then the
       same with random output stalls
   * - ctl_config_edge
     - CTRL written in the cycle before the first word of a frame, some of
       which start with null words, and written again two cycles after that
       word, with 1,025-hit frames under either overflow policy
   * - ctl_dropped_limit
     - one frame with 65,539 dropped hit headers, so DROPPED stops at 65,535
       and HITS_DROPPED adds the held value
   * - ctl_counter_width
     - 300 aborted one-word frames and 300 collision hits, so ABORTS and
       COLLISIONS pass 8 bits
   * - spec_ctrl_word_cycle
     - CTRL written in the cycle of the first word, the second, the last or a
       random word of a frame sent to an idle engine, with the next frame
       built for the new TBIN_SHIFT, the same for a null frame, a null first
       word and a lone header with tlast, then behind a stalled output, and
       OVF_POLICY written in the cycle of the first word of 1,025-hit frames
   * - spec_init_status
     - STATUS read back to back from the first cycle out of reset to past
       INIT, with CTRL writes, DRAIN_MAX writes and unmapped reads among the
       reads, after the first reset, after a FILL reset and after a reset
       inside INIT
   * - spec_reset_first_read
     - every register read in the first cycle out of a reset, STATUS after a
       FILL, WALK, EMIT, SCRUB, LAST and INIT reset, CTRL after three of them,
       each counter and drain register after two, and two unmapped words. Each
       reset follows traffic that moved CTRL, every counter and both drain
       registers away from reset, or in INIT a CTRL and a DRAIN_MAX write
   * - spec_overflow_edge
     - frames of exactly 1,024 complete hits under each OVF_POLICY, ended by a
       lone header with tlast, a hit cut short by tlast, a hit with a reserved
       bit, a hit in bin 64 followed by a 1,025th complete hit, a bad COUNT, a
       reserved word type, null words, or a 1,025th hit in the cell of a kept
       hit. Only the last two kinds of 1,025th complete hit overflow
   * - stress_reset_points
     - 18 resets at points drawn from the case seed, three each while a
       frame fills, while a walk runs (WALK_ACTIVE read as 1), after a drawn
       number of output beats, while an aborted frame is scrubbed
       (SCRUB_ACTIVE read as 1), inside INIT (in its first four cycles,
       anywhere, or in its last eight) and a drawn number of cycles after a
       tlast. Each epoch starts with a CTRL write during INIT, with a frame
       without hits, or with a word that waits for the end of INIT and has
       the CTRL write inside its frame
   * - stress_abort_overflow
     - 60 frames drawn from normal frames, aborts on a reserved word type or
       a bad COUNT after 0 to 700 hits, 1,025 to 1,030 two-word hits ending
       on a lone header or a dropped hit, a keep-policy overflow that then
       loses step, 1,024 hits and frames without hits, with OVF_POLICY
       written before most frames while the frame before still leaves. The
       second half runs at full input rate with the output ready 40% of the
       time
   * - stress_config_midframe
     - a CTRL write between every pair of words of frames whose raw times
       lie at the edges of bin 0 and of the last bin of their shift, so a
       value taken in mid-frame moves a bin or drops a hit, with DRAIN_MAX
       writes and STATUS reads among them. Then OVF_POLICY flipped at six
       points around the 1,025th hit under either policy
   * - stress_config_first_word
     - 48 frames into an idle engine, each with a CTRL write whose access
       phase falls in the cycle in which its first word is taken (24 frames)
       or in the cycle after (24 frames). The write holds for the next frame,
       which is built for it, so a write taken early moves the bins of its
       own frame and a lost one those of the next. Every sixth frame has
       1,025 to 1,027 hits and the write flips OVF_POLICY, and every fourth
       starts with null words
   * - stress_alternate
     - frames of 0 to 1,024 hits with input words one cycle apart, with
       m_axis_tready high in every second cycle, and both, then eight
       1,024-hit chains with one-hit frames behind a 40,000-cycle output
       stall that fills the rings, emptied into the alternating ready
   * - stress_frame_sizes
     - frames of 0, 1, 1,023, 1,024 and 1,025 hits in an order in which
       every size follows every size once, under each OVF_POLICY, the
       second time at full rate with the output always ready. A fifth of the
       frames have hits of two to eight words
   * - stress_edge_collisions
     - random tracks pressed against channel 0, channel 255, bin 0, bin 63
       or a corner, each set of cells sent in three frames running (both
       contexts and back) at TBIN_SHIFT 0 to 5 with raw times at both ends
       of their bins, with second and third hits in drawn cells and hits in
       bin 64 beside hits in bin 63
   * - stress_chaos
     - 90 frames drawn from the kinds above (normal, without hits, aborted,
       overflowing, cut short, with null words and dropped hits, dense, edge
       tracks with collisions, 28-sample hits), with CTRL written before and
       inside frames, DRAIN_MAX written under traffic, output stalls of up to
       20,000 cycles, the traffic shape changed among full rate, alternating
       input, output or both, 10% gaps with 30% stalls and 80% stalls, and a
       FILL, WALK, EMIT, SCRUB or LAST reset after about one frame in
       seventeen

The payload cases aim at the payload of F and run in both builds.

The flow_reset cases start every epoch with a one-hit frame, so a word is
offered from the first edge after rst_n rises and meets the first cycle after
INIT. After every second reset the first access is a CTRL write of all ones,
which completes in the first cycle out of reset. CTRL is read back as
0x0000_010F, written back to 0 and read again before the ID read.

Consecutive register accesses of a case go out back to back, up to four in a
row, so the setup phase of one transfer directly follows the access phase of
the one before. An input word that follows an access is offered in the cycle
after its access phase. A write can also be placed beside the word before it
(a ``K`` line, ``write_beside_word`` of the model's Stimulus), so that its
access phase falls in the cycle in which that word is taken (lag 0) or in the
cycle after (lag 1). The testbench offers the word in the setup phase of the
write for lag 1 and in its access phase for lag 0, and fails the case unless
the access phase falls lag cycles after the cycle in which the word is taken.
The model applies the write after the word in both cases, so that word still
sees the register as it was. A case that uses such writes must leave the
input ready for the word. Each case prints an ``apb`` line with the accesses,
those back to back, the DRAIN_MAX writes whose access phase fell in a walk
release cycle, the CTRL writes in the cycle before the first word of a frame,
in its cycle, one cycle after it and two cycles after it, and the writes
beside a word.

Every case's output also passes ``dv/model/hrl_label_check.py``, which checks
with ``scipy.ndimage.label`` that each unbranched component leaves as exactly
one cluster. In F each emitted cluster must also lie in one component, and in
S each such component must match one cluster record in hit count, extents
and charge.

The records are recomputed from the interface specification by
``dv/model/hrl_record_check.py``, which parses the stimulus itself and shares
no code with the model. In F every field of a cluster record is worked out
from the hits sent before it, with the collision status of each hit taken
from the input frame, and the sent clusters must match a walk written from
section Walk order. In S the cluster records are worked out from the input
with the membership of that walk, and every S frame whose F run of the same
case holds the same input frame must carry exactly the records of that F
output frame. Every frame record is recomputed from the input, with CLUSTERS
equal to the records sent and at least the number of components and
collision hits. The check runs on the testbench output (``out.txt``) and on
the model stream (``expected.txt``) of every case, and a mismatch in either
fails the case.

In every case the testbench also reads STATUS and the counters in the
background, in runs of back-to-back reads one every two cycles. Half of the
reads go to STATUS and the others to one of the ten registers from
FRAMES_IN to DRAIN_MAX. A run starts at random every 20 to 400 cycles, at
the first word of a quarter of the input frames, after a quarter of the
input and output frame ends, and at the first beat of one output frame in
ten, which it follows to two reads past the frame's last beat. A run after a
frame end starts on either cycle parity and reads FRAMES_IN or FRAMES_OUT
every second time. The testbench stamps the events A(k), H(k), T(k), F(k) and L(k) of the
interface specification (sections Busy bits and Counter and status timing)
for every frame, taking from the model the input word of each frame that is
stored first, and checks EMIT_BUSY, PAYLOAD_BUSY and the reserved bits of
every STATUS read against the rules of those sections, whichever process
made the read. Each case prints a ``status`` line with the number of reads
and the reads that fell on each edge of the busy windows.

CTX_BUSY, WALK_ACTIVE and SCRUB_ACTIVE follow internal events, so the
testbench checks that they read 0 outside their windows. CTX_BUSY of context
k mod 2 can be set only from cycle A(k) + 7 to L(k) - 1, WALK_ACTIVE only
from T(k) + 11 to L(k) - 1 of a frame with accepted hits, and SCRUB_ACTIVE
only from T(k) + 8 to F(k) - 1 of an aborted frame with a complete hit
before its aborting word. A ``status bits`` line gives the reads with each
bit set.

Rules and checks
~~~~~~~~~~~~~~~~

Each group of rules of the interface specification is listed with the cases
that reach it and the comparison that fails when the rule is broken. A case
that only exercises a rule is not counted as its check.

.. list-table::
   :header-rows: 1

   * - rules (interface specification, section)
     - cases
     - check that fails
   * - reset release on the second edge, no handshake while in reset (Clock
       and reset)
     - every case, reset_*, flow_reset_*
     - a handshake on s_axis, m_axis or APB in reset, and pready low in the
       access phase of the ID read that completes in the first cycle out of
       reset
   * - INIT of 2,048 cycles, INIT_BUSY, s_axis_tready low in INIT and a word
       taken in the first cycle after it, APB during INIT (Clock and reset)
     - every case, spec_init_status, reset_init, ctl_reset_values,
       stress_reset_points
     - INIT_BUSY of every STATUS read against the cycle out of reset, with
       reads in cycles 2,046 and 2,048 of every reset, s_axis_tready in
       every INIT cycle, and the first word of every epoch, which is offered
       through INIT
   * - reset values of every register, STATUS 0x1 with INIT_BUSY set and the
       busy bits clear, in the first cycle out of reset (Clock and reset,
       Registers, Busy bits, Counter and status timing)
     - spec_reset_first_read
     - the read of each X line that names a register, against the reset value
       from the model, and that it completes in the first cycle out of reset
   * - reset in any state, FIRST_AFTER_RESET and sequence 0 (Clock and reset)
     - reset_*, reset_prefetch, flow_reset_*, ctl_reset_values,
       spec_init_status, stress_reset_points, stress_chaos
     - output beats of each epoch and register reads against the model
   * - word types, header fields, the format table and its order (Input
       stream)
     - formats, stream_formats, stream_zero_hits, corners
     - frame record (FORMAT, DROPPED) and output beats against the model
   * - overflow, abort, counting rule, DROPPED at its top (Input stream)
     - overflow_keep, overflow_drop, stream_full_frames, stream_dropped_limit,
       ctl_dropped_limit, double_abort, flow_abort_queued, spec_overflow_edge,
       stress_abort_overflow, stress_frame_sizes
     - frame record and HITS_DROPPED, OVERFLOWS and ABORTS against the model
   * - TBIN_SHIFT and OVF_POLICY sampled at the first word, writes in
       mid-frame (Configuration sampling, Requests that meet)
     - regs, stream_shift, ctl_config_edge, ctl_config_drain,
       spec_ctrl_word_cycle, stress_config_midframe, stress_config_first_word
     - TBIN_SHIFT, bins and flags of the frame records against the model, and
       the access phase of a write beside a word against the cycle in which
       its word is taken
   * - clustering, collisions, walk order, hits committed on one cell bank
       in consecutive commit slots (Clustering, Requests that meet)
     - topologies, dense, corners, gate_edges, stream_edges,
       stream_collisions, stream_cell_reuse, stream_commit_collisions,
       stress_edge_collisions
     - output beats against the model, the label check, the walk and emit
       unit testbenches
   * - output formats of F and S, cluster and frame records (Output stream)
     - record_mix, corners, stream_edges, sequence_wrap
     - output beats bit for bit against the model
   * - AXI4-Stream handshake, beat held until taken (Ports)
     - every case with output stalls, stress_alternate
     - data and tlast of a stalled beat in the next cycle, and the bound
       checkers
   * - reset values, read-only writes, unmapped addresses, paddr bits 1:0,
       pstrb, pprot, DRAIN_MAX cleared by any write (Registers)
     - regs, ctl_address_map, ctl_back_to_back, ctl_reset_values,
       spec_init_status
     - reads against the model, and pslverr of every access and the zero
       read data of every unmapped read
   * - no wait states, reserved STATUS bits 4, 6, 7 and 31:10 (Registers)
     - every case
     - pready of every access phase out of reset, every STATUS read
   * - EMIT_BUSY and PAYLOAD_BUSY (Busy bits)
     - every case, payload_busy_edges, payload_errors
     - every STATUS read against the port events, see above
   * - counters, DRAIN_LAST and DRAIN_MAX under traffic, CTX_BUSY, WALK_ACTIVE
       and SCRUB_ACTIVE (Counter and status timing)
     - every case, ctl_drain_clear, flow_chain_small, double_abort,
       stress_config_midframe, stress_chaos
     - every read against the port events, see Counters under traffic
   * - drain of 5n + 1, walk of five cycles per hit (Drain)
     - drain_topology, back_to_back_small, every case
     - DRAIN_LAST and DRAIN_MAX against the model, walk checker assertions
   * - sustained rates and the ideal schedule (Sustained rates)
     - rate_*, throughput_s, throughput_f
     - rate below 98% of the bound or output rate more than 1% above it,
       see Rate measurement
   * - buffers full, no word lost, frames in order (Frame flow and throughput,
       Requests that meet)
     - flow_*, stall_long, stream_stall_alternate, stress_alternate
     - output beats, fill-time windows, cycle watchdog
   * - payload shared by consecutive frames, a segment taken at its first
       word and freed with the frame that fills it, a parse write and an
       emitter read on one payload RAM (Frame flow and throughput, Requests
       that meet)
     - payload_*, rate_long_short, rate_long_burst, flow_ring_wrap,
       stream_full_frames
     - payload assertions of the ingest, hitbuf and payload power checkers,
       output beats, cycle watchdog
   * - counters of 32 bits that wrap (Registers)
     - ctl_counter_width, sequence_wrap, stream_dropped_limit
     - values of up to 18 bits only, because a wrap needs 2^32 events
   * - port widths (Ports)
     - every case
     - the widths of s_axis_tdata, m_axis_tdata and paddr against the port
       table, at the start of the simulation
   * - s_axis_tready independent of s_axis_tvalid (Ports)
     - every case
     - s_axis_tready before and after s_axis_tvalid is flipped in the low
       half of every cycle out of reset. The flip is undone before the next
       rising edge

On this revision every case of both builds passes with its label check (88
cases of each), and so do the runs of smoke, random_mix, double_abort and
reset_fill from all-zero and all-one state, the model self-tests and the unit
testbenches (make test in the CI run). A throwaway copy of the testbench made
each port check fail on smoke and reset_init in build F, with INIT taken one
cycle longer or shorter, the pslverr of DRAIN_MAX inverted, the held data
compared with one bit flipped and INIT_BUSY expected to fall two cycles
early. Another copy, whose s_axis_tready port was ANDed with s_axis_tvalid
outside hrl_top, failed the tvalid probe on smoke. The
``apb`` lines count 38 writes beside a word in spec_ctrl_word_cycle and 48 in
stress_config_first_word, 24 in the cycle of a first word and 24 in the cycle
after it.

With spec_reset_first_read, spec_overflow_edge, the reads in the first cycle
out of reset, the port width check and the common-frame check of the fill
counters, ``make test`` (JOBS=2) gave 371 passed and 0 failed, every one of
the 90 cases of each build with its label check.

Two throwaway copies showed that a write placed a cycle early is caught. With
a model that applied every write beside a word before its word, and the same
writes and words in the stimulus, spec_ctrl_word_cycle and
stress_config_first_word failed in both builds on an output beat that
differed from the model. With a testbench that offered the word in the access
phase of a lag 1 write, stress_config_first_word failed in build F at its
first such write, whose access phase then fell in the cycle in which the word
was taken.

Counters under traffic
~~~~~~~~~~~~~~~~~~~~~~

Every read of a counter or drain register, from the background runs or
from the stimulus, is checked in the cycle of its access phase against the
port events seen so far. The model gives for each frame its ACCEPTED,
DROPPED, OVERFLOW and ABORT fields and whether its context is scrubbed, and
for each cluster record the index of its last beat among the expected beats
and its COLLISION bit. An event not seen yet lies after the read, which is
all that the windows need.

.. list-table::
   :header-rows: 1

   * - register
     - value checked in cycle t
   * - FRAMES_IN, FRAMES_OUT
     - exactly the frames with T(k) + 2 <= t, L(k) + 2 <= t
   * - CLUSTERS, COLLISIONS
     - exactly the cluster records (with COLLISION) whose last beat was taken
       in cycle t - 2 or earlier
   * - HITS_ACCEPTED, HITS_DROPPED, OVERFLOWS, ABORTS
     - the sum of the model's field over frames 0 to j, for some j from the
       last frame with F(j) <= t up to the frame before the first with
       t < T(k) + 7, and no j below the lowest that an earlier read of any of
       the four has shown
   * - DRAIN_LAST
     - 5n(j) + 1 for some j from the last frame with L(j) <= t up to the
       frame before the first with t < T(k) + 5n(k) + 12, or 0 before the
       first frame
   * - DRAIN_MAX
     - the largest drain of frames i + 1 to j, with j as for DRAIN_LAST and
       i the frame whose drain DRAIN_LAST could show in the access phase of
       the last DRAIN_MAX write (i = -1 without a write)

The four fill counters take the values of a frame in the same cycle and
fills end in frame order, so a read of one of them fails when every frame
that its value allows lies below the lowest frame that an earlier read of
another allowed. A skew of two cycles or more between them is caught this
way, while a skew of one cycle cannot be seen, because two reads are at least
two cycles apart.

A throwaway copy of the testbench that replaced the value of every
HITS_DROPPED read by the sum up to the lowest frame of its window, which the
window alone allows, failed flow_chain_small and stress_abort_overflow in build
F on this check. A copy of the spec_reset_first_read stimulus whose STATUS read
after a WALK reset expected 0 failed in build F on that read, with 0x1 seen.

Without more information a DRAIN_MAX write inside a drain window is checked
for either outcome. For the cases of ``PROBE_CASES`` in the Makefile
(ctl_drain_clear) the .sim result therefore comes from two runs with the
same seed. The first reads DRAIN_LAST in place of each DRAIN_MAX write and
writes the values to ``drain_probe.txt``. Reads and DRAIN_MAX writes change
the timing of no other event, so in the second run, with the writes, i is
narrowed to the frames whose drain equals the value read in the same cycle.
The output beats of the two runs must be identical cycle for cycle, and the
number of writes must equal the number of probe reads. A ``counters`` line
gives the reads, those in the cycle before or of a FRAMES_IN or FRAMES_OUT
change, those inside a fill or drain window, and the DRAIN_MAX writes inside
a drain window with those that keep the newest drain.

All 88 cases of each build pass these checks on this revision. The 87 cases
of revision 21031a6 made 288,632
counter reads in F and 350,094 in S, and 164 DRAIN_MAX writes of
ctl_drain_clear in each build matched to their probe reads (75 and 80 inside
a drain window, 10 and 8 of them keeping the newest drain). Each check was
also made to fail in build F by a throwaway copy of the testbench that moved
one bound, with the checks delayed by up to 40 cycles where the moved bound
needs a later event. The exact delays fail when moved by one cycle. The
windows are wider than what the RTL shows in these cases, so the table gives
the smallest move of 1, 2, 4, 8, 16 or 32 cycles that failed.

.. list-table::
   :header-rows: 1

   * - bound
     - case
     - smallest move that failed
   * - FRAMES_IN at T(k) + 2
     - flow_chain_small, ctl_drain_clear
     - one cycle earlier or later
   * - FRAMES_OUT at L(k) + 2
     - flow_chain_small
     - one cycle earlier or later
   * - CLUSTERS and COLLISIONS at C + 2
     - random_mix
     - one cycle later
   * - fill window start T(k) + 7
     - flow_chain_small
     - two cycles later (a new sum was read at T(k) + 8)
   * - fill window end F(k)
     - flow_chain_small
     - 32 cycles earlier
   * - drain window start T(k) + 5n(k) + 12
     - ctl_drain_clear
     - two cycles later (a null frame's drain was read at T(k) + 13)
   * - drain window end L(k)
     - flow_chain_small
     - 32 cycles earlier
   * - CTX_BUSY from A(k) + 7
     - flow_chain_small
     - two cycles later
   * - WALK_ACTIVE from T(k) + 11
     - flow_chain_small
     - four cycles later
   * - CTX_BUSY and WALK_ACTIVE up to L(k) - 1
     - flow_chain_small
     - eight cycles earlier
   * - SCRUB_ACTIVE from T(k) + 8
     - double_abort
     - one cycle later
   * - SCRUB_ACTIVE up to F(k) - 1
     - double_abort
     - 32 cycles earlier
   * - DRAIN_MAX after a write, from the probe run
     - ctl_drain_clear
     - the outcome of the probe read reversed where it decides one

Reset edges
-----------

The testbench follows rst_n with its own count of rising edges since the
release, so the logic is in reset while rst_n is low and until the second
rising edge after it rises. It drives the following at every reset, the
reset at the start of a case included:

.. list-table::
   :header-rows: 1

   * - window
     - stimulus
     - check
   * - rst_n low, to the first edge after it rises
     - a one-sample header with tlast on s_axis, m_axis_tready random
     - the case fails if no word is offered in a cycle of this window
   * - logic in reset
     - the first word of the epoch from the first edge after rst_n rises, if
       the epoch starts with one. An ID read whose access phase starts in
       reset
     - the case fails on any handshake on s_axis, m_axis or APB
   * - first cycle out of reset
     - the ID read completes, or the read that the X line of the reset names,
       then a STATUS read
     - ID value or the reset value from the model, INIT_BUSY set
   * - INIT (cycles 0 to 2,047 out of reset)
     - any access of the stimulus, and a STATUS read in cycle 2,046
     - INIT_BUSY set in every STATUS read, s_axis_tready low in every cycle
   * - first cycle after INIT (cycle 2,048 out of reset)
     - a STATUS read whose access phase falls on this cycle, chained to the
       read in cycle 2,046. The testbench reserves the APB 16 cycles ahead,
       so no other access can move them
     - pready high, pslverr low and INIT_BUSY clear in that cycle, and the
       word offered in it taken. The case fails when a reset runs past this
       cycle without such a read

An X line can name a register (``X mode count addr value``, the ``read``
argument of ``reset`` in the model's Stimulus). Its read then takes the place
of the ID read, or of the CTRL write after every second reset, and the case
fails unless it completes in the first cycle out of reset with the reset value
that the model gives, or with PSLVERR and zero data for an unmapped word. The
count of such reads is printed on the ``reset access`` line.

A stream master may raise tvalid only from the first edge after reset
release, so the header is withdrawn on that edge and never held after it.
The count of resets, of second synchronizer cycles with a word offered and
of reads on the first cycle after INIT is printed on a ``reset access``
line. The top checker asserts in addition that s_axis_tready, m_axis_tvalid
and pready are low in reset, that s_axis_tready stays low during INIT and
that a word offered in the first cycle after INIT is accepted.

Initial state
-------------

Every case runs from random flop and RAM state (``+verilator+rand+reset+2``).
The testbench draws its input gaps, output stalls, reset lengths, pprot and
the pwdata of reads from xorshift generators of its own, seeded from the
case seed, and the background STATUS reads from another. The traffic of a
case therefore does not change with the number of values that the simulator
draws for the initial state of the design.

``make test`` runs the cases smoke, random_mix, double_abort and reset_fill
of both builds again from all-zero and from all-one state
(``+verilator+rand+reset+0`` and ``+1``), with the seed and traffic of the
random run. The RAM models take their power-up contents from ``$urandom`` in
every reset mode, so in these two runs a module that the testbench binds into
every ``hrl_ram_sp`` overwrites each word with zeros or ones before the first
clock edge. Each run writes its output beats with their cycle numbers
(``+beats``), and the ``init`` result of the case fails unless the three
traces are identical, naming the first beat that differs. A difference means
that an output depends on a flop or RAM word that neither reset nor INIT
sets. On this revision the four cases pass in both builds. A throwaway change
of the testbench that held m_axis_tready low for 300 cycles in the all-one
run only made the check fail at the first output beat.

Seed sweep
----------

``make test`` runs every case with SEED 0. The cases whose stimulus or
traffic is drawn at random were also run with other values of SEED, one
simulation per case and build through the ``.sim`` rule of the Makefile
(``make SEED=n``). SEED changes the testbench seed of every case and, for a
case that does not set its own traffic shape, its input gap, output stall
and stall bursts. The stress cases were in addition run with the seed of
their own ``random.Random`` offset, in throwaway copies that are not kept,
so with other frames, reset points and traffic changes. Some runs were made
on the testbench from before the alternating traffic mode or the writes
beside a word, which change nothing for cases that do not use them. Every
run of the sweep was made before the port checks, the INIT and STATUS checks
and the spec cases were added to the testbench, and the sweep has not been
repeated with them. The payload cases and rate_long_short, rate_long_burst
and rate_short_hits are newer than the sweep and were not part of it.

.. list-table::
   :header-rows: 1

   * - cases
     - draws
     - runs, both builds
     - result
   * - random_mix, topologies, dense, back_to_back_small, idle_one_hit,
       formats, overflow_keep, overflow_drop, double_abort, reset_fill,
       reset_walk, reset_emit, reset_scrub, stream_stall_alternate,
       ctl_back_to_back, ctl_config_drain
     - SEED 2 to 8
     - 224
     - all passed
   * - the eight stress cases
     - SEED 0 to 6, with the label check at SEED 0
     - 112
     - all passed
   * - the stress cases except stress_chaos and stress_config_first_word
     - variants 1 to 8 (SEED 1 to 8), with the model and cases from before
       the DRAIN_MAX change
     - 96
     - 93 passed, stress_config_midframe failed in variant 3 (F and S) and
       variant 8 (S)
   * - stress_chaos, stress_reset_points, stress_abort_overflow
     - variants 9 to 20 (SEED 9 to 20)
     - 72
     - all passed
   * - stress_config_midframe, stress_alternate, stress_frame_sizes,
       stress_edge_collisions
     - variants 21 to 26 (SEED 21 to 26)
     - 48
     - all passed
   * - stress_chaos
     - variants 27 to 80 (SEED 27 to 80)
     - 108
     - all passed
   * - stress_reset_points, stress_abort_overflow, stress_frame_sizes
     - variants 27 to 50 (SEED 27 to 50)
     - 144
     - all passed
   * - stress_config_first_word
     - variants 1 to 8 (SEED 1 to 8)
     - 16
     - all passed
   * - smoke, gate_edges, idle_one_hit, record_mix, reset_init,
       back_to_back_small, stream_formats, reset_fill, stream_collisions,
       ctl_address_map, reset_walk, reset_emit, topologies, reset_scrub,
       flow_ring_wrap_short, double_abort, drain_topology, regs, corners,
       formats, ctl_reset_values, dense, overflow_keep, overflow_drop,
       random_mix
     - alternating input and output, input alone and output alone
       (``+gap=101`` and ``+stall=101`` given to the testbench directly)
     - 150
     - all passed
   * - every other case that sets its own traffic, except ctl_drain_clear,
       flow_ring_wrap, ctl_dropped_limit, rate_n1024, rate_random,
       rate_alternate and rate_ramp
     - every traffic line of the stimulus replaced by alternating input and
       output, rate and throughput windows left out
     - 66
     - all passed

The three failures were an error of the model. Each run wrote DRAIN_MAX
under traffic right after the tlast of a four-hit frame and read DRAIN_MAX
after the next quiesce. The model cleared that frame's drain with the write
and expected 0. The block returned 0x15, the frame's drain of 5n + 1,
because its walk ended after the write, and the interface specification
(section Counter and status timing) keeps a drain that DRAIN_LAST shows
after the access phase of the write. The model now expects only the bits on
which every outcome agrees, and the failing stimulus of variant 3 passes
with it in build F. No run showed a difference that the specification
places in the RTL, so ``dv/tests/known_failures.txt`` is unchanged.

The eight stress cases were also run at SEED 0 from all-zero and all-one
state through the ``.init`` rule, by hand and not under ``make test``, and
gave the same output beats on the same cycles as from random state in both
builds. The stress cases run at SEED 0 in ``make test`` and count in ``make
coverage``, but no row of ``make mutants`` takes one as its test.

Rate measurement
----------------

The rate cases run with the output ready and the input valid in every cycle.
The model works out the ideal schedule of the interface specification
(section Sustained rates) from the accepted hits and words of each frame and
from the length of its own expected output of that frame, and passes the
bound over frames j + 1 to m to the testbench. The window of the cases of 210
frames is frames 10 to 209 (j = 9, m = 209). rate_long_short, rate_long_burst
and rate_short_hits send their group of frames four times, and the window
starts at the last frame of the first group, so the first group fills the
buffers and the other three are measured.

.. list-table::
   :header-rows: 1

   * - cases
     - frames
     - j
     - m
   * - every other rate case
     - 210
     - 9
     - 209
   * - rate_long_short
     - 68
     - 16
     - 67
   * - rate_long_burst
     - 804
     - 200
     - 803
   * - rate_short_hits
     - 404
     - 100
     - 403

The testbench measures the output-side rate between the last output beats
of frames j and m and the input-side rate between their last input words. It
prints both with the bound on a ``throughput`` line, which ``make figures``
collects. The case fails when either rate is below 98% of the bound, and
when the output side takes fewer than 99% of the cycles of the bound (a rate
more than 1% above it), because the ideal schedule then misses a limit of the
design. A case also fails when its window does not hold the words and beats
that the model expects, or when tvalid or tready was low inside the window.
The output beats are compared with the model and the label check runs as in
every other case.

The term r(k) of o(k), which holds the last beat of a frame until its walk
ends, never changes the bound in the windows of the rate cases. It is checked
by the model unit test ``test_frame_record_waits_for_the_walk`` in
``dv/model/test_hrl_rate.py`` instead, with a frame of 1,024 one-sample hits
followed by two one-hit frames.

The commit stage's term c(k-1) + m(k) + 2 sets the bound of one rate case,
rate_random in S, where a frame of 343 hits waits for the commits of the
frame of 35 hits before it. That case measures its bound to the cycle,
37 cycles of 501,572 more than the schedule without the term gives, which
the 1% margin of the testbench would let pass. The unit tests of frames
without hits in ``dv/model/test_hrl_rate.py`` fail on the schedule without
it.

On a design that holds one frame per payload segment (revision 8af5606),
rate_long_short and rate_long_burst measured 60% and 57% of their bounds in
F, because no more than 12 frames could hold payload words at a time.

Checkers
--------

Checker modules are bound into the top and into each unit
(``dv/checkers``). They hold concurrent assertions on both AXI4-Stream
handshakes, APB4, every ``hrl_ram_fifo`` (order, count, no push when full
and no pop when empty, in ``hrl_ram_fifo_checker``), the emitter FIFOs and
beat credit, source exclusivity on every bank, the walk slot (five cycles,
at most seven cell accesses, no bank access for a collision hit, release 5n
cycles after take, zero gap between walks), the encoder latency, the clock gates and the
flop enables of idle contexts, the sequencing of contexts, emission rings
and payload segments, and the ready output cycles that a frame's hits and
records may wait after its walk ends (Bounded response). Their cover
properties form the cover points of the test plan, and ``make coverage``
fails if any is never hit. Every access to a
macro row must fall in a cycle in which that row's gate enable is high, every
access to a cell bank, hit table, pointer table or payload bank in a cycle
in which that RAM's own gate term is high, and no macro row may see a clock
edge while reset is held or while no frame owns it. A bank gate may open
without an access only for a commit write dropped as a collision, and a
payload bank is clocked in exactly the cycles of its accesses.

The power checker counts, every cycle, the flop bits whose enable is on and
whose clock gate is open, and the cell-bank accesses of fill and walk. It
prints the average enabled-flop fraction with the number of flop bits counted,
and the accesses per hit, at the end of each case. The width of every group
of flops is taken with ``$bits`` of the registers themselves, by hierarchical
reference, so a change of width in the RTL changes the count. Every declared
register bit is counted, also those that synthesis removes as constant or
unused. A new register must still be added to the checker with its enable,
and the total can be compared with the flop and memory bits of a Yosys
elaboration before optimization (``proc`` without ``opt``). The flops of
``hrl_hitbuf``, the held word among them, are added by
``hrl_power_payload_checker``, because the power checker is also built for S,
whose file list has no ``hrl_hitbuf``.

Payload checks
~~~~~~~~~~~~~~

In F the ingest checker keeps a model of the payload from the write port of
parse and the free pulses of ctl. A write at offset 0 takes a segment and a
write at offset 2,047 fills it. The model holds the address of the next
write, the segments taken and filled, the free count, the number of segments
that each frame fills, and whether a frame that stored words is still
waiting for its free pulse. A free pulse returns its count of segments in
ring order, oldest first.

.. list-table::
   :header-rows: 1

   * - property (hrl_ingest_checker)
     - statement
   * - a_payload_contiguous
     - every write is at the address after the previous write in ring order,
       across frame ends, and the first write after reset is at offset 0 of
       segment 0
   * - a_payload_segment_free
     - a write at offset 0 is to a segment that is not taken, with the free
       count above zero
   * - a_payload_write_taken
     - every other write is to a taken segment
   * - a_payload_write_not_freed
     - no write is to a segment that a free pulse returns in the same cycle
   * - a_payload_frees_held, a_payload_frees_filled
     - a free pulse returns only segments that are taken and filled
   * - a_payload_free_count
     - the free count is at most 12 and equals 12 less the taken segments
   * - a_payload_take_with_free, a_payload_free_bound
     - the take of parse finds its own free count (free_segments_s1) above
       zero, and that count never exceeds 12
   * - a_payload_frame_segments
     - a frame fills at most FRAME_SEGMENTS_MAX = 4 segments
   * - a_summary_segments
     - payload_segments of each fill summary is the number of segments that
       its frame filled
   * - a_freed_segments
     - each free pulse comes for the oldest frame not yet freed and carries
       the count of its fill summary
   * - a_payload_busy
     - ingest_ctl_payload_busy is high exactly while the frame in parse has
       written a word, or a frame that wrote words has ended and the free
       pulse of the newest such frame has not come
   * - a_ready_with_room
     - s_axis_tready is high when ctl enables the input, the commit queue has
       room and at least two segments are free. Parse takes a segment a
       cycle before its write reaches the port, so the check allows for one
       segment fewer than the model counts
   * - a_no_payload_writes, a_no_payload_segments, a_no_payload_busy (S)
     - no payload or pointer write, no segment count and no payload busy

The hitbuf checker compares the lane, offset[1:0], of the emitter's read
with those of the held word and of the new write, from the addresses at the
ports.

.. list-table::
   :header-rows: 1

   * - property (hrl_hitbuf_checker)
     - statement
   * - a_word_bank_exclusive, a_one_word_write
     - no bank is read and written in one cycle, and at most one bank is
       written
   * - a_bank_gate_exact
     - the gate of each bank is open in exactly the cycles in which it is
       read or written, and equals the enable of its RAM wrapper
   * - a_hold_no_overflow
     - the held word and a new word are never both in the lane that the
       emitter reads, so one held word is enough
   * - a_hold_written_first
     - the held word is written exactly when a word is held and the emitter
       does not read its lane, and never in the same cycle as the new word
   * - a_read_not_held, a_read_not_filled
     - no read is of the held word or of the word written in that cycle
   * - a_ingest_segment_range, a_emit_segment_range
     - writes and reads name segments 0 to 11
   * - a_ptr_ctx_exclusive, a_ptr_access_gated, a_ptr_one_source
     - the pointer table of a context is never accessed by fill and walk in
       one cycle, every access finds its gate open, and fill never accesses
       the table of a context whose row the walk selects

At the end of each F case the hitbuf checker prints the payload words, the
writes deferred by a read of their lane, the cycles with a held word and the
longest run of cycles in which one held word was blocked.

``hrl_power_payload_checker`` keeps an ownership model of the segments of its
own. A segment is owned from its write at offset 0 until a free pulse returns
it, and free pulses return segments in ring order. A bank holds one lane of
the four segments of its group (segment[3:2]), so a_free_bank_unclocked lets
a bank row see a clock edge only while one of those four segments is owned
or being taken, and a_reset_bank_unclocked lets it see none while reset is
held. The checker also counts the clock edges of every bank row, which the
macro power checker prints with those of the other macros.

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - reached when
   * - c_payload_wraps
     - ingest
     - segment 0 is taken while other segments are still taken
   * - c_payload_shared
     - ingest
     - the first write of a frame is not at offset 0, so the frame shares a
       segment with the frame before it
   * - c_payload_open_after_free
     - ingest
     - a segment is still taken while no frame holds stored words
       (ingest_ctl_payload_busy low)
   * - c_payload_held_by_segments
     - ingest
     - a word is offered and refused with fewer than two segments free
   * - write_deferred_cover
     - hitbuf
     - a write waits because the emitter reads its lane
   * - hold_blocked_cover
     - hitbuf
     - the held word is blocked by a read and the new word is written past
       it
   * - hold_and_fill_cover
     - hitbuf
     - a new word arrives while a word is held

Formal proof of the walk
------------------------

The walk is proved with SymbiYosys at the formal size (define ``HRL_SMALL``:
16 channels, 8 bins, 16 hits). The harness ``formal/hrl_walk_formal.sv`` holds
the real hrl_walk, hrl_idstore with its scrub unit, and one hrl_pend with its
encoder per context. The sources are read with ``SYNTHESIS`` defined, so every
RAM is the flop array of the synthesis build. In place of ingest and hrl_ctl,
the harness drives a free commit sequence and the frame sequencing, bound only
by the rules of the interface specification:

* A commit reads the hit's cell, then in the next cycle writes the cell
  (unless an earlier hit of the frame owns it), the hit table row and the pend
  bit. The next read follows one cycle later. Hits are numbered from 0, and
  channel, bin and the number of hits (0 to 16) are free.
* Frames use the contexts alternately. Commits start after INIT, and in a
  context only from the cycle after the release cycle of its previous walk.
* A frame can be aborted at the end of its fill. When the scrub unit is free,
  earlier frame first, ctl_store_scrub_start with the frame's hit count and
  ctl_pend_clear_all clear it, and after store_ctl_scrub_done it is offered
  as a frame of zero hits.
* ctl_walk_frame_valid offers the next frame in order, at the earliest four
  cycles after its last commit write, so that its first walk slot starts at
  least COMMIT_WALK_CYCLES after that write, and holds it until the take.

The harness also fixes the following, which the proof therefore leaves out:

* Charge and peak of a hit carry its context and hit number, and the pointer
  input is tied to zero. These values only pass through the walk.
* ctl_pend_gate_en and the commit term of the bank gates are held high and
  the library clock gate is replaced by a wire, so the pend flops load on
  every edge. At this size every RAM is a flop array without a gate, so
  whether each access finds its gate open is checked in simulation only, by
  the RAM wrapper, store and hitbuf checkers. The walk's own gate outputs
  are proved (a_walk_bank_gate_exact).
* The RAMs keep their read data after a write, as the flop arrays do. The
  walk never reads a RAM that a commit writes (property ctx_cells and
  ctx_rows), and the simulation model scrambles that data.

The harness keeps its own record of each committed hit and of the hits
handed to emit, and runs the walk-order procedure of the specification on it.
The properties are immediate assertions in the harness.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - once_in_frame, once_new, once_all
     - every committed hit is handed to emit exactly once, and all of them
       before the release
   * - data_position, data_row
     - channel, bin, collision flag, charge and peak of a handed hit are those
       committed under its hit number in the walked context
   * - cluster_neighbors
     - consecutive hits of a cluster are neighbors, and the first hit of a
       second side is a neighbor of the entry
   * - order_hit, order_flags
     - hits, entry and side marks and the end flags follow the walk-order
       procedure, including the re-check of the return hit
   * - ctx_cells, ctx_pend, ctx_rows
     - bank accesses and pend clears stay in the walked context, and a row
       read leaves it only for the next frame's entry in the last slot or
       from idle
   * - release_time, release_due, release_zero
     - the release comes exactly 5n cycles after the take (drain 5n + 1), and
       in the take cycle for a frame of zero hits
   * - take_valid, take_after_release, frame_events
     - a frame is taken only when offered and after the previous release,
       and frame start and end reach emit in the cycles the specification
       gives
   * - store_commit_read
     - the store returns the owner of the cell that a commit reads
   * - scrub_done
     - the scrub of an aborted frame reports done after its last cell clear
   * - a_walk_bank_gate_exact, a_walk_row_sel_covers
     - each walk bank gate flop is high in exactly the cycles in which the
       walk accesses that bank of that context, and every walk row read has
       the row select of its context

The ``prove`` task of ``formal/hrl_walk.sby`` is an unbounded proof by
1-induction with smtbmc and bitwuzla. The base case checks the state after
reset, and the step shows that every state meeting all assertions leads only
to states meeting them. For the step to hold, the harness carries helper
invariants (``inv_*``), which are proved in the same run:

* The harness keeps an owner map, cell by cell, updated by its commits, by
  the walk's visits and by the scrub. The cell banks equal the map, a valid
  entry names a non-collision hit at that cell that is pending or not yet
  reached by the scrub, and every such hit has its entry.
* A pend bit is set exactly when its hit is committed and neither handed to
  emit nor in the current slot after its clear. The encoder levels hold the
  highest bit of their input, except in the two cycles after a change.
* Each committed hit's table row equals the harness record.
* Context states, frame order, the commit in flight and the walk state agree.
  The slot phase and hit, the visit count, the frame length, the neighbor
  rows read, the neighbor and return registers and the next hit chosen equal
  the values of the walk-order procedure for the current phase, and the
  number of hits handed to emit equals the slot number. The scrub pipeline
  holds the row and cell of its current step.

The step is solved with bitwuzla. Yices and boolector do not finish it
within 15 minutes. The ``cover`` task checks that the harness can reach the
interesting cases from reset. It adds assumptions that make the environment
act as early as allowed and fix the frame contents: a frame of two hits that
is aborted and scrubbed, a frame of seven hits with a track entered in its
middle (a second side) and a ring of four whose return hit fails its
re-check, and a frame of 16 hits in a line with a collision, taken in the
release cycle of a context-1 frame. One cover statement collects these
events, which are all reached by step 82. Both tasks run at once under
``make formal``, which prints the method of each and fails on any result but
PASS. Each takes about five minutes on one core.

Each property also runs in simulation under ``make test``, as concurrent
assertions of the bound checkers.

.. list-table::
   :header-rows: 1

   * - property
     - hrl_walk_checker
     - hrl_store_checker (hrl_store_walk_checker, bound into hrl_top)
   * - exactly once
     - hit_once, frame_all_hits, release_visited_all, release_pend_empty
     - a_emit_committed_once, a_release_all_emitted, a_pend_is_committed
   * - data of the walked context
     - visit_one_context, access_context, row_read_context
     - a_emit_row, a_commit_context_free
   * - neighbors
     - cluster_neighbors
     -
   * - release at 5n
     - release_after_5n, release_due, zero_frame_passes
     -

The walk order itself is checked in simulation by the walk testbench.

Formal proof of emit
--------------------

Emit is proved in build F at the formal size (``HRL_SMALL``: 16 channels, 8 bins
and 16 hits, so an ID stack ring of 128 entries, a record ring of 64 records, 64
frames in emission and a payload of 12 segments of 32 words). Two harnesses drive
the real ``hrl_emit`` with its ID stack, rings and frame queue. Both keep the
latency of the centroid divider and let it return arbitrary quotients, and both give
every hit a zero position, charge and peak, so record arithmetic is left to the emit
unit testbench.

Both harnesses instantiate one bench, ``formal/hrl_emit_bench.sv``, which holds
``hrl_emit``, the walk side environment ``formal/hrl_emit_walk_env.sv``, the payload
model, the list of beats between issue and the port and the spacing checks of the hit
events. The constants, the ring arithmetic and the frame summary that both need are in
the package ``formal/hrl_emit_formal_pkg.sv``.

The walk side is free within the rules of the unit interface. A frame carries 0 to
16 hits, a hit event comes at least five cycles after the previous one and at least
three cycles after its frame starts, the flags of consecutive hits form legal
clusters (a collision hit is a cluster of its own and the last hit of a frame closes
its cluster), a frame of zero hits starts and ends in one cycle, and any other frame
ends after its last hit. A frame starts only when the rings have room for it as ctl
grants it (2n ID entries, n records, at most EMIT_FRAMES frames), and
``emit_ctl_frame_done`` frees the room with its hit count. m_axis_tready is free in
every cycle. Each harness picks the payload pointer of every hit, so that its watched words
lie in a window of its own. The payload model returns the address of each word as its data,
so every output beat names the payload word it carries.

Frame checks
~~~~~~~~~~~~

The harness ``hrl_emit_formal`` picks one watched frame. Its hit v occupies words
8v to 8v + 7 of a 128-word window of the payload ring at a base that the solver also
picks, and the words of every other frame lie outside the window. The RAM wrapper is
replaced by a model with arbitrary initial contents and arbitrary read data after a
write.

.. list-table::
   :header-rows: 1

   * - task
     - checks
     - method
     - result
   * - prove
     - output beat held while stalled, tlast exactly on the second word of every
       frame record, frame records in the order their frames started, frame_done
       one cycle after the last beat
     - k-induction of depth 3 with 43 harness invariants
     - proven for every reachable state, queue and ring wrap-around included
       (4.3 minutes in the CI run of this revision)
   * - records
     - the checks of prove, and the watched frame's record fields, its CLUSTERS
       count and the hit and segment counts of its frame_done
     - k-induction of depth 3 with 63 harness invariants
     - proven for every reachable state (``make formal-emit-full``, 7.6 minutes on
       this revision)
   * - cover
     - a watched frame of three hits in two clusters, the first with both sides
     - cover of a directed run
     - second side reached in cycle 15 (11 seconds)
   * - cover_frame
     - the same run to the start of the second cluster and to the frame record
     - cover of a directed run
     - reached in cycles 30 and 37 (``make formal-emit-full``, 7.9 minutes on this
       revision)

Order of hits and clusters
~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``hrl_emit_order_formal`` proves the order with watched entries. The
solver picks a frame F by its sequence number, a cluster K by its place in F, and two
hits A and B by their place in K in walk order, A before B. The harness follows these
entries and the cluster that is entered after K, and nothing else. A and B get word
counts of 2 to 8 that the solver picks, and payload windows of exactly that length at
places that the solver also picks. No other hit has a word in either window, but any
hit, B included, can start at the word that follows A's or B's window, as hits do in a
real payload. Emit treats payload addresses as data, so this leaves out no control
behaviour.

No ring content is modelled. The RAM wrapper is replaced by
``formal/hrl_emit_ram_free.sv``, in which every read returns an arbitrary word. The
harness follows the last write of five words: the ID stack slots of K's header, of A
and of B, the record ring slot of K's record and the frame queue slot of F's summary.
A read of one of these returns its last write. The invariants of the proof relate the
pointers and counters of emit (ID stack top and end, header counts, walker state, item
queue, record prefetch, frame queue, output skid buffer) to the positions of the
watched entries. Every reference into emit is made in one block at the top of the
harness.

The words that are not watched are constrained by the following rules. Each rule is
what a check below proves for the watched entry. Because the solver may place the
watched entry on any hit, cluster or frame, each rule holds for every entry once the
checks hold, by induction over time (see Soundness of the rules).

.. list-table::
   :header-rows: 1

   * - rule on words and events that are not watched
     - proved by
   * - a hit read while the walker is in another cluster carries no word of either
       window
     - k_read_a, k_read_b (A's and B's entries are written once with their pointers
       and read unchanged)
   * - a read of another hit of K carries its own last flag and no word of either
       window
     - k_read_a, k_read_b
   * - the header that the walker reads as K's place in F is in K's header slot, and
       the cluster ends of all earlier clusters are queued by then
     - k_exit (the header read after K's is that of the next cluster, one slot past
       K's last hit, with K's cluster end queued), and k_first_entry for the first
       cluster since reset
   * - the walker enters F with the headers of all earlier frames read
     - f_exit
   * - before K's header is read, no cluster end beyond the clusters before K is
       queued
     - the reading checks of the cluster that the walker is in
   * - a record read other than K's has type 0xC and a zero charge
     - k_record_word
   * - the summary at the head of the frame queue has no clusters for a frame between
       F and the frame of the next cluster, at least one for that frame, and none for
       a frame before F when K is the first cluster since reset
     - f_head (F's summary reaches the head intact), k_pop_order (the frame of the
       cluster after K is not popped before the walker has left K)
   * - a frame_done frees no more hits than are held, less the records still queued
       and the hits still to come, and one before F no more than the frames before F
       hold
     - f_done_hits

.. list-table::
   :header-rows: 1

   * - property
     - statement
     - bound SVA in hrl_emit_order_checker
   * - a_once, b_once, a_whole, b_whole
     - every word of A and of B leaves exactly once, in word order, unbroken, inside
       F and after exactly the cluster records of the clusters entered before K
     - hit_once_in_order
   * - a_order, b_order
     - A and B leave in the order reverse(first side) then second side
     - hit_once_in_order
   * - record_after_hit, k_record, k_record_second, k_cluster_sent
     - K's record follows K's last hit and follows A and B, carries K's hit count and
       COLLISION, is followed by its second word, and is counted by
       emit_ctl_cluster_sent with K's COLLISION
     - record_after_cluster, cluster_sent_after_record
   * - f_record, f_record_last, f_closes, f_done_hits
     - F's frame record follows K's record, carries F's sequence number and closes F
       with tlast, and F's frame_done carries F's hit and segment counts
     - frame_in_order, frame_done_hits
   * - payload_read_segment
     - payload reads stay within the 12 segments
     - payload_read_segment

The checks that carry the rules (k_read_place, k_header_word, k_read_a, k_read_b,
k_no_pop, k_pop_order, k_exit, k_first_entry, f_exit, f_head, k_record_word) name emit
internals and have no counterpart in the order checker, which sees the ports of emit
only. Because clusters and frames are each followed by the next, the properties give
the order of any two clusters and any two frames.

Soundness of the rules
^^^^^^^^^^^^^^^^^^^^^^

The rules are assumptions about entries that are not watched, and each is justified
by a check of the same proof on the entry when it is watched. The argument is an
induction over the cycles of a run of the real design, with its real RAMs, from
reset. Assume that every check holds, for every choice of watched entries, in every
cycle before cycle t.

Every rule except the three on frame summaries names an event of cycle t - 1 (a
read issued, a pop or a frame_done). The check on that event (k_read_a, k_read_b,
k_exit, k_first_entry, f_exit, k_record_word, f_done_hits or the reading checks of the
walker) ran in cycle t - 1 for the choice that watches the entry involved, so the
rule holds in cycle t. The read-back assumptions hold because a real RAM returns its
last write. The assumptions that tie header_slot, record_slot and queue_slot to K and
F only choose the free slot constants.

The three summary rules constrain the head of the frame queue in the same cycle in
which f_head checks it, so the order of reasoning inside cycle t matters. f_head of a
choice is active only while F is at the head and has not been popped. In exactly those
cycles all three summary rules of that choice are off, because two of them need F
popped and the third needs a frame other than F at the head. f_head in cycle t
therefore rests on rules of earlier cycles only, and it holds for every choice, in
particular for the choice that watches the frame now at the head. The summary rules
of every other choice in cycle t then only state whether the cluster count of that
frame, as the walk produced it, is zero. Which frames lie between F and the frame of
the next cluster, or before F, follows from the pushes and pops of the frame queue up
to cycle t - 1, which k_pop_order and the frame queue invariants (inv_queue,
inv_f_pushed) check in those cycles. No rule and the check that justifies it depend on
each other within one cycle. This argument is written here and has not been checked
by a tool.

The argument needs every frame to be a possible watched frame. The harness watches
the first frame after reset whose sequence number equals the chosen 16-bit value, and
it counts frames modulo 2^16, so the argument holds up to the cycle in which the
65,537th frame after reset starts. Longer runs, such as the case sequence_wrap, are
checked by the order checker in simulation only. The harness applies reset in its
first cycle only, so a reset during traffic is not covered either.

.. list-table::
   :header-rows: 1

   * - task
     - method
     - result
   * - order prove
     - 1-induction (smtbmc with bitwuzla) with 170 harness invariants and 26 checks
     - proven for every reachable state
   * - order cover
     - cover from any state that meets every check (the checks are assumed and reset
       is left out)
     - every cover reached by step 9
   * - order response_prove
     - 7-induction (smtbmc with bitwuzla) of 27 response invariants and the four response
       assertions, with the invariants and checks of order prove assumed and five rules on
       the words the walker reads (see Bounded response)
     - proven for every reachable state, F's frame record out within 6,874 cycles

``make formal`` runs the order prove and cover tasks one after the other in one lane, the
response task in a second lane and the frame prove and cover tasks in a third, next to the
two walk tasks, so five solver processes run at a time. It prints the method of each
result. A prove task passes only with a k-induction proof and a cover task only with every
cover reached, and the response task passes only if order prove has a proof in the same
run. A bounded pass prints BOUNDED and any other result FAIL, and both fail the target.
In the CI run of this revision ``make formal`` printed PASS for all seven
results, beside the rest of the run on the 8-core machine. The order prove task took
3.1 minutes of wall time, the order cover task 1.7, the response task 6.7, the frame
prove task 4.3, the frame cover task 0.1, the walk prove task 4.9 and the walk cover
task 4.0.

The covers show that the rules and invariants leave room for the watched entries to
pass a ring wrap and a full ring. Each needs the watched entry to be written, or
walked, inside the trace: K's entries running over the end of the ID stack ring, K's
record in the last slot of the record ring, F's summary in the last slot of the frame
queue RAM, A's words running over the end of the payload ring, A walked while the ID
stack and record rings are fully reserved, and F's frame record leaving while
EMIT_FRAMES frames hold back a frame start. They are not reached from reset, because a
ring wrap takes more than 300 cycles from reset at the formal size. The order
checker has the same covers in simulation (stack_wrap_cover, record_wrap_cover,
rings_full_cover, frames_full_cover), which random_mix, flow_ring_wrap and
flow_queue_full reach from reset.

The order checker runs the same checks in simulation in both builds. It builds the
expected stream from the walk events, takes the expected payload words from the
emitter's own payload reads, and compares every output beat. It is bound in every case
of ``make test`` and in the emit unit testbench (``make unit-emit``). There the ID
stack ring, the record ring and the frame queue wrap several times, frames of MAX_HITS
singletons behind a stalled output reserve both rings exactly while the next frame waits,
and six resets, each after a random number of the beats of four walked frames, cut the
emitter off in mid-emission before further frames are walked. With seed 1 both
configurations of the unit testbench pass with no failure of the order checker. Build F at full size sends 8,440 of 8,455 frames (the resets cut off the other
15), 180,249 beats and 15,808 clusters, and build S at the formal size 378 of 391 frames
and 858 clusters. In a run of the same seed with cover counting, stack_wrap_cover,
record_wrap_cover, rings_full_cover and frames_full_cover were reached 2, 3, 2,048 and 3
times in F, and record_wrap_cover, rings_full_cover and frames_full_cover 12, 34 and 4
times in S.

Bounded response
^^^^^^^^^^^^^^^^

Every check above is a safety property, so an emitter that stops sending passes them. The
order harness therefore also proves a bounded response (harness parameter ``RESPONSE``,
task ``response_prove``). Once F's walk has ended (the cycle of its
``walk_emit_frame_end``), and with m_axis_tready high in that cycle and in every cycle
after it, F's frame record leaves within RESPONSE_CYCLES cycles. The harness counts these
cycles in ``response_cycles``, and four immediate assertions (response_a, response_b,
response_k, response_f) check A, B, both beats of K's record and F's frame record once the
count reaches the bound. A, B and K's record leave before F's frame record by the order
checks.

The proof ranks the work left up to F's frame record. The rank (``work``) is the sum of the
terms below, each counted from the end of F's walk until F's frame record has left.

.. list-table::
   :header-rows: 1

   * - term
     - weight
     - lowered by
   * - hit of F or of a frame before it that the walker has not read
     - 9 (HIT_WORDS_MAX + 1)
     - its read, after which its words count as beats
   * - cluster of F or of a frame before it whose header the walker has not read
     - 3
     - the header read, after which the two record beats count
   * - the cluster the walker is reading
     - 2
     - its last hit item, which carries the record beats
   * - frame up to F that the walker has not left
     - 3
     - the frame item, which carries the two frame record beats
   * - beat of an item in the item queue or of the hit read in the cycle before, up to F's
       frame item
     - 1
     - the beat leaving the port, after its issue as a beat in flight
   * - beat between issue and the port, up to F's frame record
     - 1
     - the beat leaving the port
   * - frame summary that a frame after F can still push
     - 1
     - the push, which takes the frame queue RAM from the walker's read

The response invariants show that the rank never rises once F's walk has ended
(inv_r_step), that it is at most WORK_MAX (inv_r_work), and that from SETTLE_CYCLES =
DIV_LATENCY + 6 cycles after the end, by which the headers and cluster records of F and of
every frame before it are written, no more than STALL_MAX = 5 cycles in a row leave it
unchanged (inv_r_stall). Such cycles come from the pipeline latencies of emit (a header
read, the second-side read, the frame queue read, the record fetch, issue to port) and from
ID stack and record writes of later frames, which take the walker's RAM ports. Then
response_cycles + (STALL_MAX + 1) x work, less the cycles of the current run, never exceeds
SETTLE_CYCLES + (STALL_MAX + 1) x WORK_MAX (inv_r_rank), so the rank is zero, and F's frame
record has left, when response_cycles reaches

RESPONSE_CYCLES = SETTLE_CYCLES + (STALL_MAX + 1) x WORK_MAX + STALL_MAX + 1.

The bound follows from the ring room. When F's walk ends, F and the frames before it that
have not left hold at most RECORD_RING_DEPTH hits, each cluster holds at least one hit, and
at most EMIT_FRAMES frames are in emission, so the first four terms are at most 12 x
RECORD_RING_DEPTH + 3 x EMIT_FRAMES. Frames after F start only as frames before F free their
room, and at most EMIT_FRAMES of them can be in emission, which bounds the pushes. The item
queue, the hit in flight from the ID stack and the output pipeline add at most ITEM_DEPTH x
(HIT_WORDS_MAX + 2) + HIT_WORDS_MAX + 6, and WORK_MAX allows 2 x EMIT_FRAMES for the
pushes.

.. list-table::
   :header-rows: 1

   * - size
     - WORK_MAX
     - SETTLE_CYCLES
     - RESPONSE_CYCLES
   * - formal (64 records, 64 frames)
     - 12 x 64 + 5 x 64 + 54 = 1,142
     - 16
     - 6,874
   * - full (4,096 records, 4,096 frames)
     - 12 x 4,096 + 5 x 4,096 + 54 = 69,686
     - 20
     - 418,142

The full-size figure is argued from the same terms and was not run. The rules that the
response block adds, and why they hold, are listed below. Each is a consequence in the real
design of the order checks, which the order prove task proves without these rules, so the
argument does not rest on itself. It is written here and has not been checked by a tool.

.. list-table::
   :header-rows: 1

   * - rule on words the walker reads and on frames before F
     - follows from
   * - every hit read has 2 to 8 words
     - every hit entry is read as written (k_read_a, k_read_b), and the walk side gives
       each hit 2 to 8 words
   * - a header read gives a first side of at least one hit that fits the hits handed over
       and not yet read, less one for each later cluster, and, with a second side, one hit
       fewer unless the walk is still in that cluster. After F's walk has ended the same
       holds for the hits up to F's end
     - each cluster's header is read at its place with its own first length (k_header_word,
       k_first_entry, k_exit), and each of its hits is read once (k_read_place)
   * - a second-side hit read that leaves no such hit closes its cluster
     - the cluster's last hit carries its last flag (k_read_a, k_read_b and the rule on the
       other hits of K)
   * - the summary at the head for a frame before F has at least the clusters the walker
       has entered in it, and no more than reach F's first cluster
     - summaries reach the walker intact (f_head), and each frame is entered with the
       headers of the frames before it read (f_exit)
   * - no frame is done while a cluster or hit of it is unread
     - the walker leaves a cluster after reading it whole (k_exit) and a frame after its last
       cluster (f_exit), before the frame record leaves

The response task assumes every check and invariant of the order prove task, which proves
them, and proves the 27 response invariants and the four response assertions on top of
them (7-induction). Before the rank was written, abc pdr ran for 50 minutes on the response
task of the harness before, with its bound of 1,690 cycles, and found no proof. ``make formal`` fails the response result unless the order prove task
has a proof in the same run.

The order checker runs the same kind of check in simulation as the concurrent assertion
response_in_time, in every case of ``make test`` and in the emit unit testbench, with a
tighter bound. The checker counts the cycles with m_axis_tready high and stamps that count
when each frame's walk ends. Frames end their walk and leave in order, so the oldest frame
that has ended and not yet left owns the item at the head of the expected stream. The
assertion fails when that item has not left after its bound in cycles with tready high since
its frame's walk ended. Cycles with tready low are not counted, so under backpressure it
checks the bound on ready cycles only. Its bound charges each hit of ring room and each
frame the cycles below, and it is argued from the design and not proved.

.. list-table::
   :header-rows: 1

   * - term
     - cycles
     - made of
   * - per hit of ring room (HIT_CYCLES)
     - HIT_WORDS_MAX + 12 = 20
     - 8 payload beats, 2 beats of a cluster record (at most one cluster per hit), 2
       cycles to read the hit on a second side, 2 cycles for the cluster's header read,
       3 cycles lost to writes of later frames, 3 cycles of record prefetch
   * - per frame (FRAME_CYCLES)
     - 6
     - 2 frame record beats, 2 walker cycles to leave and enter a frame, 2 cycles of the
       frame queue read
   * - once
     - DIV_LATENCY + 16
     - the last cluster's record through accumulation, divider, record write and
       prefetch, the beat through issue and the output register, and 7 cycles of margin

The checker's bound is 20 x 64 + 6 x 64 + 10 + 16 = 1,690 cycles at the formal size and
20 x 4,096 + 6 x 4,096 + 14 + 16 = 106,526 cycles at full size. In the emit unit testbench
with seed 1, the longest wait seen was 24,637 of 106,526 ready cycles in F at full size and
327 of 1,690 in S at the formal size. In the F cases dense, flow_ring_wrap, rate_n1024,
rate_random, sequence_wrap and stall_long it was 12,872 (stall_long). These figures come
from a copy of the checker that also prints the longest wait. The testbench stops a run with
no beat and no walk event after 400,000 cycles, longer than the checker's bound at full
size, so a stuck emitter fails response_in_time first.

Deliberate test bugs
^^^^^^^^^^^^^^^^^^^^

Five deliberate test bugs in the emit RTL show that the order proof, the response proof and
the order checker can fail. Each is a change of one or two lines listed in
``formal/emit_order_faults.md``. ``make formal-emit-faults`` applies each to its own copy
of ``rtl/``, runs the order prove task on that copy and runs the emit unit testbench there
in build F with seed 1. A bug that breaks order (E1 to E4) is caught only if the order proof
does not pass and the order checker fails. E5 makes emission stall at the first ID stack
wrap, which no safety check can see, so the response task also runs on it, and it is caught
only if the response proof does not pass and the checker's response_in_time assertion
fails. The testbench runs on past the first failed assertion, because the emit checker
fails first for E1.

.. list-table::
   :header-rows: 1

   * - bug
     - change in hrl_emit_read
     - breaks
     - order proof
     - order checker in the emit unit testbench
   * - E1
     - the first side is read upward (``walker_addr + 1'b1`` in place of
       ``walker_addr - 1'b1``)
     - hit order
     - not proved, induction step fails at inv_k_first_state and k_read_place
     - hit_once_in_order at beat 8: word 0 of the hit starting at 0x000d expected,
       a word of another hit seen
   * - E2
     - the cluster end is marked on the first-side read with two hits left
       (``walker_left == HIT_COUNT_W'(2)``)
     - record after the last hit
     - not proved, induction step fails at inv_walker_pipe
     - hit_once_in_order: word 0 of the hit starting at 0x0022 expected, a cluster
       record beat (0xc0108553...) seen
   * - E3
     - a frame is finished as soon as its summary is at the head, whatever its
       cluster count (``frame_finished = frames_read_valid``)
     - frame order
     - not proved, induction step fails at k_pop_order
     - hit_once_in_order: word 0 of the hit starting at 0x0100 expected, a frame
       record beat (0xf0080001...) seen
   * - E4
     - a hit of at most seven words is popped from the item queue without being sent
       when the next hit of its cluster starts right after it in the same segment
     - adjacent hits
     - not proved, induction step fails at inv_a_issued
     - hit_once_in_order: word 0 of the hit starting at 0x008e expected, beat
       0xf0f060075a5a12ac seen
   * - E5
     - ID stack reads of a hit at slot 0 are never issued (``&& (walker_addr != '0)`` on
       the first side, ``&& (walker_next != '0)`` on the second), so emission stops at
       the first ring wrap that puts a hit there
     - response
     - order proof proved (PASS), because a stall breaks no safety check. Response proof
       not proved, induction step fails at inv_r_stall
     - response_in_time: 106,526 ready cycles after the walk of its frame ended, a hit at
       the head of the expected stream had not left. No other assertion failed

All five are caught, E1 to E4 by the order proof and the checker and E5 by the response
proof and the checker.
E4 is the last fault of the review below, and E5 extends its fifth fault, which stopped
only the second-side reads at slot 0, to the first side. With the earlier windows of
eight words the order prove task passes on E4 (1-induction), and with windows of
exactly the watched hit's length it does not. The proof result of each of E1 to E4 is a failed
induction step at the named assertion, not a trace from reset. A bounded check of the
order harness from reset on E1 reached cycle 12 after 5 minutes with smtbmc and cycle
10 after about a minute with abc bmc3, each cycle taking about twice as long as the one
before, short of the 15 to 20 cycles that these bugs need. The trace from reset
therefore comes from the testbench. On this revision ``make formal-emit-faults`` caught
each of E1 to E5 at the assertions in the table, in 10.0 minutes with nothing else
running.

Review of the order proof
^^^^^^^^^^^^^^^^^^^^^^^^^

The harness had an independent soundness review on the revision before the frame
queue moved to hrl_ram_fifo, with the same harness and the same hrl_emit_read. The same-cycle summary rules were found not to be circular. Every
other rule was classed either as an input or constant constraint, a choice of a free
slot constant, a RAM read-back rule, or a rule on state that rests on the argument
above. Six faults were applied to copies of hrl_emit_read and the order prove task
was run on each.

.. list-table::
   :header-rows: 1

   * - fault
     - order proof
     - emit unit testbench
   * - the two hits of a reversed first side read in swapped order
     - not proved, induction step fails at k_read_place
     - not run
   * - a cluster record sent before the words of the cluster's last hit
     - not proved, induction step fails at inv_clusters and inv_items
     - not run
   * - the hit in slot 0 of the ID stack skipped on the first side after a wrap
     - not proved, induction step fails at inv_k_first_state
     - not run
   * - a hit whose words run from payload segment 11 into segment 0 popped
       without being sent
     - not proved, induction step fails at inv_a_issued
     - not run
   * - ID stack reads stopped at the wrap to slot 0 on the second side, so emit
       hangs
     - proved (PASS)
     - not run
   * - a hit of at most seven words dropped when the next hit of its cluster
       starts right after it in the same segment
     - proved (PASS) with windows of eight words. As E4 with windows of the
       watched hit's length, not proved (induction step fails at inv_a_issued)
     - fails in seeds 1 to 3 (first mismatch at beat 158)

The two faults that the proof missed show two limits of the harness. Both have since been
closed:

- Every check of the order proof is a safety property. A watched hit leaves at most once
  and in order, but nothing requires it to leave, so an emit that stops sending passes.
  The response task now proves that F's frame record, and A, B and K's record before it,
  leave within a bound once F's walk has ended (Bounded response), and it does not pass
  on the stop at the ID stack wrap (E5 of the deliberate test bugs). In simulation the
  order checker's response_in_time assertion checks a tighter bound, and the walk proof
  shows release within 5n cycles on the walk side.
- The harness assumed that no unwatched hit lies within eight words after a watched
  one, so a hit that starts right after a short watched hit, as every hit does in a
  real payload, was outside the proof. The windows of A and B have since been made
  exactly as long as A and B, so a hit can start right after either. The proof passes
  on that harness with no new invariant, and it fails on the dropped hit (E4 of the
  deliberate test bugs).

The faults were caught by internal invariants in the induction step, and no failing
trace from reset was found by the bounded engine, which stalls at about 17 cycles.
A cover from reset in a copy of the harness reached both hits of a reversed first side
at step 22 and the record of such a cluster at step 30.

Other runs
----------

.. list-table::
   :header-rows: 1

   * - target
     - content
   * - ``make coverage``
     - line and branch coverage of the RTL over every case in both builds,
       merged from the coverage data that the runs of ``make test`` write,
       target 90%, exclusions with a reason in ``dv/coverage_waivers.txt``
   * - ``make formal``
     - SymbiYosys proofs on the walk and on emit at the small size
       (``formal/``)
   * - ``make mutants``
     - the 30 deliberate test bugs of ``dv/mutants/table.md``, each applied
       to a copy of the RTL and run against its named case
   * - ``make power``
     - OpenSTA ``report_power`` on the synthesized netlist of each build with
       activity from the power_low and power_full cases
   * - ``make pnr``
     - placement and routing of every unit of both builds at full size, then
       the gate-level test and the timing of ``hrl_top`` over the routed
       units, see Layout
   * - ``make gls``
     - the cases smoke, record_mix and flow_ring_wrap_short in Icarus on the
       full-size netlist of each build, or on hrl_top over the netlists of
       its units or of chosen units and the RTL of the others, see Layout

Layout
------

Both builds are well over 40,000 cells, so they are placed and routed unit
by unit at full size with the stock OpenROAD flow for ASAP7. Each instance of
``hrl_top`` (hrl_loop, hrl_ingest, hrl_emit, hrl_hitbuf in F and hrl_ctl) is
a run of its own, named for its build and unit (F_loop, S_ctl), with the
unit as the top module. Every run of a build reads the same configuration
(``syn/config_f.mk``, ``syn/config_s.mk``, with ``HRL_UNIT`` naming the
unit) and constraints (``syn/constraint_f.sdc``, ``syn/constraint_s.sdc``)
that ``make synth`` uses for the whole block. The unit's ports take their
delays from the budget table ``syn/hrl_budget.tcl`` (Horley-TCE
architecture, Layout partitions).

``make -C syn synth-F_ingest`` and the like run the synthesis step of one
unit and time it at WC with ideal clocks, with the worst port path of every
budget row. ``make -C syn pnr-cells`` synthesizes both builds with every
module kept and prints the standard cells and macros of each module.

The macros of the loop and ingest are placed automatically with a halo of
5 um at the sides and 2 um at the top and bottom (``MACRO_PLACE_HALO = 5 2``).
The 10 um channels between neighboring macros keep standard-cell rows. With
a 2 um halo the macros form solid walls and the clock buffers placed between
them cannot be legalized. The macros of emit (``syn/hrl_emit_macros.tcl``)
and of the hitbuf of F (``syn/hrl_hitbuf_macros.tcl``, without halos) are
placed by hand.

``make pnr`` runs the flow for each unit to the end of the final report:
floorplan with macro placement, placement, clock tree, global and
detailed routing, fill, extraction and the final report. The work folders
are ``build/pnr/<run>``. The units are laid out one after the other, because
detailed routing of the loop takes about 21 GB. Before the flow starts, the
run keeps the checksums of its unit's RTL files, of the SDC, of the budget
table and of the unit's macro placement script where it has one, the config
settings as its unit resolves them, and the commit it was made from.
A report script then reads the flow's logs, its final metrics and
the routed database with its extracted parasitics, and prints one row per run
and corner. It fails a run whose checksummed files or settings have changed
since, or one whose port delays differ from those that the SDC and the budget
table give now.

The final SDC of a run must have exactly one clock, on port ``clk``, at the
period given under Timing. Every other port must have both a maximum and a minimum
delay. A delay line that the script cannot parse is a failure, as is any
timing exception other than the false path from ``rst_n`` in the ctl run.
OpenROAD ``check_setup`` must then find no unconstrained endpoint, no
register without a clock, no port without a delay, no combinational loop and
no generated clock. Its output is kept in ``build/pnr/<run>/check_setup.txt``.

.. list-table::
   :header-rows: 1

   * - column
     - meaning
     - pass
   * - period_ps
     - clock period of the run's final SDC, at which its slacks were timed
     - the period under Timing
   * - routed
     - every net of the final database has wires
     - yes
   * - drc
     - router violations after the last detailed-route iteration
     - 0
   * - setup_ps, hold_ps
     - worst setup and hold slack of data and clock-gate enable pins
     - 0 or more
   * - recov_ps, remov_ps
     - worst recovery and removal slack at the asynchronous reset pins
     - 0 or more
   * - synth
     - standard cells after synthesis
     - below 40,000
   * - cells
     - standard cells of the routed design, including the buffers,
       inverters, tie cells and clock tree added by the flow, without tap,
       end cap and fill cells
     - below 40,000
   * - area_um2, macros
     - total area and macro count from the final report
     - printed
   * - flow_s
     - wall time of the flow for the build
     - printed

The script fails when a log, report or metric it needs is missing or cannot
be parsed, when a check has no path at a corner, and on any failing column.
Every check is reported, and only the timing is left out of a run that has no
final database, SDC or SPEF.
A slack failure names the period as well. The timing summaries of ``make -C
syn synth-<run>`` and of ``sta-top-F`` and ``sta-top-S`` also give the clock
period they were timed at.
A unit's result stands for the release only while the report passes on the
current revision.

``make -C syn sta-top-F`` and ``sta-top-S`` then time the assembled block
from the routed netlist and SPEF of every unit at WC and BC (Horley-TCE
architecture, Port timing). They fail when a unit has no routed netlist, when
a port differs in name or width between ``hrl_top`` and a unit netlist, when
the checksummed files or the settings of a unit differ from those of its
layout run, on any negative slack, when a row that its receiver reads or an
interface of the block has no timed path, and when the reference clocks of two joined units
are further apart than the budget allows. With ``STA_STAGE=unit_synth`` or ``mix`` they also fail for every
unit that is not routed, because those stages are not a sign-off result.

After the report, ``make pnr`` runs ``make gls GLS_STAGE=final`` and
``sta-top-F`` and ``sta-top-S`` with ``STA_STAGE=final``, all on the runs in
``build/pnr``. It fails if the layout of a unit, the report, the gate-level
test or the timing of the assembled block fails, and a failure does not stop
the steps after it.

Timing
~~~~~~

The clock is 2,083 ps (480 MHz) at both corners. WC uses the slow RVT
Liberty files (SS) and BC the fast ones (FF). Every input but the clock is
driven by a BUFx2 cell and every output has a 2 fF load. The block's own
ports have a maximum delay of 30% of the period and a minimum delay of 0.
Ports between units take their delays from the budget table, with a minimum
input delay of -25 ps for the skew between the units' clocks.

The port delays of ``hrl_top`` are taken from the clock at the clock pin of
the reset synchronizer (``-reference_pin``), and those of a unit from the
clock pin of one flop of the unit on its ungated clock, not from the clock
port. The clock tree of
the block has an insertion delay of about 0.7 ns at BC and 1 ns at WC, and
the parent balances its own tree against it. Timed from the clock port
instead, every input fails hold by the insertion delay and the hold buffers
then break input setup. Before the clock tree is built the reference pin has
no latency, so the two forms give the same result.

The clock gates map to ICGx1 cells under synthesis, and those of macro rows
to ICGx4 cells, because the clock tree leaves a macro row's gated clock
unbuffered and an ICGx1 cell drove the macro clock pins past the slew limit.
Their Liberty setup and hold arcs on the enable pin make each gate a clock-gating check end point,
so the gate enables are timed like any other data pin at both corners.

rst_n is asserted asynchronously and released through the two-flop reset
synchronizer in ``hrl_ctl``, so the port has a false path in ``hrl_top`` and
in the ctl run. The synchronizer output drives the reset pins of the design,
and in every other unit run the synchronized reset is an input of the flop
class. Its recovery and removal checks are reported
from the routed design, where the flow has buffered the reset tree.

Each fakeram7 shape has one Liberty file without corners. Both corners read
the same files, so paths into and out of the macros use the same macro
figures (about 0.22 ns clock to output and 0.05 ns setup, the same for
every shape used) at WC and BC. Only the standard cells on these paths
change with the corner.

Gate-level test
~~~~~~~~~~~~~~~

``make gls`` runs the cases ``smoke``, ``record_mix`` and
``flow_ring_wrap_short`` on the full-size netlist of ``make synth`` for each
build (``1_2_yosys.v`` in ``build/syn/<build>``). The synthesis of the build
is run first if its netlist is missing or older than the RTL. A netlist from
another work folder is named for its build with ``GLS_NETLIST_F`` or
``GLS_NETLIST_S``. It is read where it is, without the synthesis step, and
fails if an RTL file is newer. ``GLS_CASES`` replaces the list of cases. The
logs are written to ``build/gls/<stage>/<build>``.

``GLS_STAGE=final`` runs hrl_top with the routed netlist of each unit of the
build (``6_final.v`` of the layout run ``<build>_<unit>``, made by ``make -C
syn pnr-<build>_<unit>``) in place of that unit's RTL. ``GLS_STAGE=unit_synth``
does the same with the synthesized netlist of each run (``1_2_yosys.v``, made
by ``make -C syn pnr-synth-<build>_<unit>``, which stops the flow at the
netlist). hrl_top and hrl_pkg stay RTL. ``GLS_PNR_ROOT`` points at the
``build/pnr`` folder of another work folder, whose netlists are read in
place.

``GLS_NETLIST_UNITS`` names the units that take the netlist of the stage
(``GLS_NETLIST_UNITS="ctl loop"``), and the other units run from their RTL,
so that each unit can be run as soon as its layout is done. By default every
unit of the build takes its netlist. A run with a chosen set writes to a
folder of its own (``build/gls/final_ctl_loop/<build>``). A name that is not
a unit of the build fails the target, and so does a named unit whose netlist
is missing, with the make target that makes it. A layout run keeps the
checksums of its unit's input files, and its netlist fails if one of them
differs from this work folder. Any other netlist fails if an RTL file
of the build is newer. Before compiling, the target prints the revision of
each layout run that it reads.

Icarus cannot compile the RTL of the units, because it has no type
parameters (hrl_emit_fifo) and rejects the package functions that size
hrl_ram_sp. A unit that runs from RTL is therefore elaborated by Yosys
(read_slang with SYNTHESIS defined, then proc and flatten, with no
optimization or mapping) and written out as Verilog. Its RAMs and clock gates
are then the fakeram7 macros and ICG cells of the netlists, and every flop
starts unknown. Note that proc turns the branches of the RTL into
multiplexers, so an unknown select gives an unknown result where an RTL
simulator would take one branch.

Synthesis keeps the port names of a unit, and a packed struct port becomes a
vector of the same name and width. Icarus connects the packed structs of
hrl_top to these vectors by name, but it fails on the BUILD parameter that
hrl_top gives to a netlist module. Each unit that takes BUILD (ingest, loop,
emit and ctl) therefore runs under a hand-written adapter in ``dv/gls``
(``hrl_<unit>_adapter.sv``), from a netlist or from RTL alike.
The adapter has the unit's name, parameters and ports and instantiates the
unit, which the target reads from a copy with the module renamed to
``hrl_<unit>_netlist``. hrl_hitbuf is read from a copy under its own name.
The target fails if Icarus reports a port connected with the wrong width.

The netlist runs in Icarus Verilog with the ASAP7 cell models of the flow
(``*RVT*.v`` and ``empty.v``) and without delays. The memories use the
project's own model of every fakeram7 shape used at full size in
``dv/gls/``, since the platform's models either OR write data into the array
or are empty black boxes. Each model is single-port with registered read
data. Its contents start unknown, its output is unknown after a write and
after a cycle without ce_in, and an unknown enable, write enable or address
makes the whole array unknown. The clock gates (ICGx1 for flops, ICGx4 for
macro rows) use the models of the flow, and so do the tie cells, buffers and
clock tree cells that the layout adds. The flow writes ``6_final.v`` without
its physical-only cells (taps, fillers and decaps), and any that a netlist
still holds take the empty modules of ``empty.v``. Before
compiling, the target fails if a cell type that the netlists instantiate
has no model in these files, and prints the model file of every fakeram7,
ICG and physical cell type.

Every flop and memory word starts unknown and rst_n starts unknown, then is
held low for four cycles. The testbench ``dv/gls/hrl_gls_tb.sv`` drives the
case's input words with random gaps and its APB accesses, and applies random
output backpressure. It checks:

* every output beat against the model bit for bit, so an unknown bit of
  tdata or tlast in a valid beat is a mismatch at that beat,
* every register read against the model under its mask, with pslverr,
* that s_axis_tready, m_axis_tvalid and pready are low while rst_n is low,
* from the first cycle in reset to the end of the run, that s_axis_tready,
  m_axis_tvalid, pready and pslverr are known in every cycle, m_axis_tlast
  and m_axis_tdata in every cycle with m_axis_tvalid high, and prdata in the
  access phase of every read with pready high.

An unknown tvalid, s_axis_tready or pready stops the run at once. Other
unknown bits are listed with their cycle and fail the run at its end.
Inputs change 0.1 ns after the rising edge and outputs are sampled 0.05 ns
before it. The test prints PASS or FAIL, and the make target fails unless the
log holds PASS and no FAIL.

On this revision both builds pass on the full-size netlists of ``make synth``
and over the synthesized netlists of their units, every run with no unknown
output bit. Beats are output beats, cycles count from the start of the run,
and the times are Icarus run times on this machine.

.. list-table::
   :header-rows: 1

   * - netlists
     - macros and clock gates
     - smoke
     - record_mix
     - flow_ring_wrap_short
   * - F, ``1_2_yosys.v`` of ``make synth``
     - 104 macros (56 fakeram7_2048x39, 16 of 128x64, 32 of 256x32),
       68 ICGx4, 2 ICGx1
     - PASS, 61 beats, 2,634 cycles, 20 s
     - PASS, 725 beats, 3,826 cycles, 61 s
     - PASS, 16,910 beats, 27,604 cycles, 575 s
   * - S, ``1_2_yosys.v`` of ``make synth``
     - 60 macros (28 fakeram7_2048x39, 32 of 128x64), 52 ICGx4, 2 ICGx1
     - PASS, 28 beats, 2,612 cycles, 12 s
     - PASS, 152 beats, 3,622 cycles, 31 s
     - PASS, 16,620 beats, 27,208 cycles, 421 s
   * - F, hrl_top over ``1_2_yosys.v`` of F_loop, F_ingest, F_emit,
       F_hitbuf and F_ctl
     - as F above, in loop (32 macros, 32 ICGx4, 2 ICGx1), ingest (24
       macros, 8 ICGx4), emit (16, 8) and hitbuf (32, 20)
     - PASS, 61 beats, 2,634 cycles, 16 s
     - PASS, 725 beats, 3,826 cycles, 37 s
     - PASS, 16,910 beats, 27,604 cycles, 579 s
   * - S, hrl_top over ``1_2_yosys.v`` of S_loop, S_ingest, S_emit and
       S_ctl
     - as S above, in loop (32 macros, 32 ICGx4, 2 ICGx1), ingest (16
       macros, 16 ICGx4) and emit (12, 4)
     - PASS, 28 beats, 2,612 cycles, 12 s
     - PASS, 152 beats, 3,622 cycles, 21 s
     - PASS, 16,620 beats, 27,208 cycles, 413 s

The routed netlists of the ctl units (layouts on 8af5606, whose ctl RTL is
that of this revision but for a comment in the package) and of the ingest of
F (7c889f2, before the collision check moved into the loop) pass the same
three cases with the same beats and cycles, with the other units from RTL.
The runs were F with ctl and ingest routed, F with ctl routed and S with ctl
routed (``GLS_STAGE=final`` with ``GLS_NETLIST_UNITS="ctl ingest"`` or
``"ctl"``). The routed ingest of this revision has not been simulated. The
loop, hitbuf and emit are not routed, so they and the block with every unit
routed (``GLS_STAGE=final`` for every unit) have not been run.

The test was shown to fail on faults forced onto the output ports of the F
netlist of ``make synth`` by a second top module, in throwaway runs of smoke.

.. list-table::
   :header-rows: 1

   * - fault
     - failure
   * - m_axis_tdata bit 5 unknown from reset release
     - mismatch at output beat 0, which reads ``100a17cf080000X0``
   * - m_axis_tlast unknown from reset release
     - mismatch at output beat 0, tlast unknown
   * - pready unknown from the first cycle of reset
     - stops in the first cycle of reset
   * - pslverr unknown from reset release
     - the first register read (ID) fails on pslverr
   * - prdata bit 9 unknown from reset release
     - the first register read (ID) fails on its data, ``48524X46``

On the revision before, six faults put into copies of the layout-size
netlists and of one memory model also failed the test.
