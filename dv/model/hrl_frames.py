"""Input frame generator for Horley-TCE test cases.

Every generator takes its own random.Random, so a case is reproduced from its
seed alone.
"""

from __future__ import annotations

import math
from dataclasses import dataclass, field

NUM_CHANNELS = 256
NUM_BINS = 64
MAX_HITS = 1024
MAX_SAMPLES = 28
RAW_TIME_MAX = 0xFFF


@dataclass
class InputHit:
    channel: int
    raw_time: int
    samples: list
    fe_flags: int = 0
    count: int | None = None
    reserved: int = 0
    padding: int = 0

    def header(self):
        count = len(self.samples) if self.count is None else self.count
        return (0x1 << 60
                | (self.raw_time & 0xFFF) << 48
                | (self.channel & 0xFF) << 40
                | (self.fe_flags & 0xFF) << 32
                | (count & 0x1F) << 24
                | self.reserved)

    def sample_words(self):
        words = []
        for start in range(0, len(self.samples), 4):
            word = 0
            for slot, sample in enumerate(self.samples[start:start + 4]):
                word |= (sample & 0xFFFF) << (16 * slot)
            words.append(word)
        used = len(self.samples) % 4
        if words and used:
            # the front end zeroes unused slots, this models one that does not
            words[-1] |= self.padding & ~((1 << (16 * used)) - 1)
        return words

    def words(self):
        return [self.header()] + self.sample_words()


@dataclass
class Frame:
    """A frame as a word list. tlast goes on the last word unless last_at says."""

    words: list = field(default_factory=list)
    last_at: int | None = None

    def add_hit(self, hit):
        self.words.extend(hit.words())
        return self

    def add_hits(self, hits):
        for hit in hits:
            self.add_hit(hit)
        return self

    def add_word(self, word):
        self.words.append(word)
        return self

    def beats(self):
        words = self.words if self.words else [0]
        end = len(words) - 1 if self.last_at is None else self.last_at
        return [(word, index == end) for index, word in enumerate(words[:end + 1])]


def frame_of(hits):
    return Frame().add_hits(hits)


def null_frame():
    return Frame(words=[0])


# samples

def sample_count(rng):
    draw = rng.random()
    if draw < 0.05:
        return 1
    if draw < 0.10:
        return MAX_SAMPLES
    if draw < 0.15:
        return rng.randint(1, MAX_SAMPLES)
    return rng.randint(8, 20)


def pulse(rng, count, amplitude=None):
    """Sampled bump with a random height, position and width plus noise."""
    if amplitude is None:
        amplitude = rng.choice([rng.randint(20, 400), rng.randint(400, 4000),
                                rng.randint(4000, 60000)])
    centre = rng.uniform(0, max(count - 1, 0) * 0.6)
    width = rng.uniform(0.8, 3.5)
    samples = []
    for index in range(count):
        value = amplitude * math.exp(-((index - centre) ** 2) / (2 * width * width))
        samples.append(min(0xFFFF, int(value) + rng.randint(0, 4)))
    return samples


def raw_time(rng, time_bin, shift):
    value = (time_bin << shift) | rng.randrange(1 << shift)
    if value > RAW_TIME_MAX:
        raise ValueError(f"bin {time_bin} does not fit the raw time at shift {shift}")
    return value


def make_hit(rng, cell, shift=0, count=None, samples=None):
    channel, time_bin = cell
    if samples is None:
        samples = pulse(rng, sample_count(rng) if count is None else count)
    return InputHit(channel=channel,
                    raw_time=raw_time(rng, time_bin, shift),
                    samples=samples,
                    fe_flags=rng.randrange(256))


def make_hits(rng, cells, shift=0, count=None, shuffle=True):
    hits = [make_hit(rng, cell, shift, count) for cell in cells]
    if shuffle:
        rng.shuffle(hits)
    return hits


# topologies, as cell lists

def in_grid(cell):
    channel, time_bin = cell
    return 0 <= channel < NUM_CHANNELS and 0 <= time_bin < NUM_BINS


def neighbor_graph(cells):
    cells = list(dict.fromkeys(cells))
    cell_set = set(cells)
    graph = {cell: set() for cell in cells}
    for channel, time_bin in cells:
        for dc in (-1, 1):
            for db in (-1, 0, 1):
                other = (channel + dc, time_bin + db)
                if other in cell_set:
                    graph[(channel, time_bin)].add(other)
    return graph


def is_simple_path(cells):
    graph = neighbor_graph(cells)
    if len(graph) != len(cells):
        return False
    edges = sum(len(links) for links in graph.values()) // 2
    if edges != len(cells) - 1 or any(len(links) > 2 for links in graph.values()):
        return False
    return is_connected(graph)


def is_ring(cells):
    graph = neighbor_graph(cells)
    return (len(graph) == len(cells) >= 4
            and all(len(links) == 2 for links in graph.values())
            and is_connected(graph))


def is_connected(graph):
    if not graph:
        return True
    start = next(iter(graph))
    seen = {start}
    todo = [start]
    while todo:
        for other in graph[todo.pop()]:
            if other not in seen:
                seen.add(other)
                todo.append(other)
    return len(seen) == len(graph)


def singleton(channel, time_bin):
    return [(channel, time_bin)]


def straight_track(channel, time_bin, length):
    return [(channel + step, time_bin) for step in range(length)]


def diagonal_track(channel, time_bin, length, slope=1):
    return [(channel + step, time_bin + slope * step) for step in range(length)]


def turn_back(channel, time_bin, out_length, back_length):
    """Track that runs up in channel, bends over two bins and runs back."""
    cells = [(channel + step, time_bin) for step in range(out_length)]
    tip = (channel + out_length, time_bin + 1)
    cells.append(tip)
    cells.extend((tip[0] - 1 - step, time_bin + 2) for step in range(back_length))
    return cells


def ring(channel, time_bin, width=1):
    """Closed loop of 2 * width + 2 cells: two rows joined at both ends."""
    cells = [(channel + step, time_bin) for step in range(width)]
    cells += [(channel + step, time_bin + 2) for step in range(width)]
    cells += [(channel - 1, time_bin + 1), (channel + width, time_bin + 1)]
    return cells


def y_branch(channel, time_bin, stem, arm):
    cells = [(channel + step, time_bin) for step in range(stem)]
    fork = channel + stem - 1
    for step in range(1, arm + 1):
        cells.append((fork + step, time_bin - step))
        cells.append((fork + step, time_bin + step))
    return cells


def block(channel, time_bin, size=2):
    return [(channel + dc, time_bin + db) for dc in range(size) for db in range(size)]


def zigzag(length, start_bin=0):
    """One unbranched cluster snaking across all channels in rows two bins apart."""
    cells = []
    row_bin = start_bin
    forward = True
    while len(cells) < length:
        row = range(1, NUM_CHANNELS - 1)
        if not forward:
            row = reversed(row)
        for channel in row:
            cells.append((channel, row_bin))
            if len(cells) == length:
                return cells
        edge = NUM_CHANNELS - 1 if forward else 0
        cells.append((edge, row_bin + 1))
        row_bin += 2
        forward = not forward
    return cells[:length]


def random_path(rng, length, turn=0.1):
    """Random unbranched track, or None when the draw folds onto itself."""
    channel = rng.randrange(NUM_CHANNELS)
    time_bin = rng.randrange(NUM_BINS)
    direction = rng.choice((-1, 1))
    cells = [(channel, time_bin)]
    while len(cells) < length:
        if rng.random() < turn and len(cells) + 2 <= length:
            # bend over one bin and come back two bins away from the old row
            step = rng.choice((-1, 1))
            channel += direction
            time_bin += step
            cells.append((channel, time_bin))
            direction = -direction
            channel += direction
            time_bin += step
            cells.append((channel, time_bin))
            continue
        channel += direction
        time_bin += rng.choice((-1, 0, 0, 0, 1))
        cells.append((channel, time_bin))
    if all(in_grid(cell) for cell in cells) and is_simple_path(cells):
        return cells
    return None


def translate(cells, channel, time_bin):
    return [(c + channel, b + time_bin) for c, b in cells]


def place(rng, shape, taken, spacing=2, tries=200):
    """Move a shape to a random spot clear of the taken cells."""
    channels = [c for c, _ in shape]
    bins = [b for _, b in shape]
    for _ in range(tries):
        dc = rng.randint(-min(channels), NUM_CHANNELS - 1 - max(channels))
        db = rng.randint(-min(bins), NUM_BINS - 1 - max(bins))
        moved = translate(shape, dc, db)
        if all((c + x, b + y) not in taken
               for c, b in moved
               for x in range(-spacing, spacing + 1)
               for y in range(-spacing, spacing + 1)):
            return moved
    return None


def scattered_singletons(rng, count, taken=None):
    taken = set() if taken is None else taken
    cells = []
    while len(cells) < count:
        cell = (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS))
        if all((cell[0] + x, cell[1] + y) not in taken
               for x in (-1, 0, 1) for y in (-1, 0, 1)):
            cells.append(cell)
            taken.add(cell)
    return cells


def mixed_cells(rng, count, collisions=0.01):
    """Cells of a realistic mix of tracks, blobs and noise hits."""
    cells = []
    while len(cells) < count:
        draw = rng.random()
        if draw < 0.45:
            shape = None
            while shape is None:
                shape = random_path(rng, rng.randint(2, 40), turn=0.05)
        elif draw < 0.55:
            shape = block(0, 0, rng.randint(2, 3))
        elif draw < 0.60:
            shape = y_branch(0, 3, rng.randint(1, 4), rng.randint(1, 4))
        elif draw < 0.63:
            shape = ring(0, 0, rng.randint(1, 4))
        else:
            shape = [(0, 0)]
        channels = [c for c, _ in shape]
        bins = [b for _, b in shape]
        dc = rng.randint(-min(channels), NUM_CHANNELS - 1 - max(channels))
        db = rng.randint(-min(bins), NUM_BINS - 1 - max(bins))
        cells.extend(translate(shape, dc, db))
        if cells and rng.random() < collisions:
            cells.append(rng.choice(cells))
    return cells[:count]


def dense_cells(rng, count, width, height):
    """Count random cells in one patch, so clusters branch and merge."""
    channel = rng.randint(0, NUM_CHANNELS - width)
    time_bin = rng.randint(0, NUM_BINS - height)
    return [(channel + rng.randrange(width), time_bin + rng.randrange(height))
            for _ in range(count)]


def random_frame(rng, count, shift=0, collisions=0.01):
    return frame_of(make_hits(rng, mixed_cells(rng, count, collisions), shift))


# hit order

def entry_at(rng, cells, entry_index, shift=0, count=None):
    """Hits of cells, shuffled, with the hit at entry_index sent last."""
    hits = [make_hit(rng, cell, shift, count) for cell in cells]
    entry = hits.pop(entry_index)
    rng.shuffle(hits)
    return hits + [entry]


# error injections

def with_reserved_bit(hit, bit):
    hit.reserved |= 1 << bit
    return hit


def with_count(hit, count):
    hit.count = count
    return hit


def header_with_tlast(hits, rng, shift=0):
    """Frame whose last word is a lone header."""
    bad = make_hit(rng, (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS)), shift)
    frame = frame_of(hits)
    frame.add_word(bad.header())
    return frame


def cut_inside_hit(hits, rng, shift=0):
    """Frame ending on a sample word before the last hit's last word."""
    bad = make_hit(rng, (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS)),
                   shift, count=rng.randint(9, MAX_SAMPLES))
    frame = frame_of(hits)
    frame.add_hit(bad)
    cut = len(frame.words) - 1 - rng.randint(1, len(bad.sample_words()) - 1)
    frame.last_at = cut
    return frame


def reserved_type(hits_before, hits_after, word_type, rng):
    frame = frame_of(hits_before)
    frame.add_word(word_type << 60 | rng.getrandbits(60))
    frame.add_hits(hits_after)
    return frame


def late_bin_hit(rng, shift=0):
    """Hit whose time bin is 64 or more after the shift."""
    low = NUM_BINS << shift
    if low > RAW_TIME_MAX:
        raise ValueError("every raw time is in range at this shift")
    hit = make_hit(rng, (rng.randrange(NUM_CHANNELS), 0), shift)
    hit.raw_time = rng.randint(low, RAW_TIME_MAX)
    return hit


def overflow_cells(count):
    """Count distinct cells on even channels, so every hit is a singleton."""
    cells = []
    for time_bin in range(0, NUM_BINS, 2):
        for channel in range(0, NUM_CHANNELS, 2):
            cells.append((channel, time_bin))
    return cells[:count]
