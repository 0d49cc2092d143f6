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

Both builds come from one RTL. The parameter ``BUILD`` of ``hrl_top`` selects
F (full hits in end-to-end order with a trailer per cluster, 64-bit output)
or S (cluster records only, 32-bit output, without payload slots, pointer
tables or ID stacks). The file lists are ``rtl/hrl_f.f`` and ``rtl/hrl_s.f``.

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
     - F only: three payload slots of 8,192 words and, per context, the
       pointer table (start word and length of every hit)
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
     - emission buffers (ID stack, record RAM), cluster accumulation,
       centroid divider, payload streaming, records and output stream
   * - hrl_ctl
     - hrl_ctl*.sv
     - frame sequencing of contexts, emission buffers and payload slots,
       scrub requests, clock gate enables, drain measurement, APB4
       registers and counters

RAMs, clock gates and the reset synchronizer sit behind ``hrl_ram_sp``,
``hrl_clkgate`` and ``hrl_reset_sync``.

Frame flow
----------

A frame's storage has three parts with separate lifetimes. The frame context
(cell banks, hit table, pending register and, in F, the pointer table) is
written by fill and emptied by the walk. The emission buffer (ID stack and
record RAM) is written by the walk side of emit and read by the emitter. The
payload slot (F) is written by ingest and read by the emitter. Frame k uses
frame context k mod 2, emission buffer k mod 2 and payload slot k mod 3.
Because the frame context is released when its walk ends, the fill of frame
k+2 overlaps the emission of frame k, and a cluster that the ID stack holds
back never stalls the input.

Ingest is split into a parse stage and a commit stage joined by a commit
queue. Parsing needs only a free payload slot and room in the queue. Commits
need the frame context, which is free once the walk of frame k-2 has ended.
This departs from the plan, in which fill started only with a free context.
At W = 5n the walk of frame k ends a few cycles after the fill of frame k+1,
so the fill of frame k+2 would wait for it every second frame and a source
that never pauses would back up without limit. With the queue, the parse
stage runs ahead by a few hits, and the commit stage, at one hit per two
cycles, catches up within the frame.

.. list-table::
   :header-rows: 1

   * - step
     - starts when
     - ends when
   * - parse k
     - payload slot k mod 3 is free (emission k-3 ended) and the queue has
       room
     - tlast accepted
   * - commit k
     - frame context k mod 2 is free (walk k-2 ended)
     - frame-end token committed, every cell and pend write done
   * - walk k
     - commit k ended (and scrub, if aborted), encoder settled, walk k-1
       ended, emission buffer k mod 2 free (emission k-2 ended)
     - n slots done, the context is free
   * - emission k
     - walk k started and emission k-1 ended
     - the last beat of frame k's frame record is taken

Every dependency points to an earlier frame, so the flow cannot deadlock and
frames leave in arrival order. The walk never waits for the emitter once it
has started, because the ID stack and record RAM hold a whole frame.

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

After reset, INIT clears all 16 banks in parallel over 2,048 cycles. An
aborted frame is scrubbed by replaying its hit table rows and clearing each
non-collision cell, one row per cycle. Its pending register is cleared at
once, and the frame then passes the walk as a frame of zero hits, so its
frame record leaves in order.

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
       (c+1, b+1), (c-1, b), (c-1, b-1), (c-1, b+1); at an entry, the second
       one loads the return register
   * - C3
     - choose the next hit (neighbor, then the return hit if still pending,
       then the encoder candidate after its re-check) and read its hit table
       and pointer table rows
   * - C4
     - load the next hit's row; pass h to emit

Cells outside the channel and bin range are never accessed, so the search
never wraps. A collision hit touches no bank and is a singleton. A hit costs
at most seven cell accesses. When the last hit of a frame is visited and the
next frame is ready, C3 of that slot reads the next frame's entry from the
other context, so consecutive walks have no gap. The frame context is
released in the cycle after the last slot, 5n cycles after the first.

Emit
----

An emission buffer holds one frame for the emitter. Its ID stack has 2,048
entries, one per hit and one header per cluster. At a cluster's entry the
walk side reserves the header, then writes the entry and the first side
upward after it. When the first side ends, the header receives its length and
whether a second side follows. The emitter reads the first side backward and
the second side forward as the walk writes it, so a cluster runs from one end
to the other and consecutive hits are neighbors. Each entry holds the hit's
payload start and length, so the emitter reads only the ID stack and the
payload slot, at one word per cycle.

The walk side also accumulates each cluster (count, charge, peak, extents,
sum(q*c), sum(q*b), flags) and feeds a pipelined restoring divider, one
quotient bit per stage, for both centroids. Records go to the buffer's record
RAM in cluster order. The walk writes the buffer that the emitter may be
reading, so the single-port RAMs give the write priority and the emitter
reads ahead through a small FIFO.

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
     - one word per cycle while a payload slot, queue room and a context
       are available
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
     - 1,024 x 17
     - F
   * - payload slot
     - 3
     - 8,192 x 64
     - F
   * - ID stack
     - 2
     - 2,048 x 18
     - F
   * - record RAM
     - 2
     - 1,024 x 128
     - both

Clock, reset and power
----------------------

The block has one clock and one active-low asynchronous reset, released
through a two-flop synchronizer. APB4 runs on the same clock. The flops of
each frame context's pending register and encoder sit behind their own clock
gate, enabled while the context holds a frame and in the cycle its fill is
granted. Pipeline flops load only when their stage holds valid data, and a
RAM is enabled only on an access.
