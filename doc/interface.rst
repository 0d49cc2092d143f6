Horley-TCE interface specification
==================================

Horley-TCE receives frames of TPC hits on a 64-bit AXI4-Stream input and
sends every frame out again with its hits grouped by cluster. In build F each
cluster leaves as its hits, word for word, in end-to-end order followed by a
two-word cluster record (the trailer). In build S each cluster leaves as its
cluster record alone, in four 32-bit beats. Every input frame gives exactly one
output frame, which ends with a frame record. Frames leave in arrival order.

This document is the reference for verification. Everything a testbench can
see at the ports and registers is defined here, and the reference model is
written from it alone.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - NUM_CHANNELS
     - 256
     - pads, channel 0 to 255
   * - NUM_BINS
     - 64
     - time bins after the shift, bin 0 to 63
   * - MAX_HITS
     - 1,024
     - accepted hits per frame
   * - MAX_SAMPLES
     - 28
     - samples per hit
   * - COMMIT_QUEUE_DEPTH
     - 2,048
     - complete hits and frame ends held between parse and commit
   * - COMMIT_WALK_CYCLES
     - 6
     - cycles from the last commit write of a frame to its first walk cycle,
       at the earliest
   * - STACK_RING_DEPTH
     - 8,192
     - ID stack ring entries (F)
   * - RECORD_RING_DEPTH
     - 4,096
     - cluster record ring entries
   * - EMIT_FRAMES
     - 4,096
     - frames between the start of their walk and the end of their emission
   * - PAYLOAD_SEGMENTS
     - 12
     - payload segments (F)
   * - SEGMENT_WORDS
     - 2,048
     - words of a payload segment

The formal harness is built with the define ``HRL_SMALL`` and uses 16
channels, 8 bins and 16 hits. Every rule below holds with those sizes in place
of 256, 64 and 1,024.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk
     - in
     - 1
     - single clock for all logic, 480 MHz target
   * - rst_n
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside
   * - s_axis_tdata
     - in
     - 64
     - input word
   * - s_axis_tvalid
     - in
     - 1
     - input word valid
   * - s_axis_tready
     - out
     - 1
     - input word accepted when tvalid and tready are both high
   * - s_axis_tlast
     - in
     - 1
     - last word of an input frame
   * - m_axis_tdata
     - out
     - 64 (F), 32 (S)
     - output beat
   * - m_axis_tvalid
     - out
     - 1
     - output beat valid
   * - m_axis_tready
     - in
     - 1
     - output beat taken when tvalid and tready are both high
   * - m_axis_tlast
     - out
     - 1
     - last beat of an output frame (last beat of the frame record)
   * - psel, penable, pwrite
     - in
     - 1 each
     - APB4 control
   * - paddr
     - in
     - 12
     - APB4 byte address
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 write strobes, one per byte lane
   * - pprot
     - in
     - 3
     - APB4 protection type, ignored
   * - prdata
     - out
     - 32
     - APB4 read data
   * - pready
     - out
     - 1
     - APB4 ready
   * - pslverr
     - out
     - 1
     - APB4 error

The build is chosen by the parameter ``BUILD`` of ``hrl_top``
(``hrl_pkg::BUILD_F`` or ``hrl_pkg::BUILD_S``). The output width follows from
it. The streams carry no tkeep, tstrb, tid, tdest or tuser.

Both streams follow the AXI4-Stream handshake. Once m_axis_tvalid is high it
stays high, with m_axis_tdata and m_axis_tlast held, until the beat is taken.
s_axis_tready never depends on s_axis_tvalid in the same cycle.

Clock and reset
---------------

rst_n is asserted asynchronously. Its release is synchronized by two flops, so
the logic leaves reset on the second rising edge of clk after rst_n rises.
While the logic is in reset, s_axis_tready, m_axis_tvalid and pready are low,
so no port accepts or offers a transfer.

Reset clears every control flop: frame sequencing, the pending registers, the
walk, the emitter, the commit queue, the registers (to their reset values) and
the counters. RAM contents are not reset. After reset the block clears every
cell of both frame contexts (INIT), which takes 2,048 cycles. During INIT
s_axis_tready stays low and the APB registers are accessible, with
STATUS.INIT_BUSY set. In the first cycle after INIT, s_axis_tready can be high
and a word offered then is accepted.

A reset in any state (filling, walking, emitting, scrubbing or INIT) has the
same effect. The output frame in progress is cut off without its frame record
and the frames held inside are lost. The stream partners share the reset, as
AXI4-Stream requires, so the input source restarts at a frame boundary and the
output sink discards the partial frame. The first frame record sent after
reset has FIRST_AFTER_RESET set and frame sequence number 0.

Input stream
------------

An input frame is a sequence of 64-bit words with s_axis_tlast on its last
word. A hit is one header word followed by ceil(count / 4) sample words, so a
hit is two to eight words long. A frame without hits is sent as one null word
with tlast.

Word type
^^^^^^^^^

Bits 63:60 of a word where a header is due give its type.

.. list-table::
   :header-rows: 1

   * - value
     - type
     - action
   * - 0x0
     - null word
     - ignored, bits 59:0 are not checked. With tlast it ends the frame.
   * - 0x1
     - hit header
     - starts a hit
   * - any other
     - reserved
     - loss of step, the frame is aborted with ABORT and FORMAT set

Hit header
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - description
   * - 63:60
     - TYPE
     - 0x1
   * - 59:48
     - RAW_TIME
     - time stamp in sampling clocks
   * - 47:40
     - CHANNEL
     - pad number, 0 to 255
   * - 39:32
     - FE_FLAGS
     - front-end flags, not interpreted, passed through in F
   * - 31:29
     - reserved
     - must be zero
   * - 28:24
     - COUNT
     - number of samples, 1 to 28
   * - 23:0
     - reserved
     - must be zero

The time bin of a hit is RAW_TIME shifted right by CTRL.TBIN_SHIFT.

Sample words
^^^^^^^^^^^^

A sample word carries four unsigned 16-bit samples, sample 4i in bits 15:0,
4i+1 in bits 31:16, 4i+2 in bits 47:32 and 4i+3 in bits 63:48. Sample words
have no type field. The front end sets the unused slots of a hit's last word
to zero. The block forwards them unchanged in F and ignores them in the charge
sum and peak.

The charge of a hit is the sum of its COUNT samples (at most 21 bits) and its
peak is the largest of them.

Format checks and drops
^^^^^^^^^^^^^^^^^^^^^^^

A header is checked in the order of the table. The first matching row
decides.

.. list-table::
   :header-rows: 1

   * - condition
     - action
     - frame record
   * - COUNT is 0 or above 28
     - loss of step. The count is the only source of the hit's length, so the
       frame is aborted
     - ABORT, FORMAT
   * - tlast on the header word
     - the hit is dropped and the frame ends
     - FORMAT, dropped + 1
   * - a reserved header bit is set
     - the hit and its sample words are dropped
     - FORMAT, dropped + 1
   * - CHANNEL of NUM_CHANNELS or more (possible only in the formal size)
     - the same
     - FORMAT, dropped + 1
   * - time bin of NUM_BINS or more after the shift
     - the same
     - FORMAT, dropped + 1
   * - tlast on a sample word before the hit's last word
     - the partial hit is dropped and the frame ends
     - FORMAT, dropped + 1

A hit that passes every check and whose last word arrives is complete.
Complete hits are numbered from 0 in arrival order. The number is the hit's
hit number.

Overflow
^^^^^^^^

The 1,025th complete hit of a frame overflows. With CTRL.OVF_POLICY = 0 (keep,
the reset value) hits 0 to 1,023 are kept, this hit and every later hit header
of the frame are dropped and counted, and parsing goes on to tlast with the
format checks above. With CTRL.OVF_POLICY = 1 (drop) the frame is aborted at
the last word of the 1,025th hit. Both set OVERFLOW in the frame record.

Abort
^^^^^

A frame is aborted on loss of step or on overflow under the drop policy. The
words after the aborting word are discarded up to and including tlast. No hit
of an aborted frame leaves the block. Its output frame is the frame record
alone, with ABORT set, ACCEPTED and CLUSTERS zero, and DROPPED equal to the
number of hit headers (type 0x1) parsed in the frame up to and including the
aborting word. The frame context is scrubbed, which the output does not show.

Counting rule
^^^^^^^^^^^^^

For every frame, the number of hit headers parsed equals ACCEPTED plus
DROPPED. Words discarded after an abort are not parsed. A header word that
carries tlast is parsed. DROPPED stops at 65,535, the top of its field, so
in a frame of more than 65,535 dropped hit headers (a long frame after an
overflow under the keep policy, for example) the rule holds with DROPPED
read as at least 65,535. HITS_DROPPED adds the DROPPED field as sent.

Configuration sampling
^^^^^^^^^^^^^^^^^^^^^^

TBIN_SHIFT and OVF_POLICY are sampled at the first word of each frame and hold
for the whole frame. A register write in mid-frame takes effect from the next
frame on. The value of TBIN_SHIFT used is reported in the frame record.

Clustering
----------

Two hits are neighbors when their channels differ by exactly one and their
time bins differ by at most one. Hits on the same channel are never
neighbors. A component is a maximal set of hits connected through neighbor
pairs, as found by ``scipy.ndimage.label`` with the structuring element that
links channels one apart with bins at most one apart.

Cells and collisions
^^^^^^^^^^^^^^^^^^^^

A cell is the pair (channel, time bin). The first complete hit of a frame in a
cell owns it. Every later hit of the frame in the same cell is a collision
hit. A collision hit takes part in no neighbor relation during the walk and
always leaves as a cluster of its own, with COLLISION set in its record. The
owner of the cell is clustered normally.

Walk order
^^^^^^^^^^

The order of hits and clusters at the output is fixed by the following
procedure, applied to the accepted (kept) hits of a frame. ``pending`` starts
as the set of all accepted hits. ``owner(c, b)`` is the hit owning cell
(c, b), if any. The neighbor order of a hit at (c, b) is (c+1, b),
(c+1, b-1), (c+1, b+1), (c-1, b), (c-1, b-1), (c-1, b+1). Cells outside
channels 0 to 255 and bins 0 to 63 are skipped, never wrapped.

.. code-block:: text

   next(h) = the first cell in the neighbor order of h whose owner is pending

   while pending is not empty:
       e = the highest hit number in pending          # entry
       remove e from pending
       if e is a collision hit:
           emit cluster [e]
           continue
       r = the second cell in the neighbor order of e whose owner is pending,
           evaluated right after e is removed                 # return hit
       first = [e]
       h = e
       while next(h) exists:
           h = owner(next(h)); remove h from pending; append h to first
       second = []
       if r exists and r's owner is still pending:
           h = owner(r); remove h from pending; second = [h]
           while next(h) exists:
               h = owner(next(h)); remove h from pending; append h to second
       emit cluster reverse(first) + second

``next(h)`` is evaluated after every earlier hit, h included, has been removed
from pending. A collision hit is never the owner of a cell, so it is reached
only as an entry. Hits that a chain passes over stay pending and start later
clusters. An unbranched component therefore leaves as exactly one cluster, and
consecutive hits of a cluster are always neighbors.

Clusters are emitted in the order in which their entries are taken. The
emission order of a cluster's hits is ``reverse(first) + second``, so the
cluster runs from one end to the other.

Output stream
-------------

Build F
^^^^^^^

For every cluster in walk order, each of its hits is sent as all of its input
words, header first, exactly as received. The cluster record follows as two
words, word 0 first. After the last cluster the frame record follows as two
words with tlast on word 1. A frame without clusters sends the frame record
alone. One output frame therefore has W + 2C + 2 beats, W being the words of
its accepted hits and C its cluster count.

Build S
^^^^^^^

Every cluster record is sent as four 32-bit beats: word 0 bits 63:32, word 0
bits 31:0, word 1 bits 63:32, word 1 bits 31:0. The frame record follows in
the same way with tlast on its fourth beat. One output frame has 4C + 4 beats.

Cluster record
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - description
   * - 0
     - 63:60
     - TYPE
     - 0xC
   * - 0
     - 59
     - COLLISION
     - the cluster is a collision hit
   * - 0
     - 58
     - FRAME_EDGE
     - a hit of the cluster lies in bin 0 or bin 63
   * - 0
     - 57:56
     - reserved
     - zero
   * - 0
     - 55:48
     - CHANNEL_MIN
     - lowest channel of the cluster
   * - 0
     - 47:40
     - CHANNEL_MAX
     - highest channel
   * - 0
     - 39:34
     - BIN_MIN
     - lowest time bin
   * - 0
     - 33:28
     - BIN_MAX
     - highest time bin
   * - 0
     - 27
     - reserved
     - zero
   * - 0
     - 26:16
     - HIT_COUNT
     - hits in the cluster, 1 to 1,024
   * - 0
     - 15:0
     - PEAK
     - largest hit peak
   * - 1
     - 63:32
     - CHARGE
     - sum of the hit charges Q = sum(q)
   * - 1
     - 31:16
     - CHANNEL_CENTROID
     - floor(64 * sum(q * c) / Q), in 1/64 channel
   * - 1
     - 15:0
     - BIN_CENTROID
     - floor(64 * sum(q * b) / Q), in 1/64 bin

Sums run over the hits of the cluster, with q the hit charge, c its channel
and b its time bin. When Q is zero, CHANNEL_CENTROID is
32 * (CHANNEL_MIN + CHANNEL_MAX) and BIN_CENTROID is 32 * (BIN_MIN + BIN_MAX).

Frame record
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - description
   * - 0
     - 63:60
     - TYPE
     - 0xF
   * - 0
     - 59
     - OVERFLOW
     - the frame had a 1,025th complete hit
   * - 0
     - 58
     - ABORT
     - the frame was aborted
   * - 0
     - 57
     - FORMAT
     - the frame had a format error of any row of the format table or a
       reserved word type where a header was due
   * - 0
     - 56
     - FIRST_AFTER_RESET
     - first frame record sent after reset
   * - 0
     - 55:52
     - reserved
     - zero
   * - 0
     - 51:48
     - TBIN_SHIFT
     - shift used for the frame
   * - 0
     - 47:32
     - SEQUENCE
     - input frame number since reset, modulo 65,536
   * - 0
     - 31:16
     - ACCEPTED
     - hits sent in this frame
   * - 0
     - 15:0
     - DROPPED
     - hit headers parsed and not sent, at most 65,535
   * - 1
     - 63:48
     - CLUSTERS
     - cluster records sent in this frame
   * - 1
     - 47:0
     - reserved
     - zero

Every input frame, null and aborted ones included, takes one sequence number.

Registers
---------

The APB4 slave has no wait states. PREADY is high in every access phase once
the logic is out of reset, and low while it is in reset. A read returns the
register as it is in the access phase, the cycle that completes the transfer.
Bits 1:0 of paddr and the whole of pprot are ignored. An access to an address
not in the table completes with PSLVERR high, reads zero and changes nothing.
A write updates only the byte lanes whose pstrb bit is set. Writes to
read-only registers are ignored without an error. Counters are 32 bits, wrap
around and are cleared only by reset.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 0x4852_4C46 (F), 0x4852_4C53 (S)
     - block identifier, bits 7:0 give the build
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - major version in bits 31:16, minor in bits 15:0
   * - 0x008
     - CTRL
     - RW
     - 0
     - bits 3:0 TBIN_SHIFT, bit 8 OVF_POLICY (0 keep, 1 drop), other bits
       read zero
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - engine state, bits below. INIT_BUSY is set from reset until INIT ends
   * - 0x010
     - FRAMES_IN
     - RO
     - 0
     - input frames whose tlast was accepted
   * - 0x014
     - FRAMES_OUT
     - RO
     - 0
     - output frames whose last beat was taken
   * - 0x018
     - HITS_ACCEPTED
     - RO
     - 0
     - sum of ACCEPTED over frames whose fill has ended
   * - 0x01C
     - HITS_DROPPED
     - RO
     - 0
     - sum of DROPPED over frames whose fill has ended
   * - 0x020
     - COLLISIONS
     - RO
     - 0
     - cluster records with COLLISION sent
   * - 0x024
     - CLUSTERS
     - RO
     - 0
     - cluster records sent
   * - 0x028
     - OVERFLOWS
     - RO
     - 0
     - frames with OVERFLOW whose fill has ended
   * - 0x02C
     - ABORTS
     - RO
     - 0
     - frames with ABORT whose fill has ended
   * - 0x030
     - DRAIN_LAST
     - RO
     - 0
     - drain of the last walk that ended, in cycles
   * - 0x034
     - DRAIN_MAX
     - RW
     - 0
     - largest drain since reset or since the last write. Any write clears
       the whole register, whatever pstrb

STATUS bits:

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - description
   * - 0
     - INIT_BUSY
     - cell clearing after reset in progress, set on the first cycle after
       reset
   * - 1, 2
     - CTX_BUSY
     - frame context 0, 1 holds a frame (from the start of its fill to the
       end of its walk, see Counter and status timing)
   * - 3
     - EMIT_BUSY
     - a frame is between the start of its walk and the end of its output
       frame (see Busy bits)
   * - 4
     - reserved
     - reads zero
   * - 5
     - PAYLOAD_BUSY
     - F: a frame that stored payload words has not finished its output
       (see Busy bits). Zero in S
   * - 6, 7
     - reserved
     - read zero
   * - 8
     - WALK_ACTIVE
     - a walk slot is in progress. A frame without hits takes no slot
   * - 9
     - SCRUB_ACTIVE
     - a frame context is being scrubbed
   * - 31 to 10
     - reserved
     - read zero

Busy bits
^^^^^^^^^

EMIT_BUSY and PAYLOAD_BUSY are defined by the cycles of events at the stream
ports. A STATUS read returns the bits of the cycle of its access phase, so a
read whose access phase is cycle t shows the value given here for t. For input
frame k and its output frame k:

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - H(k)
     - the first hit header of frame k that passes rows 1 to 5 of the format
       table is accepted. This is the first word of the frame written to the
       payload, and a hit later cut short by tlast counts. A frame without
       such a header has no H(k)
   * - T(k)
     - the word of frame k with s_axis_tlast is accepted
   * - F(k)
     - m_axis_tvalid is high for the first time with a beat of output frame k
   * - L(k)
     - the beat of output frame k with m_axis_tlast is taken

PAYLOAD_BUSY is 1 in cycle t exactly when H(k) + 2 <= t <= L(k) + 1 for some
frame k that has an H(k). It rises two cycles after the first stored word of a
frame is accepted and falls two cycles after the last beat of the last frame
with stored words is taken, whether or not the segment that holds those words
is still taken. In S it is always 0.

EMIT_BUSY is 1 from the cycle after the walk of a frame starts up to and
including cycle L(k) + 1 of that frame. The walk start is not visible at the
ports. It comes 11 cycles after T(k) at the earliest and always before F(k),
and it comes later when the frame waits for the walk, its frame context, its
scrub or room in the emission rings. EMIT_BUSY is therefore given by two
rules, and in a cycle that neither rule covers it can read 0 or 1:

* EMIT_BUSY is 1 in cycle t when F(k) <= t <= L(k) + 1 for some frame k.
* EMIT_BUSY is 0 in cycle t when every frame k has either t < T(k) + 12 or
  t >= L(k) + 2. A frame whose tlast has not been accepted meets the first
  condition.

An aborted frame, whether from loss of step or from overflow under the drop
policy, is walked as a frame without hits once its context is scrubbed and
sends its frame record, so both rules hold for it unchanged. A frame that
stored words before its aborting word has an H(k) like any other. Headers
after the 1,024th complete hit of a frame are never stored, so they do not
affect PAYLOAD_BUSY under either overflow policy.

Both bits are cleared when rst_n is asserted and read 0 in the first cycle
out of reset. Frames cut off by the reset are lost, so the rules apply only
to frames whose first word is accepted after the reset.

Counter and status timing
^^^^^^^^^^^^^^^^^^^^^^^^^

The counters, DRAIN_LAST, DRAIN_MAX and the STATUS bits CTX_BUSY, WALK_ACTIVE
and SCRUB_ACTIVE are defined by the same port events as the busy bits, and a
read returns the value of the cycle of its access phase. Three more terms are
used:

.. list-table::
   :header-rows: 1

   * - term
     - meaning
   * - A(k)
     - cycle in which the first word of input frame k is accepted
   * - C
     - cycle in which the last beat of a cluster record is taken (word 1 in
       F, beat 4 in S)
   * - n(k)
     - ACCEPTED of frame k, zero for an aborted frame

A counter that follows an output or input event changes a fixed number of
cycles after it. The others follow the end of the fill or of the walk of
frame k, which the ports do not show, so each is given a window. A read in a
cycle before the window returns the value without frame k, and a read from the
last cycle of the window on returns the value with frame k.

.. list-table::
   :header-rows: 1

   * - register
     - port event
     - first read with the new value
   * - FRAMES_IN
     - T(k)
     - T(k) + 2
   * - FRAMES_OUT
     - L(k)
     - L(k) + 2
   * - CLUSTERS
     - C
     - C + 2
   * - COLLISIONS
     - C of a record with COLLISION set
     - C + 2
   * - HITS_ACCEPTED, HITS_DROPPED, OVERFLOWS, ABORTS
     - end of the fill of frame k
     - window T(k) + 7 to F(k)
   * - DRAIN_LAST, DRAIN_MAX
     - end of the walk of frame k
     - window T(k) + 5n(k) + 12 to L(k)

A read in cycle T(k) + 1, L(k) + 1 or C + 1 still returns the old value of
the first four rows. HITS_ACCEPTED, HITS_DROPPED, OVERFLOWS and ABORTS take
the values of frame k in the same cycle, and fills end in frame order. In
cycle t each of the four therefore holds its sum over frames 0 to j, for a j
that is at least every k with F(k) <= t and less than every k with
t < T(k) + 7. Frame k adds its ACCEPTED and DROPPED fields to HITS_ACCEPTED
and HITS_DROPPED, one to OVERFLOWS when its frame record has OVERFLOW set and
one to ABORTS when it has ABORT set.

DRAIN_LAST and DRAIN_MAX change in the same cycle, in frame order, with the
drain of frame k, 5n(k) + 1. A DRAIN_MAX write whose access phase is cycle w
clears the drains that DRAIN_LAST shows in cycle w or earlier and keeps the
drains that it shows from cycle w + 1 on. In cycle t, DRAIN_MAX is therefore
the largest drain that DRAIN_LAST took after the access phase of the last
write before t, or 0 when there is none. Reads and DRAIN_MAX writes change the
timing of no other event, so a DRAIN_LAST read in cycle w of one run tells
which case a DRAIN_MAX write in cycle w of an otherwise identical run meets.

CTX_BUSY, WALK_ACTIVE and SCRUB_ACTIVE can read 1 only inside the windows
below and read 0 in every other cycle. Inside a window they can read 0 or 1,
because the fill, scrub and walk of a frame can run any number of cycles ahead
of its output frame, and the fill can wait any number of cycles for its frame
context.

.. list-table::
   :header-rows: 1

   * - bit
     - may read 1 in cycle t only when, for some frame k
   * - CTX_BUSY of context k mod 2
     - A(k) + 7 <= t < L(k)
   * - WALK_ACTIVE
     - n(k) > 0 and T(k) + 11 <= t < L(k)
   * - SCRUB_ACTIVE
     - frame k is aborted after at least one complete hit and
       T(k) + 8 <= t < F(k)

Frame 0 after reset uses context 0. A bound taken from an event that has not
happened yet lies in the future, so a window that starts from T(k) has not
begun before T(k), and one that ends at F(k) or L(k) stays open until then.

An aborted frame counts in FRAMES_IN and FRAMES_OUT like any other frame and
sends no cluster record, so CLUSTERS and COLLISIONS keep their values. At the
end of its fill it adds zero to HITS_ACCEPTED, its DROPPED to HITS_DROPPED,
one to ABORTS and, when OVERFLOW is set (an overflow under the drop policy, or
a loss of step after an overflow under the keep policy), one to OVERFLOWS. It
holds its frame context like any frame. It is scrubbed only when a complete
hit came before the aborting word, because otherwise its context holds no
cell to clear. Either way it is walked as a frame without hits, so DRAIN_LAST
takes 1 and WALK_ACTIVE is not set for it. A frame that overflows under the keep
policy is not aborted and follows the rules with n(k) = 1,024. The overflow
policy of a frame is the one sampled at A(k) (see Configuration sampling).

Every counter, DRAIN_LAST, DRAIN_MAX and the three bits are cleared when rst_n
is asserted and read 0 from the first cycle out of reset up to the first
window, since no word is accepted during INIT. As for the busy bits, the rules
apply only to frames whose first word is accepted after the reset.

Frame flow and throughput
-------------------------

Frame k uses frame context k mod 2. In F the words of its hits are stored in
the payload, a ring of PAYLOAD_SEGMENTS segments of SEGMENT_WORDS words that
consecutive frames share. Stored words take consecutive places in ring order,
and a frame's first stored word follows the previous frame's last one, so a
segment can hold words of several frames. A segment is taken when its first
word is written and is open for the following words until its last word is
written. It is freed when the emission of the frame that wrote its last word
ends. The words of the oldest taken segment that have already been sent are
reused only once the frame that fills it has been sent, so the
input can be held back with up to SEGMENT_WORDS - 1 payload words unused.
A word can be accepted as soon as the payload and the commit queue have
room for it. The commit queue holds COMMIT_QUEUE_DEPTH entries, one per
complete hit and one per frame end, so a whole frame can wait in it while its
frame context is still being walked.
The hits of frame k are committed to its frame context one hit every two
cycles. The commits start at the earliest in the cycle after the release
cycle of the walk of frame k-2 and three cycles after the frame end of frame
k-1 left the commit queue.

The walk of frame k starts once its last hit has been written, at the
earliest COMMIT_WALK_CYCLES cycles after the cycle of that write (after the
scrub, if the frame was aborted), once the walk of frame k-1 has ended and
once the emission rings have room for the frame. A frame of n hits reserves
2n entries of the ID stack ring (F) and n entries of the cluster record ring
from the start of its walk to the end of its emission. It uses one ID stack
entry per hit and one per cluster and one record per cluster, and the next
frame's entries follow directly after them. At most EMIT_FRAMES frames are
between the start of their walk and the end of their emission. The emission
of frame k starts once its walk has started and the emission of frame k-1 has
ended.

The walk spends exactly five cycles on every accepted hit, whatever the
cluster topology. When the next frame is ready, its first walk slot follows
the last slot of the previous frame with no gap.

Drain
^^^^^

The drain of a frame is the number of cycles from the first cycle of its first
walk slot to the cycle in which its frame context is released, both
included. It is 5n + 1 for a frame of n accepted hits (1 for a frame with
none) and is reported in DRAIN_LAST and DRAIN_MAX. The release cycle of one
frame is the first cycle of the next frame's first walk slot when that frame
is ready.

Sustained rates
^^^^^^^^^^^^^^^

With the output always ready, the input is held back by three limits only:

1. The output. A frame sends W + 2C + 2 beats of 64 bits in F and 4C + 4
   beats of 32 bits in S, at one beat per cycle, W being the words of its
   accepted hits and C its cluster count.
2. The walk, at five cycles per hit with no gap between frames.
3. The two frame contexts. The commits of frame k+2 start in the cycle after
   the release cycle of the walk of frame k, take two cycles per hit, and its
   walk starts at the earliest COMMIT_WALK_CYCLES cycles after its last
   commit write. The commit stage takes one frame at a time. A frame's
   commits start at the earliest three cycles after the previous frame's end
   left the commit queue, and a frame without hits takes one cycle, in which
   its frame end leaves.

No other latency costs rate, because the commit queue, the emission rings and
the payload segments overlap the work of consecutive frames. This holds while
the frames accepted and not yet sent fit the commit queue and EMIT_FRAMES. A
longer run of frames behind the output of one frame, such as thousands of
frames of one null word, is held back by these two as well. For equal frames of
n hits (n of 4 or more) in W words with B output beats each, the sustained
input is therefore min(1, W / 5n, W / B) words per cycle. A frame of 15-sample
hits has W = 5n, so in S the walk keeps pace with a source that never pauses.

For a sequence of frames of any sizes the bound is the rate of the ideal
schedule below, in which the input is never held back and every limit above
is met with equality. For frame k with n(k) hits, W(k) words and B(k) beats,
with every term of a frame before the first taken as zero:

.. list-table::
   :header-rows: 1

   * - cycle
     - ideal value
   * - last word of frame k accepted, a(k)
     - a(k-1) plus the input words of frame k
   * - last commit write of frame k, c(k), or for a frame without hits the
       cycle in which its frame end leaves the commit queue
     - max(a(k) + 2, r(k-2) + m(k), c(k-1) + m(k) + 2), with
       m(k) = max(1, 2n(k))
   * - first walk cycle of frame k, s(k)
     - max(c(k) + COMMIT_WALK_CYCLES, r(k-1))
   * - release of frame k, r(k)
     - s(k) + 5n(k)
   * - last output beat of frame k, o(k)
     - max(max(o(k-1), s(k)) + B(k), r(k))

The last beat is not sent before r(k), because the frame record follows the
last cluster, which is known only when the walk ends. The bound over frames
j+1 to m is the sum of their W(k) divided by the largest of a(m) - a(j),
r(m) - r(j) and o(m) - o(j). The measured rate over
the same frames is their words divided by the cycles between the last output
beat of frame j and that of frame m, which is the rate at which the input is
taken once the buffers in front of the output are full. The testbench also
reports the words accepted per cycle between the last input words of frames
j and m, which differs from the output-side rate only by the frames held
inside the block at the two ends of the window.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two or three hits of a frame in one cell
     - the first complete hit owns the cell, the others are collision hits
       and leave as singletons with COLLISION set
   * - hits committed on one cell bank in consecutive commit slots (two
       cycles apart)
     - each commit reads the cell and writes it in the next cycle, so the
       later hit sees the earlier write and no write is ever in flight at a
       read
   * - walk writes and emitter reads on one RAM of an emission ring
     - the write goes first and the emitter's read waits a cycle. The output
       order is unchanged
   * - output stalled with the payload, both frame contexts, the emission
       rings and the commit queue full
     - s_axis_tready falls when the commit queue lacks room for the next two
       words, up to four entries before it is full (the ready flop of
       ingest, described below), or in F when no payload segment is free and
       the open segment has no room for the next word. tready is a flop and
       cannot see that word, so every word is held then, null words
       included. No word is lost and every frame leaves complete and in
       order when the output resumes
   * - parse write and emitter read on one payload RAM in one cycle (F)
     - the read is served in its cycle and the write waits in hitbuf for a
       cycle or two. No word is lost or reordered, and the ports do not show
       it
   * - register write in mid-frame
     - takes effect from the next frame's first word
   * - CTRL write whose access phase is the cycle in which a frame's first
       word is accepted
     - the frame takes the value from before the write, and the write takes
       effect from the next frame
   * - DRAIN_MAX write in the cycle in which a drain ends, the last cycle
       before DRAIN_LAST shows it
     - the register is cleared and takes that drain's count in the same
       cycle as DRAIN_LAST, so the drain is kept
   * - APB access during INIT
     - completes normally
   * - reset in any state
     - see Clock and reset

Unit interfaces
---------------

The units of the RTL (Horley-TCE architecture, section Units) are connected
by the signals below. Shared types and sizes are in ``hrl_pkg``. Signal
names follow source_destination_meaning with a stage suffix ``_sN`` naming
the pipeline stage of the producing unit in which the value is valid. Unit
ports carry the names used below, and the stage suffix is added inside the
units. Status and data signals between units are driven by flops of the
producer. RAM requests may be decoded from the requester's flops in the cycle
they are presented. Every request is a single-cycle pulse, and
read data from a RAM is valid in the cycle after the request and held until
the next read. A RAM's clock-gate enable must be a flop or logic of flops
that does not depend on any RAM's read data in the same cycle, and it must be
high in every cycle in which the RAM's en is high.

RAM wrapper
^^^^^^^^^^^

Every RAM is an instance of the single-port wrapper ``hrl_ram_sp #(DEPTH,
WIDTH, GATE_BY_ADDR)``.

.. list-table::
   :header-rows: 1

   * - port
     - type
     - description
   * - clk
     - logic
     - free-running clock
   * - rst_n
     - logic
     - active-low asynchronous reset of the read tracking flop
   * - gate_en
     - logic
     - opens the row clock gates in this cycle
   * - en
     - logic
     - access in this cycle
   * - we
     - logic
     - the access is a write
   * - addr
     - [$clog2(DEPTH)-1:0]
     - word address
   * - wdata
     - [WIDTH-1:0]
     - write data
   * - rdata
     - [WIDTH-1:0]
     - read data

A read (en high, we low) presents the word on rdata in the next cycle and
holds it until the next read. A write (en and we high) stores wdata and leaves
rdata undefined until the next read. Reset does not change the contents, and
rdata is undefined from reset to the first read. In simulation the contents
start random, and rdata is scrambled after every write.

An array is built from flops or from macros of one fakeram7 shape, in rows
of the shape's depth and as many columns as the width needs. The shape
follows from DEPTH and WIDTH by the rule in Horley-TCE architecture, section
RAMs. Each row is clocked through its own
``hrl_clkgate``, enabled by gate_en, and with GATE_BY_ADDR = 1 only when addr
also selects the row. en alone enables the macro access, so a row can see a
clock edge without an access but never an access without an edge. The read
tracking flop (set in the cycle after a read), the row select of the last
read and the read data hold flops run on the free-running clock. The hold
flops take the macro output in the cycle after a read, so rdata never depends
on a macro that is not clocked. Nothing in the wrapper needs a clock edge in
reset, and a row gate is open in reset only while its gate_en is high. The
simulation model places the same gates in front of its arrays.

ingest to ctl
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - ctl_ingest_enable
     - logic
     - INIT has finished, parsing may run
   * - ctl_ingest_cfg
     - ctrl_cfg_t
     - live CTRL fields, sampled by ingest at each frame's first word
   * - ctl_ingest_payload_free, ctl_ingest_payload_segments
     - pulse, [FRAME_SEGMENTS_W-1:0]
     - F: the emission of a frame has ended and the payload segments it
       filled (0 to FRAME_SEGMENTS_MAX) are free again. One pulse per frame,
       in frame order. Low in S
   * - ingest_ctl_payload_busy
     - logic
     - F: a frame that stored payload words has not finished its output
       (STATUS.PAYLOAD_BUSY). A flop, high from the cycle of a frame's first
       payload word write up to and including the cycle of the free pulse of
       the last frame that stored words. Low in S
   * - ingest_ctl_frame_in
     - pulse
     - a word with tlast was accepted (FRAMES_IN)
   * - ingest_ctl_fill_req
     - level
     - a flop, high in the cycle after one in which the head of the commit
       queue is the first entry of a frame without a context
   * - ctl_ingest_fill_grant
     - pulse
     - the frame context of that frame is now allocated to it. Commits start
       in this cycle
   * - ingest_ctl_fill_done
     - pulse
     - the frame-end token has left the commit queue and every commit of the
       frame is written
   * - ingest_ctl_fill_summary
     - fill_summary_t
     - valid with fill_done: committed hits, dropped count, flags, shift and
       (F) payload_segments, the number of segments the frame filled (0 to
       FRAME_SEGMENTS_MAX). dropped is the frame
       record's DROPPED, so for an aborted frame it counts every hit header
       parsed up to the aborting word

ingest_ctl_fill_done is high in the cycle after the frame-end token leaves
the commit queue. The token needs no cell access and leaves at the earliest
in the cycle of the frame's last commit write, so fill_done follows that
write by at least one cycle. It follows it by exactly one cycle when the
token is at the head of the queue in the cycle of that write. For a frame
without commits, fill_done comes at the earliest one cycle after the grant.
The commit queue is empty after reset and no word is accepted during INIT,
so commits never start before INIT has finished.

ingest to store, pend and hitbuf (commit)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Parse pushes complete hits and frame ends into the commit queue, at most
one entry per cycle, and the commit stage takes them in order. A hit entry
(commit_hit_t in a commit_entry_t) holds the channel, bin, charge and peak
and, in F, the payload pointer. A frame-end entry holds the fill summary. A
word that ends both a hit and its frame gives the hit first and the frame end
in the next cycle.

s_axis_tready is ctl_ingest_enable and a ready flop, which is reset low. The
flop is set for the next cycle when two conditions hold. First, the queue
has room for its entries, the entries still in parse and two entries each
for the word accepted in this cycle and for the next word, ignoring a pop in
this cycle. Second, in F, when one of these two words can take a payload
segment, a segment is free after the take and free of this cycle. A stored
word takes a segment when no segment is open, so the word accepted in this
cycle can take one when none is open, and the next word when none is open or
the word accepted in this cycle fills the open one. At most one of the two
takes a segment. The flop cannot see the next word, so a null word is held
like any other.

In F, parse writes every word of a kept hit into the payload at consecutive
addresses in ring order. The offset counts up, and offset 2,047 of a segment
is followed by offset 0 of the next segment. A frame's first word follows the
previous frame's last word. Words of a hit later cut short by tlast keep
their addresses. The write of a segment's first word (offset 0) takes a
segment from the free count, which is PAYLOAD_SEGMENTS after reset. The
frame that writes a segment's last word fills it, and its fill summary counts
the segments it filled. A frame stores at most 8,192 words, so it fills at
most FRAME_SEGMENTS_MAX = 4 segments.

A commit reads the hit's cell in one cycle and, in the next, writes the cell
(unless taken), writes the hit table row and pointer table row and sets the
pend bit. The next commit's read follows in the cycle after that. The hit
number is the count of the frame's earlier commits. The commit stage offers
the cell write in every write cycle, and the store drops it, with no bank
access, where the read of the cycle before found the cell taken. The store
sets the collision bit of the hit table row from the same read, so the bank
read data stays inside hrl_loop.

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - ingest_store_cell_en, ingest_store_cell_we
     - logic
     - one cell bank access. A write is offered in the cycle after each read,
       at the same cell
   * - ingest_store_cell_ctx
     - logic
     - frame context
   * - ingest_store_cell_bank
     - [BANK_W-1:0]
     - bank {channel[0], bin[1:0]}
   * - ingest_store_cell_addr
     - [CELL_ADDR_W-1:0]
     - address {channel[7:1], bin[5:2]}
   * - ingest_store_cell_wdata
     - cell_t
     - valid and hit number
   * - ingest_store_bank_gate
     - bank_gate_t
     - clock gate enable per context and bank, for the cell read of the head
       entry and for the cell write of the write stage, also when the
       collision check drops that write. Decoded from flops only
   * - ingest_store_row_en, ingest_store_row_ctx, ingest_store_row_addr,
       ingest_store_row_wdata
     - logic, logic, [HIT_W-1:0], commit_hit_t
     - hit table write, in the cycle of the cell write. The store adds the
       collision bit
   * - ingest_hitbuf_ptr_en, ingest_hitbuf_ptr_ctx, ingest_hitbuf_ptr_addr,
       ingest_hitbuf_ptr_wdata
     - logic, logic, [HIT_W-1:0], payload_ptr_t
     - pointer table write (F)
   * - ingest_hitbuf_word_en, ingest_hitbuf_word_addr,
       ingest_hitbuf_word_wdata
     - logic, payload_addr_t, [63:0]
     - payload word write (F) at {segment, offset}, at most one per cycle and
       each at the address after the previous one. hitbuf takes every write
       and maps the address to its RAM banks
   * - ingest_pend_set_en, ingest_pend_set_hit
     - [NUM_CTX-1:0], [HIT_W-1:0]
     - set one pend bit
   * - store_cell_rdata
     - cell_t [NUM_CTX][NUM_BANKS]
     - registered bank outputs, read by the walk and by the store's own
       collision check

walk, pend, store and hitbuf
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - walk_store_cell_ctx
     - logic
     - frame context of the walk's bank accesses
   * - walk_store_cell_en, walk_store_cell_we
     - [NUM_BANKS-1:0] each
     - per bank access. Every walk write is a clear to zero
   * - walk_store_cell_addr
     - [CELL_ADDR_W-1:0] [NUM_BANKS]
     - per bank address
   * - walk_store_row_en, walk_store_row_ctx, walk_store_row_addr
     - logic, logic, [HIT_W-1:0]
     - hit table read. The same request reads the pointer table in F
   * - walk_store_row_sel
     - [NUM_CTX-1:0]
     - the walk may read the context's tables in this cycle. It steers the
       table address and is the walk's term of the table row gates. High
       whenever walk_store_row_en is high for the context, decided from
       flops only
   * - walk_store_bank_gate
     - bank_gate_t
     - clock gate enable per context and bank, one flop each, equal in every
       cycle to the walk's bank accesses (walk_store_cell_en of
       walk_store_cell_ctx)
   * - store_walk_row_rdata
     - hit_row_t
     - hit table row of the last walk read
   * - hitbuf_walk_ptr_rdata
     - payload_ptr_t
     - pointer table row of the last walk read (F)
   * - walk_pend_clear_en, walk_pend_clear_hit
     - [NUM_CTX-1:0], [HIT_W-1:0]
     - clear one pend bit
   * - pend_walk_pending
     - [MAX_HITS-1:0] [NUM_CTX]
     - live pend registers
   * - pend_walk_cand_valid, pend_walk_cand
     - [NUM_CTX-1:0], [HIT_W-1:0] [NUM_CTX]
     - highest pending hit number. A set or clear at edge t shows at edge t+2

ctl to store and pend
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - rst_sync_n
     - logic
     - synchronized reset from hrl_reset_sync in ctl to the reset pins of
       every other unit. A flop copy of it inside ctl (rst_sync_ready), high
       from the first cycle out of reset, drives pready, so the reset net
       reaches reset pins only
   * - store_ctl_init_busy
     - level
     - INIT in progress, high from the first cycle after reset for
       INIT_CYCLES cycles. The INIT writes follow one cycle later, from the
       second cycle after reset to the first cycle after INIT_BUSY falls
   * - ctl_store_scrub_start, ctl_store_scrub_ctx, ctl_store_scrub_hits
     - pulse, logic, [HIT_COUNT_W-1:0]
     - replay hit table rows 0 to hits-1 of the context and clear each
       non-collision cell
   * - store_ctl_scrub_done
     - pulse
     - the last scrub write is done
   * - ctl_pend_clear_all
     - [NUM_CTX-1:0]
     - clear a whole pend register
   * - ctl_pend_gate_en
     - [NUM_CTX-1:0]
     - clock gate enable of a context, high while the context holds a frame
       and in the cycle its fill is granted. It is also high while the logic
       is in reset and in the first cycle after, so that the gated flops see
       a clock edge in reset even when the reset has no falling edge in
       simulation. Decoded from ctl's state flops

ctl, walk and emit
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - type
     - description
   * - ctl_walk_frame_valid, ctl_walk_frame
     - logic, frame_desc_t
     - the next frame in order is ready for its walk (filled, scrubbed if
       aborted, encoder settled) and the emission rings and the frame queue
       have room for it. Held until taken
   * - walk_ctl_frame_take
     - pulse
     - the walk takes the frame, in the cycle its first slot starts (or, for
       a frame of zero hits, the cycle it is passed through)
   * - walk_ctl_release, walk_ctl_release_ctx
     - pulse, logic
     - the walk of a frame has ended and its context is free. For a frame
       with n hits it is 5n cycles after the take
   * - walk_emit_frame_start, walk_emit_frame
     - pulse, frame_desc_t
     - a frame enters the walk side of emit
   * - walk_emit_hit_valid, walk_emit_hit
     - pulse, walk_hit_t
     - one visited hit, at most one per five cycles, in visiting order
   * - walk_emit_frame_end
     - pulse
     - the frame's last hit event has been sent
   * - emit_hitbuf_word_en, emit_hitbuf_word_addr
     - logic, payload_addr_t
     - payload word read (F) at {segment, offset}, served in its cycle. The
       words of a hit run on from offset 2,047 of a segment to offset 0 of
       the next segment in ring order. hitbuf maps the address to its RAM
       banks
   * - hitbuf_emit_word_rdata
     - [63:0]
     - payload word, in the cycle after the read
   * - emit_ctl_frame_done, emit_ctl_frame_hits, emit_ctl_frame_segments
     - pulse, [HIT_COUNT_W-1:0], [FRAME_SEGMENTS_W-1:0]
     - the last beat of a frame record was taken. The hit count is the
       descriptor's, so ctl returns the frame's ring reservation, and the
       segment count (the segments the frame filled) goes to ingest with
       ctl_ingest_payload_free
   * - emit_ctl_cluster_sent, emit_ctl_cluster_collision
     - pulse, logic
     - a cluster record's last beat was taken (CLUSTERS, COLLISIONS)
   * - walk_ctl_active
     - logic
     - high while a walk slot is in progress (STATUS.WALK_ACTIVE)

ctl counts the hits reserved by the frames between their take and their
emission's end, and the frames themselves. It offers a frame of n hits only
when 2(reserved + n) is at most STACK_RING_DEPTH (F), reserved + n is at most
RECORD_RING_DEPTH and fewer than EMIT_FRAMES frames are in emission, counting
the take and the frame done of the same cycle. A frame whose fill ends with
ingest_ctl_fill_done in cycle t is offered in cycle t + 3 at the earliest,
and a frame offered in cycle t has its first walk slot in cycle t + 2 when
the walk is free. With fill_done one cycle after the last commit write, as
ingest gives it when the frame-end token directly follows the last hit, the
first walk slot comes COMMIT_WALK_CYCLES after that write.

Emit keeps the ring positions itself. The entries of consecutive frames follow
each other in the rings without a gap, so the frames in emission never use
more of a ring than they reserved. A frame's summary (descriptor fields and
cluster count) waits in the frame queue from the end of its walk until the
emitter has read its clusters.

Each hit event follows the pend clear of its hit by four cycles.
walk_emit_frame_end falls in the release cycle. walk_emit_frame_start follows
the take by one cycle for a frame with hits and falls in the take cycle for a
frame of zero hits. Events of two frames never share a cycle, so a frame of
zero hits is never taken in the release cycle of another frame.

In a walk_hit_t, ``entry`` marks the first hit of a cluster, ``side`` the
side it belongs to (the entry is on the first side), ``end_first`` the last
hit of the first side, ``second_follows`` on that hit whether a second side
follows, and ``end_cluster`` the cluster's last visited hit.
