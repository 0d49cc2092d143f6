"""Transaction-level reference model of Horley-TCE.

The model reads a list of stimulus items and gives the expected output beats
of every epoch and the expected value of every register read.
"""

from __future__ import annotations

from dataclasses import dataclass, field

import hrl_rate

BUILD_F = "F"
BUILD_S = "S"

NUM_CHANNELS = 256
NUM_BINS = 64
MAX_HITS = 1024
MAX_SAMPLES = 28
DROPPED_MAX = 0xFFFF

TYPE_NULL = 0x0
TYPE_HIT = 0x1
TYPE_CLUSTER = 0xC
TYPE_FRAME = 0xF

MASK32 = 0xFFFF_FFFF
MASK64 = 0xFFFF_FFFF_FFFF_FFFF

HEADER_RESERVED_MASK = (0x7 << 29) | 0xFF_FFFF

# register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_FRAMES_IN = 0x010
REG_FRAMES_OUT = 0x014
REG_HITS_ACCEPTED = 0x018
REG_HITS_DROPPED = 0x01C
REG_COLLISIONS = 0x020
REG_CLUSTERS = 0x024
REG_OVERFLOWS = 0x028
REG_ABORTS = 0x02C
REG_DRAIN_LAST = 0x030
REG_DRAIN_MAX = 0x034

REGISTER_NAMES = {
    REG_ID: "ID",
    REG_VERSION: "VERSION",
    REG_CTRL: "CTRL",
    REG_STATUS: "STATUS",
    REG_FRAMES_IN: "FRAMES_IN",
    REG_FRAMES_OUT: "FRAMES_OUT",
    REG_HITS_ACCEPTED: "HITS_ACCEPTED",
    REG_HITS_DROPPED: "HITS_DROPPED",
    REG_COLLISIONS: "COLLISIONS",
    REG_CLUSTERS: "CLUSTERS",
    REG_OVERFLOWS: "OVERFLOWS",
    REG_ABORTS: "ABORTS",
    REG_DRAIN_LAST: "DRAIN_LAST",
    REG_DRAIN_MAX: "DRAIN_MAX",
}

ID_VALUE = {BUILD_F: 0x4852_4C46, BUILD_S: 0x4852_4C53}
VERSION_VALUE = 0x0001_0000
CTRL_SHIFT_MASK = 0xF
CTRL_POLICY_BIT = 8
STATUS_INIT_BUSY = 0x1
STATUS_MASK = 0x3FF

# STATUS bits that read zero whatever the traffic
STATUS_ALWAYS_ZERO = {BUILD_F: 0x0D0, BUILD_S: 0x0F0}

# these read the same whenever they are read
STEADY_REGISTERS = {REG_ID, REG_VERSION, REG_CTRL}

RESET_MODES = ("FILL", "EMIT", "WALK", "SCRUB", "INIT", "LAST")
INIT_CYCLES = 2048

# a traffic gap or stall that alternates: one idle cycle before every input word, output ready
# in every second cycle
TRAFFIC_ALTERNATE = 101


# stimulus items

@dataclass(frozen=True)
class Beat:
    data: int
    last: bool


@dataclass(frozen=True)
class Write:
    """A register write. A write placed beside the word before it has a lag, the cycles from the
    cycle in which that word is taken to its access phase, so the word still sees the register as
    it was."""
    addr: int
    data: int
    strb: int = 0xF
    lag: int | None = None


@dataclass(frozen=True)
class Quiesce:
    pass


@dataclass
class Read:
    addr: int
    mask: int = MASK32
    expected: int | None = None


@dataclass(frozen=True)
class ErrorRead:
    addr: int


@dataclass
class Reset:
    """A reset, optionally with a register read whose access phase is the first cycle out of it."""
    mode: str
    count: int
    read: int | None = None
    expected: int | None = None


@dataclass(frozen=True)
class Epoch:
    pass


@dataclass(frozen=True)
class Traffic:
    gap: int
    stall: int


@dataclass(frozen=True)
class Stall:
    cycles: int


@dataclass(frozen=True)
class Throughput:
    beats: int
    max_cycles: int


@dataclass
class Rate:
    """Rate window over frames first+1 to last, counted from the item on."""
    first: int
    last: int
    words: int | None = None
    beats: int | None = None
    span: int | None = None
    limit: str = ""


class Stimulus:
    """Ordered list of stimulus items, built by the test cases."""

    def __init__(self):
        self.items = []
        self._reset_pending = False

    def beats(self, beats):
        for data, last in beats:
            self.items.append(Beat(data & MASK64, bool(last)))

    def frame(self, frame):
        self.beats(frame.beats())

    def frames(self, frames):
        for frame in frames:
            self.frame(frame)

    def write(self, addr, data, strb=0xF):
        self._check_no_reset("write")
        self.items.append(Write(addr, data & MASK32, strb & 0xF))

    def write_beside_word(self, addr, data, lag, strb=0xF):
        """A write whose access phase is lag cycles (0 or 1) after the cycle in which the word
        before it is taken. The case must leave the input ready for that word, so that it is taken
        in the cycle it is offered."""
        self._check_no_reset("write")
        if not self.items or not isinstance(self.items[-1], Beat) or lag not in (0, 1):
            raise ValueError("a write beside a word follows the word, with a lag of 0 or 1")
        self.items.append(Write(addr, data & MASK32, strb & 0xF, lag))

    def quiesce(self):
        self._check_no_reset("quiesce")
        self.items.append(Quiesce())

    def read(self, addr, mask=MASK32):
        self._check_no_reset("read")
        self.items.append(Read(addr, mask))

    def error(self, addr):
        self._check_no_reset("error read")
        self.items.append(ErrorRead(addr))

    def reset(self, mode, count, read=None):
        if mode not in RESET_MODES:
            raise ValueError(f"unknown reset mode {mode}")
        self.items.append(Reset(mode, count, read))
        self._reset_pending = True

    def epoch(self):
        self.items.append(Epoch())
        self._reset_pending = False

    def traffic(self, gap, stall):
        """Input gap and output stall in percent, or TRAFFIC_ALTERNATE, from here to the epoch
        end."""
        self.items.append(Traffic(gap, stall))

    def stall(self, cycles):
        self._check_no_reset("output stall")
        self.items.append(Stall(cycles))

    def throughput(self, beats, max_cycles):
        self._check_no_reset("throughput check")
        self.items.append(Throughput(beats, max_cycles))

    def rate(self, first, last):
        self._check_no_reset("rate window")
        self.items.append(Rate(first, last))

    def _check_no_reset(self, what):
        # lines between X and P may be skipped, so only beats may go there
        if self._reset_pending:
            raise ValueError(f"{what} between a reset and the next epoch")


# frame parsing

@dataclass
class Hit:
    number: int
    channel: int
    bin: int
    words: list
    charge: int
    peak: int
    collision: bool = False

    @property
    def cell(self):
        return (self.channel, self.bin)


@dataclass
class FrameResult:
    sequence: int
    tbin_shift: int
    hits: list = field(default_factory=list)
    dropped: int = 0
    overflow: bool = False
    abort: bool = False
    format_error: bool = False
    clusters: list = field(default_factory=list)
    committed: int = 0
    first_stored: int | None = None
    input_words: int = 0

    @property
    def accepted(self):
        return 0 if self.abort else len(self.hits)


def header_fields(word):
    return {
        "type": (word >> 60) & 0xF,
        "raw_time": (word >> 48) & 0xFFF,
        "channel": (word >> 40) & 0xFF,
        "fe_flags": (word >> 32) & 0xFF,
        "count": (word >> 24) & 0x1F,
        "reserved": word & HEADER_RESERVED_MASK,
    }


def samples_of(sample_words, count):
    samples = []
    for word in sample_words:
        for slot in range(4):
            samples.append((word >> (16 * slot)) & 0xFFFF)
    return samples[:count]


def parse_frame(beats, tbin_shift, ovf_drop, sequence=0):
    """Parse the beats of one frame, the last of which carries tlast."""
    result = FrameResult(sequence=sequence, tbin_shift=tbin_shift, input_words=len(beats))
    headers = 0
    complete = 0
    index = 0

    while index < len(beats):
        word, last = beats[index]
        word_type = (word >> 60) & 0xF

        if word_type == TYPE_NULL:
            index += 1
            continue

        if word_type != TYPE_HIT:
            result.abort = True
            result.format_error = True
            break

        headers += 1
        fields = header_fields(word)
        count = fields["count"]

        # checks in the order of the format table
        if count == 0 or count > MAX_SAMPLES:
            result.abort = True
            result.format_error = True
            break

        if last:
            result.format_error = True
            result.dropped += 1
            break

        time_bin = fields["raw_time"] >> tbin_shift
        bad_header = (fields["reserved"] != 0
                      or fields["channel"] >= NUM_CHANNELS
                      or time_bin >= NUM_BINS)

        # the payload takes the frame from the first header that passes rows 1 to 5, even when
        # tlast cuts that hit short
        if not bad_header and result.first_stored is None:
            result.first_stored = index

        sample_count = (count + 3) // 4
        hit_beats = beats[index + 1:index + 1 + sample_count]
        cut = any(hit_last for _, hit_last in hit_beats[:-1])
        if len(hit_beats) < sample_count or cut:
            # tlast inside the hit: the frame ends on that word
            result.format_error = True
            result.dropped += 1
            break

        index += 1 + sample_count

        if bad_header:
            result.format_error = True
            result.dropped += 1
            continue

        complete += 1
        if complete > MAX_HITS:
            result.overflow = True
            if ovf_drop:
                result.abort = True
                break
            result.dropped += 1
            continue

        sample_words = [hit_word for hit_word, _ in hit_beats]
        samples = samples_of(sample_words, count)
        result.hits.append(Hit(
            number=complete - 1,
            channel=fields["channel"],
            bin=time_bin,
            words=[word] + sample_words,
            charge=sum(samples),
            peak=max(samples),
        ))

    result.committed = len(result.hits)
    if result.abort:
        result.dropped = headers
        result.hits = []

    # the field holds at its top instead of wrapping
    result.dropped = min(result.dropped, DROPPED_MAX)
    return result


# walk order

def neighbor_cells(cell):
    channel, time_bin = cell
    order = [
        (channel + 1, time_bin),
        (channel + 1, time_bin - 1),
        (channel + 1, time_bin + 1),
        (channel - 1, time_bin),
        (channel - 1, time_bin - 1),
        (channel - 1, time_bin + 1),
    ]
    return [(c, b) for c, b in order
            if 0 <= c < NUM_CHANNELS and 0 <= b < NUM_BINS]


def mark_collisions(hits):
    owner = {}
    for hit in hits:
        if hit.cell in owner:
            hit.collision = True
        else:
            hit.collision = False
            owner[hit.cell] = hit.number
    return owner


def walk_order(hits):
    """Clusters of a frame as lists of hit numbers, in output order."""
    owner = mark_collisions(hits)
    by_number = {hit.number: hit for hit in hits}
    pending = set(by_number)

    def pending_cells(number):
        cells = []
        for cell in neighbor_cells(by_number[number].cell):
            if owner.get(cell) in pending:
                cells.append(cell)
        return cells

    def follow(start, chain):
        current = start
        while True:
            cells = pending_cells(current)
            if not cells:
                return
            current = owner[cells[0]]
            pending.remove(current)
            chain.append(current)

    clusters = []
    while pending:
        entry = max(pending)
        pending.remove(entry)
        if by_number[entry].collision:
            clusters.append([entry])
            continue

        cells = pending_cells(entry)
        return_cell = cells[1] if len(cells) > 1 else None

        first = [entry]
        follow(entry, first)

        second = []
        if return_cell is not None and owner[return_cell] in pending:
            start = owner[return_cell]
            pending.remove(start)
            second.append(start)
            follow(start, second)

        clusters.append(list(reversed(first)) + second)
    return clusters


# records

def cluster_record(hits):
    channels = [hit.channel for hit in hits]
    bins = [hit.bin for hit in hits]
    charge = sum(hit.charge for hit in hits)
    channel_min, channel_max = min(channels), max(channels)
    bin_min, bin_max = min(bins), max(bins)
    if charge == 0:
        channel_centroid = 32 * (channel_min + channel_max)
        bin_centroid = 32 * (bin_min + bin_max)
    else:
        channel_centroid = 64 * sum(h.charge * h.channel for h in hits) // charge
        bin_centroid = 64 * sum(h.charge * h.bin for h in hits) // charge
    collision = len(hits) == 1 and hits[0].collision
    frame_edge = any(b in (0, NUM_BINS - 1) for b in bins)

    word0 = (TYPE_CLUSTER << 60
             | int(collision) << 59
             | int(frame_edge) << 58
             | channel_min << 48
             | channel_max << 40
             | bin_min << 34
             | bin_max << 28
             | len(hits) << 16
             | max(hit.peak for hit in hits))
    word1 = charge << 32 | channel_centroid << 16 | bin_centroid
    return word0, word1


def frame_record(result, first_after_reset):
    word0 = (TYPE_FRAME << 60
             | int(result.overflow) << 59
             | int(result.abort) << 58
             | int(result.format_error) << 57
             | int(first_after_reset) << 56
             | result.tbin_shift << 48
             | (result.sequence & 0xFFFF) << 32
             | result.accepted << 16
             | result.dropped)
    word1 = (len(result.clusters) & 0xFFFF) << 48
    return word0, word1


def record_beats(words, build, last):
    """Beats of a two-word record, tlast on its final beat when last."""
    if build == BUILD_F:
        beats = [(words[0], False), (words[1], False)]
    else:
        beats = []
        for word in words:
            beats.append(((word >> 32) & MASK32, False))
            beats.append((word & MASK32, False))
    if last:
        beats[-1] = (beats[-1][0], True)
    return beats


def frame_output(result, build, first_after_reset):
    by_number = {hit.number: hit for hit in result.hits}
    beats = []
    for cluster in result.clusters:
        hits = [by_number[number] for number in cluster]
        if build == BUILD_F:
            for hit in hits:
                beats.extend((word, False) for word in hit.words)
        beats.extend(record_beats(cluster_record(hits), build, last=False))
    beats.extend(record_beats(frame_record(result, first_after_reset), build,
                              last=True))
    return beats


def process_frame(beats, tbin_shift, ovf_drop, sequence):
    result = parse_frame(beats, tbin_shift, ovf_drop, sequence)
    result.clusters = walk_order(result.hits)
    return result


# block model

class Registers:

    def __init__(self, build):
        self.build = build
        self.ctrl = 0
        self.frames_in = 0
        self.frames_out = 0
        self.hits_accepted = 0
        self.hits_dropped = 0
        self.collisions = 0
        self.clusters = 0
        self.overflows = 0
        self.aborts = 0
        self.drain_last = 0
        # one value per outcome still possible, see drain_max_write
        self.drain_max = [0]

    @property
    def tbin_shift(self):
        return self.ctrl & CTRL_SHIFT_MASK

    @property
    def ovf_drop(self):
        return bool((self.ctrl >> CTRL_POLICY_BIT) & 1)

    def write(self, addr, data, strb):
        addr &= ~0x3
        if addr == REG_CTRL:
            lanes = 0
            for lane in range(4):
                if (strb >> lane) & 1:
                    lanes |= 0xFF << (8 * lane)
            value = (self.ctrl & ~lanes) | (data & lanes)
            self.ctrl = value & (CTRL_SHIFT_MASK | 1 << CTRL_POLICY_BIT)
        elif addr == REG_DRAIN_MAX:
            self.drain_max = [0]

    def drain_max_write(self, unsettled):
        """A DRAIN_MAX write under traffic, with the drains of the frames that may still walk.

        Their walks end after the write or before it, in frame order, so the register keeps the
        drains of some last part of them. Each such part gives one possible value.
        """
        self.drain_max = [max(unsettled[start:], default=0)
                          for start in range(len(unsettled) + 1)]

    def drain_max_mask(self):
        """Bits of DRAIN_MAX that every possible value agrees on."""
        mask = MASK32
        for value in self.drain_max[1:]:
            mask &= ~(value ^ self.drain_max[0])
        return mask

    def read(self, addr):
        addr &= ~0x3
        values = {
            REG_ID: ID_VALUE[self.build],
            REG_VERSION: VERSION_VALUE,
            REG_CTRL: self.ctrl,
            REG_STATUS: 0,
            REG_FRAMES_IN: self.frames_in,
            REG_FRAMES_OUT: self.frames_out,
            REG_HITS_ACCEPTED: self.hits_accepted,
            REG_HITS_DROPPED: self.hits_dropped,
            REG_COLLISIONS: self.collisions,
            REG_CLUSTERS: self.clusters,
            REG_OVERFLOWS: self.overflows,
            REG_ABORTS: self.aborts,
            REG_DRAIN_LAST: self.drain_last,
            REG_DRAIN_MAX: self.drain_max[0],
        }
        return values[addr] & MASK32

    def count_frame(self, result):
        self.frames_in += 1
        self.frames_out += 1
        self.hits_accepted += result.accepted
        self.hits_dropped += result.dropped
        self.clusters += len(result.clusters)
        by_number = {hit.number: hit for hit in result.hits}
        self.collisions += sum(
            1 for cluster in result.clusters
            if len(cluster) == 1 and by_number[cluster[0]].collision)
        self.overflows += int(result.overflow)
        self.aborts += int(result.abort)
        drain = 5 * result.accepted + 1
        self.drain_last = drain
        self.drain_max = [max(value, drain) for value in self.drain_max]
        for name in ("frames_in", "frames_out", "hits_accepted",
                     "hits_dropped", "collisions", "clusters", "overflows",
                     "aborts"):
            setattr(self, name, getattr(self, name) & MASK32)


def is_mapped(addr):
    return (addr & ~0x3) in REGISTER_NAMES


def first_cycle_value(build, addr):
    """A read in the first cycle out of reset sees every register at its reset value, and STATUS
    with INIT_BUSY set and the busy bits clear. An unmapped word reads zero."""
    if not is_mapped(addr):
        return 0
    value = Registers(build).read(addr)
    if (addr & ~0x3) == REG_STATUS:
        value |= STATUS_INIT_BUSY
    return value


class Model:
    """Runs a stimulus through the block, one epoch per reset."""

    def __init__(self, build):
        if build not in (BUILD_F, BUILD_S):
            raise ValueError(f"unknown build {build}")
        self.build = build
        self.epochs = []
        self.frames = []
        self.rates = []
        self._start_epoch()

    def _start_epoch(self):
        self.registers = Registers(self.build)
        self.beats_out = []
        self.frame_results = []
        self.epochs.append(self.beats_out)
        self.frames.append(self.frame_results)
        self.sequence = 0
        self.pending_beats = []
        self.frame_config = None
        self.seen_beat = False
        self.quiet = True
        # frames before this index have left the block, so their walks are over
        self.settled = 0
        self.beats_in = 0
        self.frame_ends = []
        self.reset_mark = None

    def run(self, items):
        for item in items:
            self.step(item)
        self.finish()
        return self

    def finish(self):
        """Fill in the bound of every rate window from the ideal schedule."""
        for item, epoch, frames_before, beats_before in self.rates:
            results = self.frames[epoch][frames_before:]
            beats = self.epochs[epoch][beats_before:]
            costs = hrl_rate.frame_costs(results, beats)
            bound = hrl_rate.rate_bound(costs, item.first, item.last)
            item.words = bound.words
            item.beats = bound.beats
            item.span = bound.span
            item.limit = bound.limit

    def step(self, item):
        if isinstance(item, Beat):
            self._beat(item)
        elif isinstance(item, Write):
            if is_mapped(item.addr):
                self.registers.write(item.addr, item.data, item.strb)
            if (item.addr & ~0x3) == REG_DRAIN_MAX and not self.quiet:
                self.registers.drain_max_write(
                    [5 * result.accepted + 1 for result in self.frame_results[self.settled:]])
        elif isinstance(item, Quiesce):
            if self.pending_beats:
                raise ValueError("quiesce inside a frame")
            self.quiet = True
            self.settled = len(self.frame_results)
        elif isinstance(item, Read):
            item.expected = self._read(item)
        elif isinstance(item, ErrorRead):
            if is_mapped(item.addr):
                raise ValueError(f"error read of mapped address {item.addr:03x}")
        elif isinstance(item, (Traffic, Stall, Throughput)):
            pass
        elif isinstance(item, Rate):
            if self.pending_beats:
                raise ValueError("rate window opened inside a frame")
            self.rates.append((item, len(self.epochs) - 1, len(self.frame_results),
                               len(self.beats_out)))
        elif isinstance(item, Reset):
            self.reset_mark = (item, self.beats_in, len(self.beats_out),
                               len(self.frame_results))
            if item.read is not None:
                item.expected = first_cycle_value(self.build, item.read)
        elif isinstance(item, Epoch):
            self._check_trigger()
            self._start_epoch()
        else:
            raise TypeError(f"unknown stimulus item {item!r}")

    def _beat(self, item):
        if not self.pending_beats:
            self.frame_config = (self.registers.tbin_shift,
                                 self.registers.ovf_drop)
        self.pending_beats.append((item.data, item.last))
        self.beats_in += 1
        self.seen_beat = True
        self.quiet = False
        if item.last:
            shift, ovf_drop = self.frame_config
            result = process_frame(self.pending_beats, shift, ovf_drop,
                                   self.sequence & 0xFFFF)
            first_after_reset = self.sequence == 0
            self.beats_out.extend(
                frame_output(result, self.build, first_after_reset))
            self.registers.count_frame(result)
            self.frame_results.append(result)
            self.frame_ends.append(self.beats_in)
            self.sequence += 1
            self.pending_beats = []

    def _check_trigger(self):
        """Make sure the reset of this epoch fires, or the testbench waits forever."""
        if self.reset_mark is None:
            raise ValueError("epoch start without a reset")
        reset, beats_in, beats_out, frames_done = self.reset_mark
        goal = beats_in + reset.count
        later = [(result, end)
                 for result, end in zip(self.frame_results[frames_done:],
                                        self.frame_ends[frames_done:])
                 if end >= goal]
        if reset.mode == "FILL":
            fires = self.beats_in >= goal
        elif reset.mode == "EMIT":
            fires = len(self.beats_out) - beats_out >= reset.count
        elif reset.mode == "WALK":
            fires = any(result.accepted for result, _ in later)
        elif reset.mode == "SCRUB":
            fires = any(result.abort and result.committed for result, _ in later)
        elif reset.mode == "LAST":
            fires = any(end > beats_in for end in self.frame_ends[frames_done:])
        else:
            fires = reset.count < INIT_CYCLES
        if not fires:
            raise ValueError(f"reset {reset.mode} {reset.count} cannot fire")

    def _read(self, item):
        addr = item.addr & ~0x3
        if addr not in REGISTER_NAMES:
            raise ValueError(f"read of unmapped address {item.addr:03x}")
        if addr not in STEADY_REGISTERS and not self.quiet and not self._fixed_read(item):
            raise ValueError(
                f"read of {REGISTER_NAMES[addr]} without a quiesce after traffic")
        if addr == REG_STATUS:
            item.mask &= STATUS_MASK
            if not self.seen_beat:
                # INIT may still run when nothing has passed since reset
                item.mask &= ~STATUS_INIT_BUSY
        if addr == REG_DRAIN_MAX:
            item.mask &= self.registers.drain_max_mask()
        return self.registers.read(addr) & item.mask

    def _fixed_read(self, item):
        """A STATUS read under traffic, masked to bits that read zero at every time."""
        mask = item.mask & STATUS_MASK
        return ((item.addr & ~0x3) == REG_STATUS and mask != 0
                and (mask & ~STATUS_ALWAYS_ZERO[self.build]) == 0)


# text files

def format_stimulus(items):
    lines = []
    for item in items:
        if isinstance(item, Beat):
            lines.append(f"D {item.data:016x} {int(item.last)}")
        elif isinstance(item, Write) and item.lag is not None:
            lines.append(f"K {item.addr:03x} {item.data:08x} {item.strb:x} {item.lag}")
        elif isinstance(item, Write):
            lines.append(f"W {item.addr:03x} {item.data:08x} {item.strb:x}")
        elif isinstance(item, Quiesce):
            lines.append("Q")
        elif isinstance(item, Read):
            if item.expected is None:
                raise ValueError("read without an expected value")
            lines.append(f"R {item.addr:03x} {item.expected:08x} {item.mask:08x}")
        elif isinstance(item, ErrorRead):
            lines.append(f"E {item.addr:03x}")
        elif isinstance(item, Reset) and item.read is not None:
            if item.expected is None:
                raise ValueError("reset read without an expected value")
            lines.append(f"X {item.mode} {item.count} {item.read:03x} {item.expected:08x}")
        elif isinstance(item, Reset):
            lines.append(f"X {item.mode} {item.count}")
        elif isinstance(item, Epoch):
            lines.append("P")
        elif isinstance(item, Traffic):
            lines.append(f"G {item.gap} {item.stall}")
        elif isinstance(item, Stall):
            lines.append(f"S {item.cycles}")
        elif isinstance(item, Throughput):
            lines.append(f"T {item.beats} {item.max_cycles}")
        elif isinstance(item, Rate):
            if item.span is None:
                raise ValueError("rate window without a bound")
            lines.append(f"M {item.first} {item.last} {item.words} {item.beats} "
                         f"{item.span} {item.limit}")
    return "\n".join(lines) + "\n"


def format_expected(epochs, build):
    digits = 16 if build == BUILD_F else 8
    lines = []
    for number, beats in enumerate(epochs):
        if number:
            lines.append("P")
        for data, last in beats:
            lines.append(f"B {data:0{digits}x} {int(last)}")
    return "\n".join(lines) + "\n"


def parse_stimulus(text):
    items = []
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        kind = fields[0]
        if kind == "D":
            items.append(Beat(int(fields[1], 16), fields[2] == "1"))
        elif kind == "W":
            items.append(Write(int(fields[1], 16), int(fields[2], 16),
                               int(fields[3], 16)))
        elif kind == "K":
            items.append(Write(int(fields[1], 16), int(fields[2], 16), int(fields[3], 16),
                               int(fields[4])))
        elif kind == "Q":
            items.append(Quiesce())
        elif kind == "R":
            items.append(Read(int(fields[1], 16), int(fields[3], 16),
                              int(fields[2], 16)))
        elif kind == "E":
            items.append(ErrorRead(int(fields[1], 16)))
        elif kind == "X" and len(fields) == 5:
            items.append(Reset(fields[1], int(fields[2]), int(fields[3], 16),
                               int(fields[4], 16)))
        elif kind == "X":
            items.append(Reset(fields[1], int(fields[2])))
        elif kind == "P":
            items.append(Epoch())
        elif kind == "G":
            items.append(Traffic(int(fields[1]), int(fields[2])))
        elif kind == "S":
            items.append(Stall(int(fields[1])))
        elif kind == "T":
            items.append(Throughput(int(fields[1]), int(fields[2])))
        elif kind == "M":
            items.append(Rate(int(fields[1]), int(fields[2]), int(fields[3]),
                              int(fields[4]), int(fields[5]), fields[6]))
        else:
            raise ValueError(f"unknown stimulus line: {line}")
    return items


def format_frames(frames, build):
    """Per frame, the index within the frame of its first input word stored in the payload (-1
    for none or in S), the counts and flags that the registers add up, and whether its context is
    scrubbed. Then one line per cluster record with the epoch beat index of its last beat and its
    COLLISION bit."""
    record_beats_per_word = 1 if build == BUILD_F else 2
    lines = []
    for number, results in enumerate(frames):
        if number:
            lines.append("P")
        beat = 0
        for result in results:
            stored = result.first_stored
            if build != BUILD_F or stored is None:
                stored = -1
            scrub = result.abort and result.committed > 0
            lines.append(f"F {stored} {result.accepted} {result.dropped} {int(result.overflow)}"
                         f" {int(result.abort)} {int(scrub)}")
            by_number = {hit.number: hit for hit in result.hits}
            for cluster in result.clusters:
                hits = [by_number[number] for number in cluster]
                if build == BUILD_F:
                    beat += sum(len(hit.words) for hit in hits)
                beat += 2 * record_beats_per_word
                collision = len(hits) == 1 and hits[0].collision
                lines.append(f"C {beat - 1} {int(collision)}")
            beat += 2 * record_beats_per_word
    return "\n".join(lines) + "\n"


def parse_beats(text):
    """Beats of an expected.txt or out.txt, one list per epoch."""
    epochs = [[]]
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "P":
            epochs.append([])
        elif fields[0] == "B":
            epochs[-1].append((int(fields[1], 16), fields[2] == "1"))
        else:
            raise ValueError(f"unknown output line: {line}")
    return epochs


def run_model(items, build):
    """Fill in the reads of items and return the expected beats per epoch."""
    model = Model(build).run(items)
    return model.epochs
