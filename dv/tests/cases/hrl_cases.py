"""Named top-level test cases. Each function builds the stimulus of one case."""

import random

import hrl_frames as frames
from hrl_frames import MAX_HITS, frame_of, make_hit, make_hits, null_frame
from hrl_model import (MASK32, process_frame, REG_ABORTS, REG_CLUSTERS, REG_COLLISIONS,
                       REG_CTRL, REG_DRAIN_LAST, REG_DRAIN_MAX,
                       REG_FRAMES_IN, REG_FRAMES_OUT, REG_HITS_ACCEPTED,
                       REG_HITS_DROPPED, REG_ID, REG_OVERFLOWS, REG_STATUS,
                       REG_VERSION, Stimulus)

CASES = {}
BUILD_ONLY = {}
LONG_CASES = {"random_mix", "corners", "sequence_wrap"}

ALL_REGISTERS = (REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_FRAMES_IN,
                 REG_FRAMES_OUT, REG_HITS_ACCEPTED, REG_HITS_DROPPED,
                 REG_COLLISIONS, REG_CLUSTERS, REG_OVERFLOWS, REG_ABORTS,
                 REG_DRAIN_LAST, REG_DRAIN_MAX)

POLICY_DROP = 1 << 8


def case(function):
    if function.__name__ in CASES:
        raise ValueError(f"case {function.__name__} defined twice")
    CASES[function.__name__] = function
    return function


def only(build):
    def register(function):
        BUILD_ONLY[function.__name__] = build
        return case(function)
    return register


def check_registers(stim):
    stim.quiesce()
    for addr in ALL_REGISTERS:
        stim.read(addr)


def normal_frame(rng, count, shift=0):
    return frames.random_frame(rng, count, shift)


@case
def smoke(build):
    rng = random.Random(1)
    stim = Stimulus()
    track = frames.straight_track(20, 10, 4) + [(60, 30)]
    stim.frame(frame_of(make_hits(rng, track)))
    cells = frames.block(100, 40) + [(100, 40)]
    stim.frame(frame_of(make_hits(rng, cells)))
    stim.frame(null_frame())
    check_registers(stim)
    return stim


@case
def record_mix(build):
    rng = random.Random(27)
    stim = Stimulus()

    # the first record after reset is a multi-hit cluster with fractional centroids
    track = frames.diagonal_track(150, 40, 6)
    hits = make_hits(rng, [(20, 5), (200, 10), (255, 63)] + track[1:])
    stim.frame(frame_of(hits + [make_hit(rng, track[0])]))

    stim.frame(frame_of(make_hits(rng, [(0, 0), (3, 60), (90, 33), (254, 1), (128, 62)])))
    cells = (frames.block(30, 50) + [(31, 51)] + frames.ring(100, 20, 2)
             + frames.y_branch(180, 30, 2, 2) + frames.turn_back(60, 5, 4, 3))
    stim.frame(frame_of(make_hits(rng, cells)))

    # zero and full-scale charge
    zero = [frames.InputHit(channel=c, raw_time=b, samples=[0] * 5)
            for c, b in frames.straight_track(70, 8, 3)]
    full = [frames.InputHit(channel=c, raw_time=b, samples=[0xFFFF] * 28)
            for c, b in frames.diagonal_track(240, 50, 3)]
    stim.frame(frame_of(zero + full))
    stim.frame(null_frame())

    # a collision hit as the first entry, then dropped hits
    stim.frame(frame_of([make_hit(rng, cell) for cell in [(10, 10), (11, 10), (10, 10)]]))
    hits = make_hits(rng, frames.straight_track(40, 20, 4))
    hits.insert(2, frames.with_reserved_bit(make_hit(rng, (45, 20)), 30))
    hits.append(frames.late_bin_hit(rng))
    stim.frame(frame_of(hits))

    stim.frame(normal_frame(rng, 60))
    stim.write(REG_CTRL, 1)
    stim.frame(normal_frame(rng, 20, shift=1))
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


@case
def random_mix(build):
    rng = random.Random(2)
    stim = Stimulus()
    for index in range(40):
        if index == 20:
            stim.write(REG_CTRL, 2)
        shift = 2 if index >= 20 else 0
        count = rng.choice([1, rng.randint(1, 64), rng.randint(64, 512),
                            rng.randint(512, 1024), 1024])
        stim.frame(normal_frame(rng, count, shift))
    check_registers(stim)
    return stim


@case
def topologies(build):
    rng = random.Random(3)
    stim = Stimulus()
    shapes = [
        frames.singleton(0, 0),
        frames.straight_track(0, 0, 12),
        frames.diagonal_track(0, 0, 10),
        frames.diagonal_track(0, 20, 10, slope=-1),
        frames.turn_back(0, 0, 5, 4),
        frames.turn_back(0, 0, 2, 6),
        frames.ring(0, 0, 1),
        frames.ring(0, 0, 2),
        frames.ring(0, 0, 5),
        frames.y_branch(0, 5, 3, 3),
        frames.y_branch(0, 5, 1, 2),
        frames.block(0, 0, 2),
        frames.block(0, 0, 3),
    ]

    # each shape alone, entered at every hit in turn for the small ones
    for shape in shapes:
        for entry in range(min(len(shape), 6)):
            moved = frames.place(rng, shape, set())
            stim.frame(frame_of(frames.entry_at(rng, moved, entry)))

    # collisions inside shapes
    for shape in shapes[1:6]:
        moved = frames.place(rng, shape, set())
        cells = moved + [rng.choice(moved)] + [rng.choice(moved)]
        stim.frame(frame_of(make_hits(rng, cells)))

    # several shapes per frame, random order
    for _ in range(12):
        taken = set()
        cells = []
        for shape in rng.sample(shapes, 6):
            moved = frames.place(rng, shape, taken)
            if moved:
                taken.update(moved)
                cells += moved
        for _ in range(3):
            path = frames.random_path(rng, rng.randint(3, 30), turn=0.2)
            if path and not taken.intersection(path):
                taken.update(path)
                cells += path
        stim.frame(frame_of(make_hits(rng, cells)))

    check_registers(stim)
    return stim


@case
def dense(build):
    rng = random.Random(18)
    stim = Stimulus()
    for _ in range(16):
        width = rng.randint(3, 60)
        height = rng.randint(3, 40)
        count = rng.randint(1, min(MAX_HITS, width * height))
        cells = frames.dense_cells(rng, count, width, height)
        stim.frame(frame_of(make_hits(rng, cells, count=rng.randint(1, 28))))
    check_registers(stim)
    return stim


@case
def corners(build):
    rng = random.Random(4)
    stim = Stimulus()

    # channels 0 and 255
    cells = (frames.straight_track(0, 10, 3) + frames.straight_track(253, 10, 3)
             + [(0, 30), (255, 30), (0, 63), (255, 0)])
    stim.frame(frame_of(make_hits(rng, cells)))

    # cluster crossing bin 63, with its late hits dropped by the range check
    track = frames.diagonal_track(40, 57, 7)
    hits = make_hits(rng, track)
    hits.append(frames.late_bin_hit(rng))
    hits.append(frames.late_bin_hit(rng))
    rng.shuffle(hits)
    stim.frame(frame_of(hits))
    stim.frame(frame_of(make_hits(rng, frames.diagonal_track(40, 60, 4))))
    stim.frame(frame_of(make_hits(rng, frames.diagonal_track(40, 3, 4, slope=-1))))

    # two and three hits in one cell
    cells = [(10, 10), (10, 10), (30, 20), (30, 20), (30, 20), (31, 20), (29, 21)]
    stim.frame(frame_of(make_hits(rng, cells)))
    stim.frame(frame_of(make_hits(rng, [(5, 5)] * 3)))
    stim.frame(frame_of(make_hits(rng, [(100, 30)] * 1024, count=2)))
    cells = [(100, 30)] * 300 + frames.straight_track(90, 30, 21) + [(101, 30)] * 200
    stim.frame(frame_of(make_hits(rng, cells, count=2)))

    # null frames and frames of one hit
    stim.frames([null_frame(), null_frame()])
    stim.frame(frames.Frame(words=[rng.getrandbits(60), 0, rng.getrandbits(60)]))
    stim.frame(frame_of([make_hit(rng, (128, 32))]))
    stim.frame(null_frame())
    stim.frame(frame_of([make_hit(rng, (255, 63), count=1)]))

    # zero charge and full-scale charge
    zero = [frames.InputHit(channel=c, raw_time=b, samples=[0] * rng.randint(1, 28))
            for c, b in frames.straight_track(70, 8, 3)]
    full = [frames.InputHit(channel=c, raw_time=b, samples=[0xFFFF] * 28)
            for c, b in frames.straight_track(90, 8, 3)]
    stim.frame(frame_of(zero + full))

    # null words between hits are skipped whatever their low bits hold
    frame = frame_of(make_hits(rng, frames.straight_track(15, 15, 2)))
    frame.add_word(rng.getrandbits(60))
    frame.add_hits(make_hits(rng, [(200, 50)]))
    frame.add_word(0)
    stim.frame(frame)

    # unused sample slots that are not zero
    hits = make_hits(rng, frames.diagonal_track(150, 20, 5))
    for hit in hits:
        hit.samples = hit.samples[:rng.choice([1, 2, 3, 5, 6, 7])]
        hit.padding = rng.getrandbits(64)
    stim.frame(frame_of(hits))

    # one 1,024-hit zigzag cluster
    stim.frame(frame_of(make_hits(rng, frames.zigzag(1024, start_bin=30))))

    # 1,024 hits of 28 samples
    stim.frame(frame_of(make_hits(rng, frames.mixed_cells(rng, 1024), count=28)))
    stim.frame(normal_frame(rng, 20))

    check_registers(stim)
    return stim


@case
def gate_edges(build):
    rng = random.Random(23)
    stim = Stimulus()

    # The last hit is the entry, so the hit at channel 255 is walked first and reaches its only
    # neighbor through the channel 254 read of C1 alone.
    for time_bin in (10, 0, 63):
        stim.frame(frame_of(make_hits(rng, [(254, time_bin), (255, time_bin)], shuffle=False)))

    # channel 0 entered first, which reads no channel below
    for time_bin in (10, 0, 63):
        stim.frame(frame_of(make_hits(rng, [(1, time_bin), (0, time_bin)], shuffle=False)))

    # diagonal neighbors at both bin edges and a collision at channel 255, in order and shuffled
    cells = [(254, 1), (255, 0), (254, 62), (255, 63), (254, 30), (255, 30), (255, 30),
             (1, 62), (0, 63), (1, 1), (0, 0)]
    stim.frame(frame_of(make_hits(rng, cells, shuffle=False)))
    stim.frame(frame_of(make_hits(rng, cells)))
    check_registers(stim)
    return stim


@case
def sequence_wrap(build):
    rng = random.Random(17)
    stim = Stimulus()
    for _ in range(65540):
        stim.frame(null_frame())
    stim.frame(normal_frame(rng, 10))
    check_registers(stim)
    return stim


@case
def idle_one_hit(build):
    rng = random.Random(5)
    stim = Stimulus()
    plan = [1, 1, 2, 2, 1, 2, 0, 0, 1, 2, 2, 1]
    for count in plan:
        if count == 0:
            stim.frame(null_frame())
        elif count == 1:
            stim.frame(frame_of([make_hit(rng, (rng.randrange(256), rng.randrange(64)))]))
        else:
            cells = rng.choice([
                [(40, 40), (41, 40)],
                [(40, 40), (40, 40)],
                [(10, 10), (200, 50)],
            ])
            stim.frame(frame_of(make_hits(rng, cells)))
        stim.quiesce()
        stim.read(REG_FRAMES_OUT)
        stim.read(REG_HITS_ACCEPTED)
        stim.read(REG_STATUS)

    # the same sizes back to back
    for _ in range(24):
        count = rng.choice([0, 1, 1, 2, 2])
        cells = frames.mixed_cells(rng, count) if count else []
        stim.frame(frame_of(make_hits(rng, cells)) if cells else null_frame())
    check_registers(stim)
    return stim


def format_errors(rng):
    """Frames that each hit one row of the format table or the word type."""
    def good(count):
        return make_hits(rng, frames.mixed_cells(rng, count))

    errors = []

    # count 0, 29 and 31: loss of step
    for count in (0, 29, 31):
        hit = frames.with_count(make_hit(rng, (50, 20), count=28), count)
        errors.append(frame_of(good(5) + [hit] + good(3)))

    # false header after a bad count
    for count in (0, 29):
        bad = frames.with_count(make_hit(rng, (52, 24)), count)
        false_hit = make_hit(rng, (53, 25), count=4)
        frame = frame_of(good(3))
        frame.add_word(bad.header())
        frame.add_hit(false_hit)
        frame.add_hits(good(3))
        errors.append(frame)

    # tlast on the header word
    errors.append(frames.header_with_tlast(good(4), rng))
    errors.append(frames.header_with_tlast([], rng))

    # reserved header bits
    for bit in (31, 30, 29, 23, 0):
        hit = frames.with_reserved_bit(make_hit(rng, (60, 21)), bit)
        errors.append(frame_of(good(4) + [hit] + good(4)))

    # time bin past the last bin
    errors.append(frame_of(good(3) + [frames.late_bin_hit(rng)] + good(3)))

    # tlast on a sample word before the last
    errors.append(frames.cut_inside_hit(good(6), rng))
    errors.append(frames.cut_inside_hit([], rng))

    # reserved header with tlast inside its samples counts once
    hit = frames.with_reserved_bit(make_hit(rng, (61, 22), count=20), 10)
    frame = frame_of(good(2) + [hit])
    frame.last_at = len(frame.words) - 3
    errors.append(frame)

    # reserved word types where a header is due
    for word_type in (0x2, 0x7, 0xC, 0xF):
        errors.append(frames.reserved_type(good(5), good(4), word_type, rng))

    # aborting word carrying tlast
    errors.append(frames.reserved_type(good(3), [], 0xE, rng))
    hit = frames.with_count(make_hit(rng, (70, 30), count=4), 0)
    errors.append(frame_of(good(2)).add_word(hit.header()))

    # two errors of different rows in one frame
    bad_bin = frames.late_bin_hit(rng)
    bad_bit = frames.with_reserved_bit(make_hit(rng, (80, 40)), 5)
    errors.append(frame_of(good(2) + [bad_bin] + good(2) + [bad_bit] + good(2)))
    return errors


@case
def formats(build):
    rng = random.Random(6)
    stim = Stimulus()
    for error in format_errors(rng):
        stim.frame(normal_frame(rng, rng.randint(100, 300)))
        stim.frame(error)
    stim.frame(normal_frame(rng, 50))
    check_registers(stim)
    return stim


def overflow_frames(rng):
    result = []
    result.append(frame_of(make_hits(rng, frames.overflow_cells(1025))))
    result.append(frames.random_frame(rng, 1025))
    result.append(frames.random_frame(rng, 1100))

    # errors after the overflow hit still follow the format table
    hits = make_hits(rng, frames.mixed_cells(rng, 1030))
    hits.insert(1027, frames.with_reserved_bit(make_hit(rng, (9, 9)), 30))
    hits.insert(1028, frames.late_bin_hit(rng))
    frame = frame_of(hits)
    frame.add_word(make_hit(rng, (3, 3)).header())
    result.append(frame)

    # loss of step after the overflow hit
    hits = make_hits(rng, frames.mixed_cells(rng, 1026))
    hits.append(frames.with_count(make_hit(rng, (4, 4), count=8), 0))
    hits += make_hits(rng, frames.mixed_cells(rng, 3))
    result.append(frame_of(hits))

    # overflow on the frame's last word
    result.append(frame_of(make_hits(rng, frames.mixed_cells(rng, 1025))))

    # 1,024 hits is no overflow
    result.append(frame_of(make_hits(rng, frames.mixed_cells(rng, 1024))))
    return result


def overflow_case(seed, policy):
    rng = random.Random(seed)
    stim = Stimulus()
    if policy:
        stim.write(REG_CTRL, POLICY_DROP)
    for frame in overflow_frames(rng):
        stim.frame(normal_frame(rng, rng.randint(200, 600)))
        stim.frame(frame)
    stim.frame(normal_frame(rng, 100))
    check_registers(stim)
    return stim


@case
def overflow_keep(build):
    return overflow_case(7, 0)


@case
def overflow_drop(build):
    return overflow_case(8, 1)


@case
def regs(build):
    rng = random.Random(9)
    stim = Stimulus()

    # reset values
    for addr in ALL_REGISTERS:
        stim.read(addr)
    for addr in (0x038, 0x03C, 0x040, 0x100, 0x800, 0xFFC):
        stim.error(addr)

    # CTRL byte lanes
    stim.write(REG_CTRL, MASK32, 0x1)
    stim.read(REG_CTRL)
    stim.write(REG_CTRL, MASK32, 0x2)
    stim.read(REG_CTRL)
    stim.write(REG_CTRL, 0, 0xC)
    stim.read(REG_CTRL)
    stim.write(REG_CTRL, 0, 0x0)
    stim.read(REG_CTRL)
    stim.write(REG_CTRL, 0x0000_0103, 0x1)
    stim.read(REG_CTRL)
    stim.read(REG_CTRL | 0x3)
    stim.write(REG_CTRL | 0x2, 0x0000_0005)
    stim.read(REG_CTRL)
    stim.write(REG_CTRL, 0x0000_0001)
    stim.read(REG_CTRL)

    # read-only and unmapped writes change nothing
    stim.write(REG_ID, 0)
    stim.write(REG_VERSION, MASK32)
    stim.write(REG_FRAMES_IN, 0x1234)
    stim.write(REG_DRAIN_LAST, 0x55)
    stim.write(0x040, MASK32)
    stim.write(0xFFC, MASK32)
    for addr in ALL_REGISTERS:
        stim.read(addr)

    # frames at shift 1, then a shift written in mid-frame
    stim.frame(frame_of(make_hits(rng, frames.mixed_cells(rng, 30), shift=1)))
    hits = make_hits(rng, frames.mixed_cells(rng, 40), shift=1)
    beats = frame_of(hits).beats()
    stim.beats(beats[:len(beats) // 2])
    stim.write(REG_CTRL, 3)
    stim.read(REG_CTRL)
    stim.beats(beats[len(beats) // 2:])
    stim.frame(normal_frame(rng, 40, shift=3))
    check_registers(stim)

    # a large shift folds every raw time into the first bins
    stim.write(REG_CTRL, 0xF)
    stim.frame(frame_of(make_hits(rng, frames.mixed_cells(rng, 50), shift=0)))
    stim.write(REG_CTRL, 0)

    # overflow policy written in mid-frame
    beats = frames.random_frame(rng, 1025).beats()
    stim.beats(beats[:100])
    stim.write(REG_CTRL, POLICY_DROP)
    stim.beats(beats[100:])
    stim.frame(frames.random_frame(rng, 1025))
    stim.write(REG_CTRL, 0)
    stim.frame(frames.random_frame(rng, 10))
    check_registers(stim)

    # DRAIN_MAX is cleared by a write
    stim.frame(frames.random_frame(rng, 300))
    stim.frame(frames.random_frame(rng, 7))
    stim.quiesce()
    stim.read(REG_DRAIN_LAST)
    stim.read(REG_DRAIN_MAX)
    stim.write(REG_DRAIN_MAX, 0)
    stim.read(REG_DRAIN_MAX)
    stim.read(REG_DRAIN_LAST)
    stim.frame(frames.random_frame(rng, 3))
    check_registers(stim)

    # any write clears DRAIN_MAX, whatever pstrb
    stim.frame(frames.random_frame(rng, 20))
    stim.quiesce()
    stim.write(REG_DRAIN_MAX, MASK32, 0x0)
    stim.read(REG_DRAIN_MAX)
    stim.frame(frames.random_frame(rng, 2))
    stim.quiesce()
    stim.read(REG_DRAIN_MAX)
    stim.write(REG_DRAIN_MAX, MASK32, 0x4)
    stim.read(REG_DRAIN_MAX)
    return stim


def drain_frames(rng, count):
    """Frames of equal hit count and words in different topologies."""
    samples = 15
    taken = set()
    singles = frames.scattered_singletons(rng, count, taken)
    track = frames.straight_track(0, 20, count)
    zig = [(step, 30 + step % 2) for step in range(count)]
    rings = []
    taken = set()
    while len(rings) < count:
        width = min(7, (count - len(rings) - 2) // 2)
        moved = frames.place(rng, frames.ring(0, 0, width), taken)
        taken.update(moved)
        rings += moved
    branches = []
    taken = set()
    while len(branches) < count:
        arm = min(4, (count - len(branches) - 1) // 2)
        moved = frames.place(rng, frames.y_branch(0, 5, 1, arm), taken)
        taken.update(moved)
        branches += moved
    return [
        frame_of(make_hits(rng, singles, count=samples)),
        frame_of(frames.entry_at(rng, track, 0, count=samples)),
        frame_of(frames.entry_at(rng, track, count - 1, count=samples)),
        frame_of(frames.entry_at(rng, track, count // 2, count=samples)),
        frame_of(frames.entry_at(rng, zig, 0, count=samples)),
        frame_of(make_hits(rng, rings[:count], count=samples)),
        frame_of(make_hits(rng, branches[:count], count=samples)),
    ]


@case
def drain_topology(build):
    rng = random.Random(10)
    stim = Stimulus()
    for count in (64, 256):
        for frame in drain_frames(rng, count):
            stim.frame(frame)
            stim.quiesce()
            stim.read(REG_DRAIN_LAST)
            stim.read(REG_DRAIN_MAX)
            stim.read(REG_STATUS)
    check_registers(stim)
    return stim


@case
def back_to_back_small(build):
    rng = random.Random(11)
    stim = Stimulus()
    for _ in range(60):
        hits = [make_hit(rng, cell, count=rng.randint(1, 4))
                for cell in frames.mixed_cells(rng, 16)]
        stim.frame(frame_of(hits))
    check_registers(stim)
    return stim


def reset_case(seed, mode, count, before, after):
    rng = random.Random(seed)
    stim = Stimulus()
    stim.write(REG_CTRL, 1)
    for frame in before(rng):
        stim.frame(frame)
    stim.reset(mode, count)
    for frame in after(rng):
        stim.frame(frame)
    stim.epoch()
    stim.read(REG_ID)
    stim.read(REG_CTRL)
    for _ in range(4):
        stim.frame(normal_frame(rng, rng.randint(1, 200)))
    check_registers(stim)
    return stim


def some_frames(sizes):
    def build(rng):
        return [normal_frame(rng, size) for size in sizes]
    return build


@case
def reset_fill(build):
    return reset_case(12, "FILL", 150, some_frames([20]), some_frames([300, 40, 5]))


@case
def reset_walk(build):
    return reset_case(13, "WALK", 10, some_frames([]), some_frames([500, 300, 20]))


@case
def reset_emit(build):
    return reset_case(14, "EMIT", 40, some_frames([]), some_frames([400, 400, 50]))


@case
def reset_init(build):
    rng = random.Random(15)
    stim = Stimulus()
    stim.reset("INIT", 300)
    stim.frames([normal_frame(rng, 10), normal_frame(rng, 10)])
    stim.epoch()
    stim.read(REG_ID)
    stim.frames([normal_frame(rng, 50), null_frame()])
    check_registers(stim)
    stim.reset("FILL", 30)
    stim.frames([normal_frame(rng, 60), normal_frame(rng, 60)])
    stim.epoch()
    stim.reset("INIT", 1000)
    stim.frames([normal_frame(rng, 10)])
    stim.epoch()
    stim.read(REG_ID)
    stim.frames([normal_frame(rng, 100), normal_frame(rng, 1), null_frame()])
    check_registers(stim)
    return stim


def scrub_before(rng):
    return [normal_frame(rng, 30)]


def scrub_after(rng):
    hits = make_hits(rng, frames.mixed_cells(rng, 900))
    aborted = frames.reserved_type(hits, make_hits(rng, frames.mixed_cells(rng, 5)),
                                   0x9, rng)
    return [aborted, normal_frame(rng, 100), normal_frame(rng, 100)]


@case
def reset_scrub(build):
    return reset_case(16, "SCRUB", 0, scrub_before, scrub_after)


@case
def double_abort(build):
    rng = random.Random(21)
    stim = Stimulus()
    for _ in range(3):
        stim.frame(normal_frame(rng, 40))
        for count, word_type in ((600, 0x2), (3, 0x7), (2, 0xE)):
            hits = make_hits(rng, frames.mixed_cells(rng, count))
            stim.frame(frames.reserved_type(hits, [], word_type, rng))
        stim.frame(normal_frame(rng, 100))
    check_registers(stim)
    return stim


def fifteen_sample_frame(rng, cells):
    return frame_of(make_hits(rng, cells, count=15))


@only("S")
def throughput_s(build):
    rng = random.Random(22)
    stim = Stimulus()
    stim.traffic(0, 0)
    sizes = sorted(rng.randint(64, 256) for _ in range(20))
    group = [fifteen_sample_frame(rng, frames.mixed_cells(rng, size)) for size in sizes]
    beats = sum(len(frame.beats()) for frame in group)
    stim.throughput(beats, beats + 64)
    stim.frames(group)
    check_registers(stim)
    return stim


def output_beats_f(frame):
    """W + 2C + 2 of a frame sent at shift 0 under the keep policy."""
    result = process_frame(frame.beats(), 0, False, 0)
    words = sum(len(hit.words) for hit in result.hits)
    return words + 2 * len(result.clusters) + 2


@only("F")
def throughput_f(build):
    rng = random.Random(23)
    stim = Stimulus()
    stim.traffic(0, 0)
    count = 256
    groups = {
        "end": lambda track: [make_hit(rng, cell, count=15) for cell in track],
        "middle": lambda track: frames.entry_at(rng, track, count // 2, count=15),
        "scattered": lambda track: make_hits(
            rng, frames.scattered_singletons(rng, count), count=15),
    }
    for build_hits in groups.values():
        group = []
        for _ in range(6):
            track = frames.straight_track(0, rng.randrange(64), count)
            group.append(frame_of(build_hits(track)))
        beats = sum(len(frame.beats()) for frame in group)
        bound = sum(output_beats_f(frame) for frame in group) + 64
        stim.quiesce()
        stim.throughput(beats, bound)
        stim.frames(group)
    check_registers(stim)
    return stim


@case
def stall_long(build):
    rng = random.Random(24)
    stim = Stimulus()
    stim.traffic(0, 0)
    for index in range(12):
        stim.frame(fifteen_sample_frame(rng, frames.mixed_cells(rng, rng.randint(50, 400))))
        if index % 3 == 1:
            stim.stall(5000)
    check_registers(stim)
    return stim


def power_case(seed, gap, words):
    rng = random.Random(seed)
    stim = Stimulus()
    stim.traffic(gap, 0)
    sent = 0
    while sent < words:
        frame = normal_frame(rng, rng.randint(50, 300))
        sent += len(frame.beats())
        stim.frame(frame)
    check_registers(stim)
    return stim


@case
def power_low(build):
    return power_case(25, 90, 20000)


@case
def power_full(build):
    return power_case(26, 0, 20000)
