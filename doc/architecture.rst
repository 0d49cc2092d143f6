Horley-TCE architecture
=======================

Horley-TCE stores each frame of TPC hits in one of two frame contexts and
reads it back cluster by cluster. Every accepted hit is entered in an ID store
at its cell, the pair (channel, time bin), and its bit is set in a pending
register. A walk starts at the highest pending hit number, follows neighbors
cell by cell and clears every hit that it visits, so each hit leaves exactly
once and nothing ever scans the store. The emit unit turns the walk order
into end-to-end cluster order with an ID stack and appends a cluster record to
every cluster. The principle is that of "A Complexity Agnostic Clustering
Engine for Time Projection Chambers and its Implementation in FPGA" (Wu,
Wang, Gong), section II: a Hit ID RAM addressed by time and channel with banks
split by time residue, a bit register with a priority encoder, clear on read,
and a CH+1-first search. The FPGA sizes, the 128-hit limit and the cascade of
two engines of that paper are not used. End-to-end order comes from the ID
stack instead of a second pass (section IV of the paper).

.. code-block:: text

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

Both builds come from one RTL. The parameter ``BUILD`` of ``hrl_top`` selects
F (full hits in end-to-end order with a trailer per cluster, 64-bit output)
or S (cluster records only, 32-bit output, without payload, pointer tables or
ID stacks). The file lists are ``rtl/hrl_f.f`` and ``rtl/hrl_s.f``.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - files
     - function
   * - hrl_ingest
     - hrl_ingest*.sv
     - parses headers and samples, checks the format, numbers complete hits,
       applies the time-bin shift, sums charge and finds the peak, writes
       the payload (F), queues complete hits and commits them to the frame
       context
   * - hrl_hitbuf
     - hrl_hitbuf.sv
     - F only: the payload of 12 segments of 2,048 words in 12 interleaved
       RAM banks and, per context, the pointer table (start address and
       length of every hit)
   * - hrl_idstore
     - hrl_idstore*.sv
     - per context eight cell banks and the hit table, with the access
       multiplexing of fill, walk, scrub and INIT
   * - hrl_pend
     - hrl_pend.sv, hrl_pend_enc.sv
     - per context the 1,024-bit pending register behind its own clock gate
       and the two-level priority encoder
   * - hrl_walk
     - hrl_walk*.sv
     - the next-hit search in a fixed slot of five cycles per hit, the
       return register, entry selection and prefetch of the next frame
   * - hrl_emit
     - hrl_emit*.sv
     - emission rings (ID stack, records) and frame queue, cluster
       accumulation, centroid divider, payload streaming, records and output
       stream
   * - hrl_ctl
     - hrl_ctl*.sv
     - frame sequencing of contexts and ring reservations, payload segment
       return, scrub requests, clock gate enables, drain measurement, APB4
       registers and counters

The units of the walk loop are grouped in ``hrl_loop``, so that the loop can
be laid out on its own (see Layout partitions). ``hrl_top`` holds the following
instances.

.. list-table::
   :header-rows: 1

   * - instance
     - module
     - contains
   * - ``u_ingest``
     - hrl_ingest
     - parse, commit queue and commit
   * - ``g_hitbuf.u_hitbuf`` (F)
     - hrl_hitbuf
     - payload banks and pointer tables
   * - ``u_loop``
     - hrl_loop
     - ``u_idstore`` (hrl_idstore), ``g_pend[0].u_pend`` and
       ``g_pend[1].u_pend`` (hrl_pend), ``u_walk`` (hrl_walk)
   * - ``u_emit``
     - hrl_emit
     - rings, frame queue, divider and output stream
   * - ``u_ctl``
     - hrl_ctl
     - ``u_reset_sync`` (hrl_reset_sync), sequencing and registers

``hrl_top`` contains only these instances and their wiring, so every gate of
the block is in the layout of one unit. The reset synchronizer is placed in
``hrl_ctl``, which drives the synchronized reset rst_sync_n to the other
units. RAMs, clock gates and the reset synchronizer sit behind
``hrl_ram_sp``, ``hrl_clkgate`` and ``hrl_reset_sync``. The commit queue of ingest and the
frame queue of emit are both instances of ``hrl_ram_fifo``.

Frame flow
----------

A frame's storage has four parts with separate lifetimes. The frame context
(cell banks, hit table, pending register and, in F, the pointer table) is
written by the commits and emptied by the walk, and frame k uses context
k mod 2. The commit queue holds the frame's complete hits and its frame end
between parse and commit. The emission rings (the ID stack ring in F and the
record ring) and the frame queue are written by the walk side of emit and
read by the emitter. The payload (F) is written by parse and read by the
emitter. The commit queue, the rings, the frame queue and the payload are
shared by consecutive frames and freed in frame order, so a frame waits only
for room for its own size.

The rings replace two emission buffers, each of which held one frame from the
start of its walk to the end of its emission. With them the walk, cluster
accumulation, divider and emission of a small frame were paid in series every
second frame, which cost about 16 cycles per one-hit frame in S where the
output needs 8. With rings shared by consecutive frames a walk waits only for
room for its own frame. The payload is shared in the same way. Parse writes
the stored words of all frames at consecutive addresses of a ring of 12
segments of 2,048 words, so small frames share a segment, and a segment is
freed when the emission of the frame that fills it ends (see Payload). The
input therefore waits for the payload only when its words are in use, not
after a fixed number of frames.

.. list-table::
   :header-rows: 1

   * - step
     - starts when
     - ends when
   * - parse k
     - the payload (F) and the commit queue have room
     - tlast accepted
   * - commit k
     - frame context k mod 2 is free (walk k-2 released) and frame k is at
       the head of the commit queue, three cycles after commit k-1 ended at
       the earliest (request and grant are flops)
     - frame-end token committed, every cell and pend write done
   * - walk k
     - commit k ended (and scrub, if aborted), COMMIT_WALK_CYCLES after the
       last commit write at the earliest, walk k-1 released, ring room for
       2n ID entries (F) and n records, fewer than EMIT_FRAMES frames in
       emission
     - n slots done, the context is free
   * - emission k
     - walk k started and emission k-1 ended
     - the last beat of frame k's frame record is taken, and its ring
       reservation and the payload segments it filled are returned

Every dependency points to an earlier frame, so the flow cannot deadlock and
frames leave in arrival order. The walk never waits for the emitter once it
has started, because the frame's whole reservation is taken with the walk.

ctl counts the hits reserved by the frames in emission and the frames
themselves. A frame of n hits reserves 2n ID entries and n records. The ID
ring has twice as many entries as the record ring, so both have room exactly
when the reserved hits plus n fit the record ring, and one count serves both
rings. The count is taken at the walk's take pulse and returned with the
frame done pulse of emit, which carries the frame's hit count. The offer
compares the sum of the count, the take of the same cycle and the offered
frame's hits with the limit plus the hits returned in that cycle, so that each
side needs a single adder.

A frame whose fill ends with fill_done in cycle t passes two settle cycles and
is offered in cycle t + 3. A frame offered in cycle t has its first walk slot
in cycle t + 2, whether the walk is idle or finishing the previous frame,
because the walk reads the next entry in C3 of the last slot. Ingest reports
fill_done in the cycle after the last commit write, so the first walk slot
follows that write by COMMIT_WALK_CYCLES = 6 cycles, as measured in
simulation. The pend encoder shows a set two edges after it, so the candidate
read at the offer already includes the frame's last hit.

ID store and commit
-------------------

A context has eight cell banks selected by {channel[0], bin[1:0]} and
addressed by {channel[7:1], bin[5:2]}, each of 2,048 cells holding a valid
bit and a 10-bit hit number. The six neighbors of a hit at channel c lie in
the opposite channel parity and in three consecutive time residues, so one
row of three neighbors is read in one cycle and the other row in the next,
while the hit's own cell, in a bank of the other parity, is cleared in
parallel. This extends the four-bank scheme of the paper (section II, Fig. 4)
with the channel parity, so that both neighbor rows and the own cell use
single-port banks.

A commit reads the hit's cell in one cycle and writes it in the next unless
the cell is already taken, in which case the hit is a collision hit. The next
commit's read follows one cycle later, so a commit always sees the previous
one's write and no compare against writes in flight is needed. A collision
hit gets its hit table row (flagged) and its pend bit like any other hit, but
no cell.

Complete hits reach the commit stage through the commit queue of
COMMIT_QUEUE_DEPTH = 2,048 entries, twice MAX_HITS. The hits of frame k+2
therefore wait in the queue, not at the input, while frame k is walked. A
hit entry carries the channel, bin, charge, peak and, in F, the
payload pointer. The hit number is the count of the frame's earlier commits
and the collision bit is found by the commit read, so neither is queued. A
frame-end entry carries the fill summary in place of the hit fields. Parse
pushes at most one entry per cycle, and a word that ends both a hit and its
frame pushes the frame end one cycle after the hit.

The queue is an ``hrl_ram_fifo`` with two banks of 1,024 entries, even
entries in one and odd entries in the other, so it sustains one push and one
pop per cycle (see RAM FIFO below). An entry pushed while the RAMs hold
nothing and no read is in flight goes straight to the head buffer. A frame
end needs no cell access and leaves the queue in the write cycle of the
frame's last hit when it is already at the head, one cycle before fill_done.

After reset, INIT clears all 16 banks in parallel over 2,048 cycles. An
aborted frame is scrubbed by replaying its hit table rows and clearing each
non-collision cell, one row per cycle. Its pending register is cleared at
once, and the frame then passes the walk as a frame of zero hits, so its
frame record leaves in order.

Payload
-------

In F parse writes every word of a kept hit to the payload, and the emitter
reads it when its hit leaves. An address is {segment, offset}, a 4-bit
segment of 0 to 11 and an 11-bit offset. Parse writes at most one word per
cycle, each at the address after the previous one in ring order, and a
frame's first word follows the previous frame's last word. Null words,
headers that fail the format checks, hits after the 1,024th complete hit and
the words after an aborting word take no address. The words of a hit cut
short by tlast keep theirs.

Parse keeps a count of free segments, 12 after reset. A write at offset 0
takes a segment, which stays open until its last word is written. The frame
that writes that word fills the segment. A frame stores at most 8,192 words,
so it fills at most four, and the count travels in payload_segments of its
fill summary and descriptor to emit and back to ingest with the frame done
pulse. Every frame with words in a segment comes no later than the frame
that fills it, and emissions end in frame order, so a segment is freed only
after all of its words have been sent. The ready flop needs a free segment only when the word accepted in
this cycle or the next word can take one, that is, when no segment is open or
the accepted word fills the open one. It cannot see the next word, so a null
word is held as well.

The open segment stays taken after the last frame with words in it has left,
so PAYLOAD_BUSY is kept by frame counts instead of the free count. Parse
counts the frames that have ended at ingest and whose emission has not
ended, since the free pulse comes once per frame and in frame order, and how
many of those are at or before the newest frame that stored a word.
PAYLOAD_BUSY is set while that second count is non-zero or the frame in parse
has stored a word.

Parse can write a segment while the emitter reads it for an older frame, and
each makes up to one access per cycle. Every fakeram7 shape has one port, so
one RAM per segment cannot carry both. hitbuf keeps 12 RAMs of 2,048 x 64 but
interleaves consecutive words over four of them, which lets a write and a
read proceed in the same cycle with one held word and no backpressure.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - lane
     - offset[1:0]
   * - group
     - segment[3:2], 0 to 2
   * - bank
     - 4 * group + lane
   * - bank address
     - {segment[1:0], offset[10:2]}

Four consecutive words sit in four different banks, and one bank holds every
fourth word of four segments. The emitter's read is always served in its
cycle, so emit issues at most one read per cycle and takes the data in the
next. Parse's write comes from a flop and is never refused. hitbuf holds at
most one older word and in each cycle writes the held word, unless the
emitter reads its lane, and otherwise the new word, unless the emitter reads
that word's lane. A word that is not written becomes the held word.

A read blocks one lane, and the held and new words are never in one lane, so
one of them can always be written. The emitter reads the words of a hit, at
least two, at consecutive addresses, so it reads one lane in at most two
consecutive cycles. A held word is therefore passed by at most two newer
words before it is written, which keeps the two lanes apart, and one held
word suffices. Lanes alone are compared, not banks, to keep the emitter's
segment bits off the write select and the gate enables, so a read of the
same lane in another group blocks a write as well.

No read reaches a word that is held or being written. A frame's words are
read only after its walk has started, at least COMMIT_WALK_CYCLES cycles
after the commit of its last hit, which follows its last word. Two writes to
one address are never pending together, because a segment is not written
again before it is freed. Each bank has one clock gate, open in exactly the
cycles in which the bank is read or written.

Pending register and encoder
----------------------------

Each 32-bit group of the pending register has its own enable, active only for
a set or clear in that group. The priority encoder has two pipelined levels
of 32 groups of 32 bits, and a first-level register loads only in the cycle
after its group changed. A set or clear at one clock edge shows at the
encoder output two edges later, so at the end of a cluster the candidate
already reflects every clear of that cluster. The walk still checks every
candidate against the live register before it uses it.

Walk
----

Every hit takes one slot of five cycles, whatever the topology. The paper
takes eight cycles per hit on dual-port RAMs (section II). Here the slot is
shortened by the parity split of the banks and by prefetching the next hit's
hit table row inside the slot.

.. list-table::
   :header-rows: 1

   * - cycle
     - actions for hit h at (c, b)
   * - C0
     - read the CH+1 row (c+1; b, b-1, b+1) in three banks, clear h's own
       cell and pend bit
   * - C1
     - register the CH+1 row, read the CH-1 row in the same three banks
   * - C2
     - find the first valid cell in the order (c+1, b), (c+1, b-1),
       (c+1, b+1), (c-1, b), (c-1, b-1), (c-1, b+1). At an entry, the second
       one loads the return register
   * - C3
     - choose the next hit (neighbor, then the return hit if still pending,
       then the encoder candidate after its re-check) and read its hit table
       and pointer table rows
   * - C4
     - load the next hit's row and pass h to emit

Cells outside the channel and bin range are never accessed, so the search
never wraps. A collision hit touches no bank and is a singleton. A hit costs
at most seven cell accesses. When the last hit of a frame is visited and the
next frame is ready, C3 of that slot reads the next frame's entry from the
other context, so consecutive walks have no gap. The frame context is
released in the cycle after the last slot, 5n cycles after the first.

Emit
----

The walk side of emit writes the ID stack ring (F), the record ring and the
frame queue, and the emitter reads them in the same order. Both rings are
filled in frame order without gaps, so a frame's entries start where the
previous frame's entries end. A frame of n hits with C clusters uses n + C
ID entries and C records of the 2n and n reserved for it, so the frames in
emission never use more of a ring than they reserved and a write never
reaches an entry that is still to be read. The ID stack ring has
STACK_RING_DEPTH = 8,192 entries in four single-port RAMs of 2,048 selected by
the top address bits, and the record ring has RECORD_RING_DEPTH = 4,096
records in one RAM. Each ring holds four reservations of the largest frame,
so a large frame can be walked while another large frame and the smaller
frames after it are still being emitted.

At a cluster's entry the walk side reserves the header, then writes the
entry and the first side upward after it. When the first side ends, the
header receives its length and whether a second side follows. The emitter
reads the first side backward and the second side forward as the walk writes
it, so a cluster runs from one end to the other and consecutive hits are
neighbors. Each entry holds the hit's payload position and length, so the
emitter reads only the ID stack and the payload, at one word per cycle. A
hit's words may run on into the next payload segment, and the emitter
follows them there.

The walk side also accumulates each cluster (count, charge, peak, extents,
sum(q*c), sum(q*b), flags) and feeds a pipelined restoring divider, one
quotient bit per stage, for both centroids. Records go to the record ring in
cluster order over all frames, and the emitter prefetches them in the same
order without knowing frame boundaries.

Only the frame being walked keeps its descriptor in flops. At the end of its
walk its summary (the frame record fields, the hit count, the payload segment
count and the cluster count) enters the frame queue, an ``hrl_ram_fifo`` of
EMIT_FRAMES = 4,096 entries in one bank, in which a write has priority over a
read. A summary reaches the head two cycles after the walk ends when the queue
is empty. The walk side counts the headers and records written and the end of
the written ID stack over all frames. A header or record that appears while
the emitter's frame is still being walked belongs to that frame. Once the walk
has ended, the emitter reads no further header or record until the frame's
summary is at the head of the queue, because the next frame's walk can start
before it arrives (idle_one_hit, flow_chain_small). A header or record held
back by this wait is reached in flow_status in both builds (cover points
header_guard_cover and record_guard_cover). The summary gives the frame's
cluster count, and the emitter pops it with the frame record. The frame record, hit count and segment count travel
with the frame's last item to the output, and the frame done pulse carries the
counts back to ctl. 4,096 queued frames give the output at least 8,192 beats
of work, more than the longest walk of 5,121 cycles, so a full frame queue
never idles the output.

The walk writes the ring RAM that the emitter may be reading. The single-port
RAMs give the write priority and the emitter repeats its read in the next
cycle. The walk writes at most two ID entries and one record per five cycles,
and the emitter reads ahead through small FIFOs, so the output loses no beat.

Cluster accumulators
^^^^^^^^^^^^^^^^^^^^

A hit event of the walk in cycle h is registered in cycle h + 1. The low half
of the accumulators is loaded at the end of cycle h + 1 and the high half of
the moments at the end of h + 2. For the cluster's last hit, the divider input
and the side FIFO push read the finished sums in cycle h + 3. The next hit
event comes at h + 5 at the earliest, so every read follows the load it
needs. The entry hit of a cluster loads each accumulator from its own values
without using the old contents, and the first hit after reset is always an
entry (bound assertion on the entry mark in the emit checker).

.. list-table::
   :header-rows: 1

   * - registers
     - loaded
     - read
   * - entry_s1, end_cluster_s1, collision_s1, charge_s1, peak_s1,
       channel_s1, bin_s1 and the two products
     - with every hit event
     - in the next cycle, by the accumulators
   * - cluster_count, cluster_charge, cluster_peak, the channel and bin
       extents, cluster_collision, cluster_frame_edge, moment_channel_lo,
       moment_bin_lo
     - one cycle after every hit event, from the hit alone at the entry
     - by the next hit of the cluster and, after the last hit, by the
       divider input and the side FIFO push
   * - entry_s2, end_cluster_s2, the two carries and the high product halves
     - one cycle after every hit event
     - in the next cycle, by the high half of the moments
   * - moment_channel_hi, moment_bin_hi
     - two cycles after every hit event, from the hit alone at the entry
     - by the next hit of the cluster and by the divider input
   * - charge_zero_s3
     - two cycles after the last hit event of a cluster
     - in the next cycle, by the divider input and the side FIFO push
   * - divider stage registers
     - by the step before, for each division
     - by the later steps of the same division
   * - divider quotient
     - by the last step
     - with out_valid, by the record assembly
   * - side FIFO entry
     - at the cluster end
     - at its pop, with out_valid
   * - record_data_s4
     - with out_valid of the divider
     - in the next cycle, by the record ring write

The accumulators (the second and fourth rows) are reset even so. Each of them
keeps its old value in a feedback path, and synthesis can fold the entry
select into the adder or compare that reads it. A gate-level simulation from
X then keeps that X in the top bits of the sum for good, and every later
record carries it. The other registers of the table take only fresh values
and stay without reset.

Centroid divider
^^^^^^^^^^^^^^^^

``hrl_emit_div`` is a restoring divider for both centroids at once, with the
cluster charge as the common divisor. It produces QUOTIENT_W = 14 quotient
bits in four stages. The first stage produces two bits and every later stage
four, one bit per cycle on one 33-bit subtractor per lane. A stage keeps the
divisor, the two remainders and the two partial quotients of one division in
its own register while it works and writes them into the next stage with its
last bit. The first bit is taken from the divider input directly, so a
division still takes 14 cycles from in_valid to out_valid, as in the pipeline
of one stage per bit that it replaces. A stage is busy for four cycles, so
operands may enter at most once every DIV_ISSUE_CYCLES = 4 cycles.

Cluster ends arrive at least five cycles apart. Each hit takes one walk slot
of five cycles and gives at most one hit event, collision singletons
included. The divider input is the hit event of a cluster's last hit delayed
by three flops, and a frame without hits, aborted ones included, gives none.
A bound assertion in the emit checker checks the four-cycle spacing at the
divider input. The side FIFO of four entries that holds the other record
fields keeps its depth, because at most four divisions of 14 cycles are in
flight at that spacing. The step flops and out_valid are reset, and the
stage and quotient registers are not (see Cluster accumulators).

.. list-table::
   :header-rows: 1

   * - figure
     - one bit per stage
     - four bits per stage
   * - latency, in_valid to out_valid
     - 14 cycles
     - 14 cycles
   * - issue interval
     - 1 cycle
     - 4 cycles
   * - subtractors
     - 28
     - 8
   * - flops
     - 1,654
     - 538
   * - cells
     - 11,653
     - 3,964
   * - area
     - 1,343 um2
     - 456 um2

The figures are from Yosys synthesis of ``hrl_emit_div`` alone at full size,
mapped with dfflibmap and abc to the ASAP7 RVT libraries of the slow corner.

RAM FIFO
--------

``hrl_ram_fifo`` keeps its entries in ``hrl_ram_sp`` banks behind a head
buffer of two flop entries, so the user takes the head with no RAM latency.
Entry k is stored in bank k mod NUM_BANKS. An entry pushed while
the banks hold nothing and the head buffer has room goes straight to the head
buffer. Every other entry is written to its bank. A read is issued when the
banks hold an entry, the head buffer will have room for the word and no write
uses the same bank, and the word reaches the head buffer in the next cycle.
A write always has priority over a read of its bank. With one bank the read
waits for a cycle without a write, and with two banks the refused read goes
in the next cycle, when the next write is in the other bank.

.. list-table::
   :header-rows: 1

   * - parameter
     - commit queue
     - frame queue
     - meaning
   * - item_t
     - 71 bits (F), 52 bits (S)
     - frame_summary_t
     - entry type
   * - DEPTH
     - 2,048
     - 4,096
     - entries held in the banks, a power of two
   * - NUM_BANKS
     - 2
     - 1
     - single-port RAM banks, a power of two
   * - BYPASS_BEHIND_READ
     - 0
     - 1
     - a pushed entry may pass the banks while a word is in flight, and then
       lands behind that word

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - function
   * - push, push_data
     - in
     - push an entry, never when count equals DEPTH
   * - pop
     - in
     - take the head entry, only while head_valid is set
   * - head_valid, head_data
     - out
     - the oldest entry, from a flop
   * - count
     - out
     - entries held, counted from push and pop

The commit queue clears BYPASS_BEHIND_READ. The rate figures and
COMMIT_WALK_CYCLES are measured with that setting, and setting it can change
the commit timing. The clock-gate enable of each bank follows the push and
pop decision, so both users drive push and pop from flops, never from RAM
read data. The fill count is a register of its own and is used only by the
commit queue, so synthesis removes it from the frame queue.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - clock
     - 480 MHz (2,083 ps), ASAP7 slow corner
   * - logic per stage
     - one 32-bit add or one 16x16 multiply, plus a mux
   * - input
     - one word per cycle while the payload (F) and the commit queue have
       room
   * - walk
     - five cycles per hit
   * - drain
     - 5n + 1 cycles
   * - cell accesses per hit
     - fill 2 (collision hit 1), walk at most 7, none in an idle context
   * - INIT after reset
     - 2,048 cycles
   * - scrub
     - n cycles plus a short pipeline

.. list-table::
   :header-rows: 1

   * - storage
     - copies
     - shape
     - build
   * - cell bank
     - 16
     - 2,048 x 11
     - both
   * - hit table
     - 2
     - 1,024 x 52
     - both
   * - pending register
     - 2
     - 1,024 flops
     - both
   * - pointer table
     - 2
     - 1,024 x 19
     - F
   * - payload bank
     - 12
     - 2,048 x 64
     - F
   * - commit queue
     - 2
     - 1,024 x 71 (F), 1,024 x 52 (S)
     - both
   * - ID stack ring
     - 4
     - 2,048 x 20
     - F
   * - record ring
     - 1
     - 4,096 x 128
     - both
   * - frame queue
     - 1
     - 4,096 x 65
     - both

RAMs
----

Every RAM is an ``hrl_ram_sp``. The wrapper builds it from flops or from
macros of one fakeram7 shape, chosen from DEPTH and WIDTH alone by the
constant functions ``ram_shape``, ``ram_rows`` and ``ram_columns`` of
``hrl_pkg``. A shape of w words and b bits is tiled in ceil(DEPTH / w) rows
and ceil(WIDTH / b) columns. Each row has its own clock gate, and one hold
register and read multiplexer serve the whole RAM. All nine shapes of the
platform have one port and no write mask.

.. list-table::
   :header-rows: 1

   * - shape
     - words x bits
     - width x height (um)
   * - fakeram7_2048x39
     - 2,048 x 39
     - 20.33 x 166.60
   * - fakeram7_256x256
     - 256 x 256
     - 33.25 x 84.00
   * - fakeram7_64x256
     - 64 x 256
     - 33.25 x 46.80
   * - fakeram7_128x64
     - 128 x 64
     - 16.72 x 21.60
   * - fakeram7_256x32
     - 256 x 32
     - 8.36 x 42.00
   * - fakeram7_256x34
     - 256 x 34
     - 8.93 x 42.00
   * - fakeram7_64x21
     - 64 x 21
     - 5.51 x 11.20
   * - fakeram7_64x25
     - 64 x 25
     - 13.11 x 6.00
   * - fakeram7_64x28
     - 64 x 28
     - 14.63 x 6.00

The shape is chosen as follows:

- An array of at most 64 words is built from flops. Every array of the
  formal size (``HRL_SMALL``) is at most 64 words deep, so the proofs read
  no macro.
- Any other array takes the cheapest of flops and the nine shapes. A shape
  costs its number of macros times the macro area with the placement halo of
  the flow configs (``MACRO_PLACE_HALO = 5 2``, which adds 10 um to the width
  and 4 um to the height). Flops cost 0.6 um2 per bit, the area of flop
  arrays of 2,048 to 4,096 bits with their write enables and read
  multiplexer after mapping to the ASAP7 RVT cells. A tie goes to fewer
  macros, so flops win a tie.

The halo keeps many small macros from being preferred to one large one. A
cell bank of 2,048 x 11 fits eight fakeram7_256x32 of 2,809 um2 in all or one
fakeram7_2048x39 of 3,387 um2, but with the halo the eight cost 6,757 um2
and the one 5,174 um2. No array of the block is built from flops at full
size.

The tables give the choice for every RAM of the block. Instances are named
from ``hrl_top``, the number in parentheses is the number of copies, and the
macro count and area cover all of them. Macro area is taken from the LEF
size without the halo. The target ``make -C syn macros`` prints the macro
count per shape of both builds at full size, from elaboration, and fails
unless the shapes used are exactly those listed in the build's flow config.

.. list-table::
   :header-rows: 1

   * - instance
     - depth x width
     - shape
     - rows x columns
     - macros
     - macro area (um2)
     - bits used
   * - ``u_loop.u_idstore.g_ctx[*].g_bank[*].u_bank`` (16)
     - 2,048 x 11
     - fakeram7_2048x39
     - 1 x 1
     - 16
     - 54,192
     - 28.2%
   * - ``u_loop.u_idstore.g_ctx[*].u_hit_table`` (2)
     - 1,024 x 52
     - fakeram7_128x64
     - 8 x 1
     - 16
     - 5,778
     - 81.2%
   * - ``g_hitbuf.u_hitbuf.g_ctx[*].u_ptr_table`` (2, F)
     - 1,024 x 19
     - fakeram7_256x32
     - 4 x 1
     - 8
     - 2,809
     - 59.4%
   * - ``g_hitbuf.u_hitbuf.g_bank[*].u_bank`` (12, F)
     - 2,048 x 64
     - fakeram7_2048x39
     - 1 x 2
     - 24
     - 81,287
     - 82.1%
   * - ``u_ingest.u_queue.g_bank[*].u_bank`` (2, F)
     - 1,024 x 71
     - fakeram7_256x32
     - 4 x 3
     - 24
     - 8,427
     - 74.0%
   * - ``u_ingest.u_queue.g_bank[*].u_bank`` (2, S)
     - 1,024 x 52
     - fakeram7_128x64
     - 8 x 1
     - 16
     - 5,778
     - 81.2%
   * - ``u_emit.g_idstack.g_bank[*].u_idstack`` (4, F)
     - 2,048 x 20
     - fakeram7_2048x39
     - 1 x 1
     - 4
     - 13,548
     - 51.3%
   * - ``u_emit.u_record``
     - 4,096 x 128
     - fakeram7_2048x39
     - 2 x 4
     - 8
     - 27,096
     - 82.1%
   * - ``u_emit.u_frames.g_bank[0].u_bank``
     - 4,096 x 65
     - fakeram7_2048x39
     - 2 x 2
     - 4
     - 13,548
     - 83.3%
   * - total F
     -
     - 56 of 2048x39, 16 of 128x64, 32 of 256x32
     -
     - 104
     - 206,685
     - 65.3%
   * - total S
     -
     - 28 of 2048x39, 32 of 128x64
     -
     - 60
     - 106,392
     - 54.6%

The cell banks are built from fakeram7_2048x39 and use less than a third of
its bits, because every smaller shape needs eight macros or more
for 2,048 words. They hold half of the macro area in S and a quarter in F
at full size.

Clock, reset and power
----------------------

The block has one clock and one active-low asynchronous reset, released
through a two-flop synchronizer. APB4 runs on the same clock. The flops of
each frame context's pending register and encoder sit behind their own clock
gate, enabled while the context holds a frame and in the cycle its fill is
granted. Pipeline flops load only when their stage holds valid data, and a
RAM is enabled only on an access.

Every RAM built from macros has a clock gate per row of macros inside
``hrl_ram_sp``. After clock tree synthesis the enable of a gate must settle
before the clock reaches the gate, which is earlier than the clock of the
macros behind it. Every gate enable (gate_en of the wrapper) is therefore a
flop or logic of flops, and no gate enable depends on the read data of a RAM
in the same cycle or on logic decided from it. The access itself (en, we and
addr) may still be decided late in the cycle, because it reaches only the
macro pins. RAMs of at most 64 words are flops and have no gate. A macro row
gate is the x4 cell of the library, because the clock tree does not buffer
the few macro clock pins behind it.

Each cell bank of each context has a gate enable of its own, formed in
``hrl_idstore`` as the OR of one term per source of access. The INIT term is
init_write_s1 and the scrub term is decoded from the clear flops of
``hrl_idstore_scrub``. The walk term is walk_store_bank_gate, one flop per
bank and context in ``hrl_walk`` (bank_gate_s0), loaded one cycle ahead of
each bank access of the slot. At the slot load it takes the own bank and,
below channel NUM_CHANNELS - 1, the banks of the channel + 1 row at bin - 1,
bin and bin + 1 within 0 to NUM_BINS - 1, from the same sources as the slot
hit. In C0 it takes the banks of the channel - 1 row for C1, built from the
slot hit alone, so a hit on the last channel still opens them. A hit on
channel 0 opens none for C1, and the flops are cleared after C1. A collision
hit or an empty slot opens no bank. The commit term, ingest_store_bank_gate
of ``hrl_ingest_commit``, is the cell read of the head entry, decoded from
the queue's head flops, the grant flops and the write stage flag, and the
cell write of the write stage, decoded from its flops. The write term does
not wait for the collision check, which reads bank data, so a write dropped
as a collision still opens its bank. That is the only cycle in which a bank
gate opens without an access.

The hit table and, in F, the pointer table of a context have a gate per
macro row (GATE_BY_ADDR 1). The enable is the OR of the scrub read, the
commit write and walk_store_row_sel, and the row comes from the address. The
walk's row select is high in C3 for the context of the next read and in an
idle walk while a frame of one hit or more is offered. It leaves out the pend
checks of the candidate (cand_ok and frame_ready), which stay on en, so a row
can open without a read. The address multiplexer of each table is steered by
the row select instead of the read enable, and the walk's address is chosen
by frame_last_s2, neighbor_found_s3 and return_ok_s3. The return choice is
registered in C2 for this reason, which is possible because the walked
context's pend bits change only in C0. A payload bank (F) is clocked in
exactly the cycles of its accesses: the write that hitbuf chooses from the
held word and the registered write of parse, or a beat issue of emit. The
write choice uses only the lane of the beat issue. The beat issue is decided
from the output credit counter, the item FIFO and the beat counter, all
flops, and does not depend on m_axis_tready or on the ID stack read data in
the same cycle.

The rings, the frame queue and the commit queue keep gates that follow their
accesses, with gate_en equal to en and decoded with the row bits of addr,
because every term of their enables and addresses comes from pointer and
state flops.

INIT writes the 16 cell banks one cycle behind STATUS.INIT_BUSY, from the
second cycle after reset to the first cycle after INIT_BUSY falls, because
the gates open from a flop that is cleared in reset. No commit can reach a
bank in that last cycle. Every macro gate is closed while reset is held. A
frame context that holds no frame, a payload bank that is neither read nor
written and a ring RAM that no frame uses see no clock edge. The read data
of a macro RAM is held in flops on the free-running clock, so no consumer
depends on a macro output between clock edges.

Clock gates
^^^^^^^^^^^

Every ``hrl_clkgate`` of the block is listed below with the source of its
enable. "Flops only" means that the enable and, where GATE_BY_ADDR is 1, the
address row bits are logic of the named flops, with no RAM output in the
same cycle. ``make -C syn gate-audit`` checks the rule on the elaborated
design of each build. It fails if the input cone of any gate enable, cut at
flop outputs, reaches a macro or the rdata of a RAM wrapper.

.. list-table::
   :header-rows: 1

   * - gate
     - enable
     - GATE_BY_ADDR
     - why the enable meets the rule
   * - u_idstore cell banks (16)
     - init, scrub, walk and commit terms per bank
     - 0
     - flops only: init_write_s1, clear_s3, ctx_s1 and clear_bank_s3 of
       hrl_idstore_scrub, bank_gate_s0 of hrl_walk, and in
       hrl_ingest_commit the head count and head flops of the commit queue,
       ctl_ingest_fill_grant_s1 of hrl_ctl, ctx_granted_c0, commit_ctx_c0,
       valid_c1, ctx_c1 and hit_c1
   * - u_idstore hit table rows (8 per context)
     - scrub read, walk row select or commit write
     - 1
     - flops only: read_active_s1, ctx_s1 and row_s1 of hrl_idstore_scrub,
       valid_c1, ctx_c1 and number_c1 of hrl_ingest_commit, and in hrl_walk
       state, phase, take_s0, frame_last_s2, slot_hit_s0, neighbor_found_s3,
       neighbor_cell_s3, return_ok_s3, return_cell_s3, the offer flops of
       hrl_ctl and the candidate flops of the encoders (level2_s3)
   * - u_hitbuf pointer table rows (4 per context, F)
     - walk row select or commit write
     - 1
     - as for the hit table rows
   * - u_hitbuf payload banks (12, F)
     - chosen payload write or beat issue to the bank
     - 0
     - flops only: ingest_hitbuf_word_en and ingest_hitbuf_word_addr of
       hrl_ingest_parse, hold_valid_s1 and hold_word_s1 of hrl_hitbuf, and
       in hrl_emit_read the outstanding and beat counters, beat_in_record
       and the item FIFO's pointers, count and entries
   * - u_emit ID stack ring banks (4, F)
     - bank write or granted bank read
     - 1
     - flops only: the write flops of hrl_emit_stack (hit_write_s1,
       header_write_s2 and their addresses), and in hrl_emit_read the walker
       state and address flops, the item FIFO count, the progress counters
       and the head flops of the frame queue. A header read loads the walker
       flops, which are used from the next cycle
   * - u_emit record ring rows (2)
     - record write or granted record read
     - 1
     - flops only: record_write_s4, records_written, prefetch_count,
       prefetch_pending_s1 and the record FIFO count
   * - u_emit frame queue rows (2)
     - RAM write or read of the frame queue (hrl_ram_fifo)
     - 1
     - flops only: the push flop of hrl_emit_stack, the queue's index, head
       count and read flops, and a pop decided from the walker state, the
       item FIFO count and the head flops. RAM read data goes to the head
       flops
   * - u_ingest commit queue banks (2)
     - RAM write or read of the commit queue (hrl_ram_fifo)
     - 1
     - flops only: the push flop of parse, the queue's index, head count and
       read flops, and a pop decided from the grant and commit flops and the
       head flops. RAM read data goes to the head flops
   * - g_pend pending register and encoder (2)
     - ctl_pend_gate_en[ctx]
     - none
     - decoded from ctx_state_s1 and out_of_reset_s1 of hrl_ctl. It is
       high in reset so that the gated flops see an edge while reset is held

Layout partitions
-----------------

The block is over 40,000 standard cells in both builds, so it is laid out
unit by unit at full size. Each instance of ``hrl_top`` (``u_ingest``,
``g_hitbuf.u_hitbuf`` in F, ``u_loop``, ``u_emit`` and ``u_ctl``) is laid
out on its own with its module as the top, from the build's one config and
SDC (``make -C syn pnr-F_loop`` and the like, ``HRL_UNIT`` in the config).
``hrl_top`` holds only these instances and their wiring.

The loop that limits the walk runs from a cell bank read through the
neighbor choice and the pending register's encoder to the next bank access.
``hrl_loop`` holds the units of that loop, ``u_idstore``, ``g_pend[0]``,
``g_pend[1]`` and ``u_walk``, so that the loop is laid out whole. Laid out
alone, the loop keeps the 10 hit-number flops of walk_emit_hit, which
synthesis of ``hrl_top`` removes because emit does not read them.

The die of a unit is sized by its core utilization (50%), and detailed
routing memory follows the die. The loop's 32 macros are nearly all of its
area. A loop core at 60% utilization and an aspect ratio of 1.2 left
macro placement no legal solution with the 5 um and 2 um macro halos
(MPL-0040), so the loop is laid out at 50%. Ingest is laid out at 25%,
because the halos of its commit queue's 24 small macros (16 in S) take more
than a core at 50% and macro placement finds no room for the standard cells
(MPL-0065).

Hold is repaired to a margin of 20 ps after clock tree synthesis and after
global routing, because the flow repairs nothing after detailed routing, and
the routed parasitics of the first ctl run took 3.9 ps from an input path
that global routing had left at zero slack.

A run keeps the checksums of its unit's RTL files, the SDC, the budget table
and the unit's macro placement script where it has one, and the config's
settings as its unit resolves them. The layout report fails a run whose
files or settings have changed since, so a run laid out at another period,
port load, drive or budget cannot pass. A setting that applies to one unit
therefore leaves the layouts of the others standing.

Port timing
^^^^^^^^^^^

A unit times its ports against the clock pin of one flop on its ungated
clock, which stands for the clock at the unit's boundary in the parent, as
the reset synchronizer does for ``hrl_top``.

.. list-table::
   :header-rows: 1

   * - unit
     - reference flop
   * - hrl_loop
     - walk_ctl_active in ``u_walk``
   * - hrl_ingest
     - ready_s1 in ``u_parse``
   * - hrl_hitbuf
     - walk_ctx_s1
   * - hrl_emit
     - m_axis_tvalid in ``u_axis``
   * - hrl_ctl
     - out_of_reset_s1

Every connection between two units takes its split of the period from one
row of ``syn/hrl_budget.tcl``, which the SDC reads for both units. The row
is chosen by the net name, which every unit port carries, and the first row
that matches is taken. The driving unit has the launch share of the row's
class from its reference clock to its port, and its output delay is the
rest of the period. The receiving unit's input delay is the launch share
plus an allowance of 50 ps for the wire between the units and the skew that
the parent's clock tree leaves between their reference clocks. For hold,
the receiving unit takes every input as changing 25 ps before its own
reference edge. The block's own ports keep 30% of the period outside the
block, with a minimum delay of 0, as in ``hrl_top``.

.. list-table::
   :header-rows: 1

   * - class
     - launch share
     - logic of the driver before the port
   * - flop
     - 15%
     - a flop, with at most a buffer tree
   * - select
     - 25%
     - a flop through a multiplexer or a few gates
   * - relay
     - 35%
     - a neighbor's flop passed on through one gate
   * - ram
     - 40%
     - a macro read and the read multiplexer of the RAM wrapper
   * - decode
     - 55%
     - requests and gate enables decoded from flops in the cycle of use
   * - request
     - 80%
     - a RAM request that the walk chooses from its slot state and the
       pending registers

rst_sync_n, from the synchronizer in ``hrl_ctl``, is a flop row at every
unit. The block's rst_n enters only ``hrl_ctl`` and is a false path there,
as in ``hrl_top``. A path that passes straight through a unit counts for
both of its rows. A change to a row voids the layouts of both units that it
joins, and the layout report fails a run whose port delays differ from what
the table gives now.

No path leaves a unit and comes back in the same cycle. The collision check
of a commit reads the bank and drops the cell write inside ``hrl_idstore``,
decoded from ingest_store_cell_we, ingest_store_cell_ctx and
ingest_store_cell_bank, which are flops of ingest or a multiplexer on them,
so the bank read data never leaves the loop. The per-row slack table below
is from the unit synthesis of revision 21031a6, before this change, and was
not run again. Since then ingest_store_cell_we and ingest_store_row_wdata
have taken the flop class (Design review, R8-2), and store_cell_rdata stays
inside the loop, so its row no longer joins two units.

The assembled block is timed in OpenSTA at WC and BC by ``make -C syn
sta-top-F`` and ``sta-top-S`` (``syn/hrl_sta_top.tcl``). Yosys elaborates
``hrl_top`` from the RTL with its units as black boxes, and OpenSTA links it
with the routed netlist and SPEF of each unit's layout run, after checking
that every port has the same name and width in ``hrl_top`` and in the unit
netlist. The constraints are those of ``hrl_top`` in ``make synth``, so the
block's ports are timed against the reset synchronizer in ``hrl_ctl``, and
the clock is propagated through each unit's own tree. The run reports the
worst setup and hold slack inside each unit, across each budget row from one
unit to another and at each interface of the block (s_axis, m_axis, APB). It
also reports the insertion delay of each unit's reference flop and clock
tree, and the skew between the reference clocks of every pair of units that
a row joins. For hold, the late receiver clock less the early driver clock
must not exceed 25 ps. For setup, the late driver clock less the early
receiver clock must not exceed 50 ps, since the wire takes none of the
allowance in this run. A unit without a routed netlist, or whose RTL files
or config settings differ from those of its layout run, fails the run with
its make target. ``STA_STAGE=unit_synth`` reads the synthesized netlist of
each run (``make -C syn pnr-synth-F_loop`` and the like) with ideal clocks
instead, and ``STA_STAGE=mix`` the routed netlist where there is one and the
synthesized one elsewhere. Neither is a sign-off result, and both fail for
every unit that is not routed.

The block has no floorplan of its own, so the nets of ``hrl_top`` have no
layout. In this run every net that leaves a unit is ideal from its driver to
its loads, with no resistance or capacitance, also over its part inside a
routed unit, because OpenSTA takes no parasitics from a unit's SPEF for a net
that continues outside the unit. The clock reaches the root buffer of every
unit at 0 ps. The wire allowance and the 2 fF port load of the budget are
therefore still not checked.

The table is from a run with the routed ctl of F (revision 143df88) and the
other units synthesized (``STA_STAGE=mix``). The insertion delays of the
ingest of F (143df88) and its loop (afa3285, with the same loop RTL and
config) were read once in OpenROAD after clock tree synthesis
(``4_cts.odb``), with parasitics estimated from placement, which put those
of ctl 13 to 15 ps above its routed values. No make target repeats that
reading. With the routed ctl of 8af5606, whose ctl RTL is this revision's,
and the routed ingest of 7c889f2, from before the collision check moved into
the loop, ``STA_STAGE=mix`` puts the reference flops of ingest
170.5 ps (WC) and 103.7 ps (BC) after those of ctl. The slacks are from
``STA_STAGE=unit_synth``, with every unit synthesized and ideal clocks. All
figures are in ps.

.. list-table::
   :header-rows: 1

   * - figure
     - WC
     - BC
   * - ctl reference flop, routed
     - 125.3 to 136.7
     - 67.1 to 72.4
   * - ctl clock tree, 585 sinks, routed
     - 121.8 to 137.7
     - 63.9 to 73.3
   * - ingest reference flop, after clock tree synthesis
     - 347.5 to 362.7
     - 208.7 to 218.9
   * - ingest clock tree, after clock tree synthesis
     - 336.4 to 440.3
     - 201.9 to 323.8
   * - loop reference flop, after clock tree synthesis
     - 751.2 to 788.9
     - 533.7 to 562.7
   * - loop clock tree, after clock tree synthesis
     - 677.1 to 1,088.2
     - 479.4 to 792.5
   * - skew, ctl and ingest, after clock tree synthesis
     - 222.7
     - 141.0
   * - skew, ctl and loop, after clock tree synthesis
     - 648.9
     - 484.8
   * - skew, ingest and loop, after clock tree synthesis
     - 441.4
     - 354.0
   * - worst setup inside a unit, between units, at the block ports (F)
     - 805.2, 852.9, 368.5
     - 1,463.8, 1,352.0, 610.0
   * - worst hold inside a unit, between units, at the block ports (F)
     - 54.8, 77.0, 18.7
     - 1.4, 15.9, 6.7
   * - worst setup inside a unit, between units, at the block ports (S)
     - 968.6, 978.9, 397.5
     - 1,543.1, 1,345.6, 623.8
   * - worst hold inside a unit, between units, at the block ports (S)
     - 54.8, 81.8, 16.7
     - 1.4, 33.2, 6.4

A skew in the table is the late clock of the later unit less the early clock
of the earlier one, which is the figure that both the hold allowance (25 ps)
and the setup allowance (50 ps) limit, whichever way the row runs. With ideal
clocks every class of path has positive slack in both builds. The emit
netlists are older than this revision's emit RTL, which the run reports.

The unit trees break the budget's assumption by far. The ctl tree has 585
sinks on a small die, while the loop's clock reaches about 3,300 flops and
macros on a core of 127,676 um2, and ingest's about 1,100 on a core at 25%
utilization. Every row from ctl or
ingest to the loop (ctl_pend_clear_all, ctl_pend_gate_en,
ctl_store_scrub\_*, ctl_walk_frame, ingest_store\_*, ingest_pend_set\_*
and rst_sync_n) and from ctl to ingest (ctl_ingest\_*, rst_sync_n) loses the
skew from its hold or removal, of which the receiver's -25 ps covers little. Every row
the other way, from the loop to ctl (store_ctl\_*, walk_ctl\_*) and from ingest to ctl (ingest_ctl\_*),
loses it from its setup, beyond the 50 ps allowance. The block's ports move
in the same way (R6-10), because the ingest run timed s_axis against its own
reference flop. After clock tree synthesis that flop arrives about 210 ps
after the synchronizer in ctl that times the block's ports, and in the
routed ingest of 7c889f2 it arrives 170.5 ps after it at WC.

A larger allowance cannot absorb several hundred ps in a period of 2,083
ps, and it would void the layouts of both units of every row. Timing each
unit's ports against a clock latency common to all units, in the unit SDC,
instead of against its own reference flop would let each unit's flow repair
its own difference, but it changes the port delays of every unit and voids
every layout. The fix that keeps the budget table and the unit layouts is a
parent clock tree that delays each unit's clock to a common insertion delay,
which this run does not model yet. It cannot balance the loop at both
corners alone, because the trees scale differently between them (ctl's is
1.8 times slower at WC than at BC, the loop's 1.4 times), so a delay that
balances ctl against the loop at WC leaves about 100 ps at BC. The loop's
insertion delay, and the 411 ps between its earliest and latest sinks, must
come down as well, which is a new loop run.

Unit synthesis
^^^^^^^^^^^^^^

``make -C syn synth-F_ingest`` and the like synthesize one unit alone and
time it at WC with ideal clocks against the table. Every figure below is
from the unit synthesis of revision 21031a6, before the collision check moved
into the loop.

.. list-table::
   :header-rows: 1

   * - build
     - unit
     - cells
     - macros
     - worst slack, register to register (ps)
     - worst slack, ports (ps)
   * - F
     - loop
     - 31,930
     - 32
     - 1,016.6
     - 164.5
   * - F
     - ingest
     - 7,491
     - 24
     - 809.7
     - 78.3
   * - F
     - hitbuf
     - 5,603
     - 32
     - 1,556.6
     - 130.1
   * - F
     - emit
     - 20,426
     - 16
     - 967.2
     - 207.5
   * - F
     - ctl
     - 3,477
     - 0
     - 1,085.8
     - 146.3
   * - S
     - loop
     - 31,885
     - 32
     - 968.6
     - 164.5
   * - S
     - ingest
     - 6,570
     - 16
     - 1,028.0
     - 78.7
   * - S
     - emit
     - 17,229
     - 12
     - 838.3
     - 207.5
   * - S
     - ctl
     - 3,577
     - 0
     - 1,067.1
     - 145.7

The worst port path of each row, the lower of F and S where both have it,
is listed below at the end that was synthesized. A flop row leaves its
driver 312 ps, of which the clock to output delay of a flop with
asynchronous reset takes 80 to 110 ps before sizing, so no flop row has more
than about 10% at its driver. The rst_n and rst_sync_n rows have no timed
path before placement, because the reset tree is timed for recovery and
removal only after it is buffered.

.. list-table::
   :header-rows: 1

   * - row
     - class
     - driver, slack (ps)
     - receiver, slack (ps)
   * - ctl_ingest_enable
     - relay
     - ctl, 336.3
     - ingest, 641.3
   * - ctl_ingest_cfg
     - flop
     - ctl, 186.6
     - ingest, 1,627.0
   * - ctl_ingest_payload_free, ctl_ingest_payload_segments (F)
     - decode
     - ctl, 747.7
     - ingest, 362.8
   * - ctl_ingest_fill_grant
     - flop
     - ctl, 207.5
     - ingest, 495.2
   * - ingest_ctl\_*
     - flop
     - ingest, 203.7
     - ctl, 760.8
   * - ingest_store_cell_en, ingest_store_cell_we
     - decode
     - ingest, 114.3
     - loop, 497.6
   * - ingest_store_row_wdata
     - decode
     - ingest, 78.3
     - loop, 677.5
   * - ingest_store_bank_gate
     - decode
     - ingest, 495.2
     - loop, 792.5
   * - ingest_store\_* (other), ingest_pend_set\_*
     - select
     - ingest, 244.4
     - loop, 960.7
   * - store_cell_rdata
     - ram
     - loop, 540.4
     - ingest, 78.3
   * - ingest_hitbuf\_* (F)
     - decode
     - ingest, 914.0
     - hitbuf, 450.8
   * - walk_store_row_sel (F)
     - decode
     - loop, 471.7
     - hitbuf, 598.0
   * - walk_store_row\_* (F)
     - request
     - loop, 806.4
     - hitbuf, 130.1
   * - hitbuf_walk_ptr_rdata (F)
     - ram
     - hitbuf, 428.6
     - loop, 1,138.6
   * - emit_hitbuf_word\_* (F)
     - decode
     - emit, 425.7
     - hitbuf, 457.7
   * - hitbuf_emit_word_rdata (F)
     - ram
     - hitbuf, 417.7
     - emit, 1,041.4
   * - ctl_pend_gate_en
     - decode
     - ctl, 934.1
     - loop, 827.7
   * - ctl_pend_clear_all, ctl_store_scrub\_*
     - flop
     - ctl, 190.3
     - loop, 1,347.6
   * - store_ctl\_*
     - flop
     - loop, 193.5
     - ctl, 336.3
   * - ctl_walk_frame, ctl_walk_frame_valid
     - flop
     - ctl, 145.7
     - loop, 471.7
   * - walk_ctl\_*
     - flop
     - loop, 178.1
     - ctl, 819.2
   * - walk_emit\_*
     - flop
     - loop, 164.5
     - emit, 555.8
   * - emit_ctl\_*
     - flop
     - emit, 207.5
     - ctl, 747.7
   * - block ports
     - 30% outside
     - ingest 641.3, emit 1,119.4, ctl 368.5
     -

Unit floorplans
^^^^^^^^^^^^^^^

The floorplan sizes the core of a unit as its standard cell area after
synthesis plus the area of its macros in their LEF views, divided by the
core utilization. The LEF area of a fakeram7 macro is 1% (2048x39), 2%
(256x32) and 5% (128x64) above the Liberty area that the synthesis report
gives. The table below is computed from the unit synthesis of revision 21031a6
before the core is snapped to the rows, and the halo column holds the area of
the macros with their halos of 5 um and 2 um. The floorplan of the F loop
gave a core of 127,676 um2.

.. list-table::
   :header-rows: 1

   * - build
     - unit
     - macros
     - macro area (um2)
     - standard cell area (um2)
     - core at 50% (um2)
     - macros with halos (um2)
   * - F
     - loop
     - 16 of 2048x39, 16 of 128x64
     - 59,970
     - 3,934
     - 127,808
     - 93,733
   * - F
     - ingest
     - 24 of 256x32
     - 8,427
     - 999
     - 18,853
     - 20,269
   * - F
     - hitbuf
     - 24 of 2048x39, 8 of 256x32
     - 84,096
     - 793
     - 169,777
     - 130,940
   * - F
     - emit
     - 16 of 2048x39
     - 54,192
     - 2,797
     - 113,977
     - 82,789
   * - S
     - loop
     - 16 of 2048x39, 16 of 128x64
     - 59,970
     - 3,895
     - 127,730
     - 93,733
   * - S
     - ingest
     - 16 of 128x64
     - 5,778
     - 834
     - 13,224
     - 10,945
   * - S
     - emit
     - 12 of 2048x39
     - 40,644
     - 2,364
     - 86,015
     - 62,092

At 50% only hitbuf has a larger core than the loop, by a third, and detailed
routing of the loop already peaks at 21.6 GB of the machine's 23 GB. Its
macros with halos take more area than the whole core of the loop, so no
utilization brings hitbuf down to the loop's die with the halos of the other
units. Packed without gaps and with every halo inside the core, eight columns
of three payload macros and a column of the eight small macros need at least
133,600 um2 (63.5% utilization, aspect ratio 1.96). With side halos of 3 um,
twelve columns of two payload macros above a row of the small macros fit in
122,400 um2, less than the loop's core, and the 6 um channels keep 2 um of
rows beside the platform's 2 um row halo. Neither of these has been run. With
automatic macro placement at 50% and the halos of the other units, the
floorplan of hitbuf placed all 32 macros on a core of 169,627 um2 and a die of
414 um square, against the loop's 359 um, so its routing was not expected to
fit the machine's memory. Its macros are therefore placed by hand, without
halos, on a core of 105,000 um2 (see Layout runs). The halos of ingest take
more than its own core at 50% in F and most of it in S, so ingest is laid out
at 25%.

Layout runs
^^^^^^^^^^^

The ctl units of both builds and the ingest of F are routed on this
revision with every check of the layout report met at both corners (README,
Measured results). ctl needs 2.3 GB and about a quarter of an hour, and the
ingest of F 13.8 GB in detailed routing and 36 minutes in all, now that its
ports are buffered like those of every other unit.

The loop of F is not routed. Its run on 08ddb63 reached detailed routing
with -129.2 ps of WC setup slack after global routing, on the collision
check from ingest_store_cell_en, which this revision removes (Design review,
R8-3). Its detailed routing with 8 threads was killed at 24.4 GB, above the
machine's 23 GB, where an earlier run with 4 threads peaked at 21.3 GB, so
the loop must be laid out with at most 4 threads and nothing else running.

The emit units of both builds place their macros from
``syn/hrl_emit_macros.tcl``, in two rows of back-to-back pairs whose pin
sides face 10 um channels, on a core sized for them (76,000 um2 in F and
57,868 um2 in S). The square core at 50% failed macro placement (MPL-0003),
because two of the 166.6 um macros with halos do not stack in its height.
Both floorplans pass global routing with positive WC setup and hold. The
hitbuf of F places its payload banks in facing column pairs and its pointer
tables at the left edge from ``syn/hrl_hitbuf_macros.tcl``, on a core of
105,000 um2, and passes placement. Neither is routed, and the loop, ingest
and emit of S are not laid out on this revision.
