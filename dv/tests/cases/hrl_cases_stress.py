"""Stress cases, each drawn from a random seed of its own."""

import random

import hrl_frames as frames
from hrl_cases import POLICY_DROP, case, check_registers
from hrl_cases_flow import (chain_frame, hit_of_words, one_hit_frame, short_frame,
                            stalled_round, zero_hit_frame)
from hrl_frames import (MAX_HITS, MAX_SAMPLES, NUM_BINS, NUM_CHANNELS, RAW_TIME_MAX, InputHit,
                        frame_of, make_hit, null_frame)
from hrl_model import (INIT_CYCLES, REG_CTRL, REG_DRAIN_MAX, REG_ID, REG_STATUS,
                       STATUS_ALWAYS_ZERO, TRAFFIC_ALTERNATE, Stimulus, frame_output,
                       process_frame)

MAX_SHIFT = 15
LAST_CHANNEL = NUM_CHANNELS - 1
LAST_BIN = NUM_BINS - 1

# above this shift bin 63 no longer has a raw time, and bin 64 none from shift 6
EDGE_SHIFT_MAX = 5

RESET_MODES = ("FILL", "WALK", "EMIT", "SCRUB", "INIT", "LAST")
RESET_DRAWS = 3


def words_of(group):
    return sum(len(frame.beats()) for frame in group)


def beats_out(group, build, shift, policy):
    """Output beats of group sent under one CTRL value."""
    total = 0
    for frame in group:
        result = process_frame(frame.beats(), shift, bool(policy), 0)
        total += len(frame_output(result, build, False))
    return total


def two_word_frame(rng, count):
    return frame_of([make_hit(rng, cell, count=rng.randint(1, 4))
                     for cell in frames.mixed_cells(rng, count)])


def aborted_frame(rng, count, shift=0):
    """count complete hits, then a reserved word type or a header that loses step."""
    hits = frames.make_hits(rng, frames.mixed_cells(rng, count), shift=shift)
    after = frames.make_hits(rng, frames.mixed_cells(rng, rng.randint(0, 4)), shift=shift)
    if rng.random() < 0.5:
        return frames.reserved_type(hits, after, rng.randint(0x2, 0xF), rng)
    bad = frames.with_count(make_hit(rng, (rng.randrange(NUM_CHANNELS), 3), count=8),
                            rng.choice((0, 29, 30, 31)))
    return frame_of(hits + [bad] + after)


# resets at drawn points

def reset_trigger(rng, build, mode, shift, policy):
    """Frames that follow the X line and a count that fires the reset inside them."""
    if mode == "FILL":
        group = [frames.random_frame(rng, rng.randint(20, 600), shift)
                 for _ in range(rng.randint(1, 3))]
        return group, rng.randint(1, words_of(group) - 1)
    if mode == "WALK":
        group = [frames.random_frame(rng, rng.randint(30, 500), shift)
                 for _ in range(rng.randint(1, 3))]
        return group, rng.randint(0, words_of(group[:-1]) + len(group[-1].beats()) // 2)
    if mode == "EMIT":
        group = [frames.random_frame(rng, rng.randint(5, 400), shift)
                 for _ in range(rng.randint(1, 3))]
        return group, rng.randint(1, beats_out(group, build, shift, policy) - 1)
    if mode == "SCRUB":
        group = [frames.random_frame(rng, rng.randint(1, 200), shift),
                 aborted_frame(rng, rng.randint(100, 900), shift),
                 frames.random_frame(rng, rng.randint(1, 200), shift)]
        return group, rng.randint(0, words_of(group[:2]) - 1)
    if mode == "LAST":
        group = [frames.random_frame(rng, rng.randint(1, 300), shift)
                 for _ in range(rng.randint(1, 3))]
        return group, rng.randint(0, 6 * words_of(group[:1]) + 100)
    raise ValueError(f"no trigger frames for reset mode {mode}")


def reset_epoch(stim, rng, build, mode):
    shift = rng.randrange(4)
    policy = rng.choice((0, POLICY_DROP))

    # a reset inside INIT leaves a word offered for the whole of it
    if mode == "INIT":
        stim.reset("INIT", rng.choice([rng.randint(0, 3), rng.randrange(INIT_CYCLES),
                                       rng.randint(INIT_CYCLES - 8, INIT_CYCLES - 1)]))
        stim.frame(one_hit_frame(rng))
        stim.epoch()
        return

    # The epoch starts with a CTRL write during INIT or with a word that waits for the end of
    # INIT, with the write then inside the first frame.
    draw = rng.random()
    if draw < 0.4:
        stim.write(REG_CTRL, policy | shift)
        stim.read(REG_CTRL)
        stim.frame(frames.random_frame(rng, rng.randint(1, 40), shift))
    elif draw < 0.6:
        # the first frame record after reset on a frame without hits
        stim.frame(rng.choice([zero_hit_frame(rng), aborted_frame(rng, rng.randint(0, 30))]))
        stim.write(REG_CTRL, policy | shift)
    else:
        beats = frames.random_frame(rng, rng.randint(1, 40)).beats()
        stim.beats(beats[:1])
        stim.write(REG_CTRL, policy | shift)
        stim.beats(beats[1:])
    stim.read(REG_ID)
    for _ in range(rng.randint(0, 2)):
        stim.frame(frames.random_frame(rng, rng.randint(1, 300), shift))

    group, count = reset_trigger(rng, build, mode, shift, policy)
    stim.reset(mode, count)
    stim.frames(group)
    stim.epoch()


@case
def stress_reset_points(build):
    rng = random.Random(501)
    stim = Stimulus()
    modes = list(RESET_MODES) * RESET_DRAWS
    rng.shuffle(modes)
    for mode in modes:
        reset_epoch(stim, rng, build, mode)
    stim.frame(one_hit_frame(rng))
    stim.read(REG_ID)
    stim.frames([frames.random_frame(rng, 200), null_frame()])
    check_registers(stim)
    return stim


# aborts and overflows behind frames still leaving

def overflow_frame(rng, extra):
    frame = two_word_frame(rng, MAX_HITS + 1 + extra)
    draw = rng.random()
    if draw < 0.25:
        frame.add_word(make_hit(rng, (5, 5)).header())
    elif draw < 0.5:
        frame.add_hit(frames.with_reserved_bit(make_hit(rng, (6, 6), count=2), 30))
    return frame


def abort_mix_frame(rng):
    draw = rng.random()
    if draw < 0.25:
        return frames.random_frame(rng, rng.choice([1, rng.randint(2, 300)]))
    if draw < 0.45:
        return aborted_frame(rng, rng.choice([0, 1, rng.randint(2, 700)]))
    if draw < 0.65:
        return overflow_frame(rng, rng.choice([0, 0, rng.randint(1, 5)]))
    if draw < 0.75:
        # a keep-policy overflow that then loses step, so OVERFLOW and ABORT are both set
        hits = [make_hit(rng, cell, count=rng.randint(1, 4))
                for cell in frames.mixed_cells(rng, MAX_HITS + 2)]
        return frames.reserved_type(hits, [], rng.randint(0x2, 0xF), rng)
    if draw < 0.85:
        return two_word_frame(rng, MAX_HITS)
    return zero_hit_frame(rng)


@case
def stress_abort_overflow(build):
    rng = random.Random(502)
    stim = Stimulus()
    for half in range(2):
        # the second half with the output slower than the input, so every frame queues
        if half:
            stim.traffic(0, 60)
        for _ in range(30):
            if rng.random() < 0.7:
                stim.write(REG_CTRL, rng.choice((0, POLICY_DROP)))
            stim.frame(abort_mix_frame(rng))
        check_registers(stim)
    stim.write(REG_CTRL, 0)
    stim.frame(frames.random_frame(rng, 50))
    check_registers(stim)
    return stim


# configuration written between the words of a frame

def time_hit(rng, channel, raw, count=None):
    count = rng.randint(1, 12) if count is None else count
    return InputHit(channel=channel, raw_time=raw, samples=frames.pulse(rng, count),
                    fe_flags=rng.randrange(256))


def shift_trap_frame(rng, shift, count):
    """Hits at the bottom of bin 0 and the top of the last bin that the shift reaches, so any
    other shift moves a bin or drops a hit."""
    top = min((NUM_BINS << shift) - 1, RAW_TIME_MAX)
    channel = rng.randrange(2, NUM_CHANNELS - 6)
    raws = [0, top, rng.randint(0, top), max(0, top - rng.randrange(1 << shift))]
    hits = [time_hit(rng, channel + 2 * index, raw, count) for index, raw in enumerate(raws)]
    rng.shuffle(hits)
    return frame_of(hits)


def trap_value(rng, shift, policy):
    other = rng.choice([value for value in range(MAX_SHIFT + 1) if value != shift])
    return rng.choice((policy, policy ^ POLICY_DROP)) | other


@case
def stress_config_midframe(build):
    rng = random.Random(503)
    stim = Stimulus()

    # a CTRL write between every pair of words, whose value is the next frame's setting
    value = 0
    for _ in range(12):
        count = rng.randint(1, 12)
        words = 4 * (1 + (count + 3) // 4)
        for cut in range(1, words):
            shift = value & MAX_SHIFT
            beats = shift_trap_frame(rng, shift, count).beats()
            stim.beats(beats[:cut])
            value = trap_value(rng, shift, value & POLICY_DROP)
            stim.write(REG_CTRL, value)
            if rng.random() < 0.3:
                stim.write(REG_DRAIN_MAX, rng.getrandbits(32), rng.randrange(16))
            if rng.random() < 0.3:
                stim.read(REG_STATUS, STATUS_ALWAYS_ZERO[build])
            stim.beats(beats[cut:])
    stim.write(REG_CTRL, 0)
    check_registers(stim)

    # OVF_POLICY flipped around the 1,025th hit, which must follow the value at the first word
    for policy in (0, POLICY_DROP):
        for offset in (-6, -1, 0, 1, 2, 4):
            stim.write(REG_CTRL, policy | rng.randrange(2))
            beats = two_word_frame(rng, MAX_HITS + 3).beats()
            cut = 2 * MAX_HITS + offset
            stim.beats(beats[:cut])
            stim.write(REG_CTRL, (policy ^ POLICY_DROP) | rng.randrange(2))
            stim.beats(beats[cut:])
            stim.frame(frames.random_frame(rng, 5, shift=0) if rng.random() < 0.5
                       else null_frame())
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


# CTRL written in the cycle in which a frame's first word is taken, or in the cycle after

@case
def stress_config_first_word(build):
    rng = random.Random(508)
    stim = Stimulus()
    stim.traffic(0, 0)

    # a word offered during INIT waits for its end, so INIT must be over first
    stim.frame(null_frame())

    # Each write holds for the next frame, which is built for it, so a write taken too early
    # moves the bins of its own frame and a lost one those of the next.
    value = 0
    for index in range(48):
        shift = value & MAX_SHIFT
        if index % 6 == 5:
            raws = min(NUM_BINS << shift, RAW_TIME_MAX + 1)
            frame = frame_of([time_hit(rng, rng.randrange(NUM_CHANNELS), rng.randrange(raws),
                                       rng.randint(1, 4))
                              for _ in range(MAX_HITS + 1 + rng.randrange(3))])
            trap = (value & POLICY_DROP ^ POLICY_DROP) | rng.randrange(4)
        else:
            frame = shift_trap_frame(rng, shift, rng.randint(1, 12))
            trap = trap_value(rng, shift, value & POLICY_DROP)

        # the first word may be a null word, which takes the setting all the same
        if index % 4 == 3:
            frame.words[0:0] = [0] * rng.randint(1, 2)
        beats = frame.beats()
        stim.quiesce()
        stim.beats(beats[:1])
        stim.write_beside_word(REG_CTRL, trap, index % 2)
        stim.beats(beats[1:])
        value = trap
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


# handshakes that alternate every cycle

@case
def stress_alternate(build):
    rng = random.Random(504)
    stim = Stimulus()
    sizes = [0, 1, 2, 5, 64, 300, MAX_HITS]

    def mixed_group(count):
        group = []
        for _ in range(count):
            size = rng.choice(sizes)
            if size == 0:
                group.append(zero_hit_frame(rng))
            elif rng.random() < 0.5:
                group.append(short_frame(rng, size))
            else:
                group.append(frames.random_frame(rng, size))
        return group

    for gap, stall in ((TRAFFIC_ALTERNATE, TRAFFIC_ALTERNATE), (TRAFFIC_ALTERNATE, 0),
                       (0, TRAFFIC_ALTERNATE)):
        stim.traffic(gap, stall)
        stim.frames(mixed_group(10))
        stim.quiesce()
        stim.read(REG_STATUS)

    # rings filled behind a long stall, then emptied into the alternating ready
    stim.traffic(TRAFFIC_ALTERNATE, TRAFFIC_ALTERNATE)
    group = []
    for index in range(8):
        group.append(chain_frame(rng, words=2, far_end=index % 2 == 1))
        group.append(one_hit_frame(rng))
    stalled_round(stim, group, build, measure=False)
    stim.quiesce()
    stim.read(REG_STATUS)
    check_registers(stim)
    return stim


# frames of 0, 1, 1,023, 1,024 and 1,025 hits after one another

SIZE_STEPS = (0, 1, MAX_HITS - 1, MAX_HITS, MAX_HITS + 1)


def every_pair(symbols):
    """A sequence in which every ordered pair of symbols, repeats included, follows once."""
    count = len(symbols)
    order = [0]
    seen = set()
    while len(seen) < count * count:
        for step in range(count - 1, -1, -1):
            pair = (order[-1], step)
            if pair not in seen:
                seen.add(pair)
                order.append(step)
                break
        else:
            raise ValueError("pair sequence stuck")
    return [symbols[index] for index in order]


def sized_frame(rng, size):
    if size == 0:
        return zero_hit_frame(rng)
    if size > 1 and rng.random() < 0.2:
        return frame_of([hit_of_words(rng, cell, rng.randint(2, 8))
                         for cell in frames.mixed_cells(rng, size)])
    return two_word_frame(rng, size)


@case
def stress_frame_sizes(build):
    rng = random.Random(505)
    stim = Stimulus()
    order = every_pair(SIZE_STEPS)
    for policy in (0, POLICY_DROP):
        if policy:
            stim.traffic(0, 0)
        stim.write(REG_CTRL, policy)
        stim.frames([sized_frame(rng, size) for size in order])
        check_registers(stim)
    stim.write(REG_CTRL, 0)
    return stim


# collisions at the grid edges in both contexts

def edge_cells(rng):
    """Shapes pressed against channel 0, channel 255, bin 0 or bin 63."""
    cells = []
    for _ in range(rng.randint(3, 7)):
        shape = None
        while shape is None:
            shape = frames.random_path(rng, rng.randint(1, 12), turn=0.3)
        channels = [channel for channel, _ in shape]
        bins = [time_bin for _, time_bin in shape]
        side = rng.choice(("low channel", "high channel", "low bin", "high bin", "corner"))
        channel = rng.randint(-min(channels), LAST_CHANNEL - max(channels))
        time_bin = rng.randint(-min(bins), LAST_BIN - max(bins))
        if side in ("low channel", "corner"):
            channel = -min(channels)
        if side == "high channel":
            channel = LAST_CHANNEL - max(channels)
        if side == "low bin":
            time_bin = -min(bins)
        if side in ("high bin", "corner"):
            time_bin = LAST_BIN - max(bins)
        cells += frames.translate(shape, channel, time_bin)
    return cells


def edge_hit(rng, cell, shift):
    channel, time_bin = cell
    low = time_bin << shift
    high = low + (1 << shift) - 1
    raw = rng.choice((low, high, rng.randint(low, high)))
    return time_hit(rng, channel, raw)


def edge_frame(rng, cells, shift):
    hits = [edge_hit(rng, cell, shift) for cell in cells]
    rng.shuffle(hits)

    # second and third hits in some cells, before or after their owners
    for cell in rng.sample(cells, rng.randint(1, max(1, len(cells) // 4))):
        for _ in range(rng.choice((1, 1, 2))):
            hits.insert(rng.randrange(len(hits) + 1), edge_hit(rng, cell, shift))

    # bin 64 next to bin 63 is dropped by the range check
    for channel, time_bin in cells:
        if time_bin == LAST_BIN and rng.random() < 0.3:
            late = time_hit(rng, channel, rng.randint(NUM_BINS << shift, RAW_TIME_MAX))
            hits.insert(rng.randrange(len(hits) + 1), late)
    return frame_of(hits)


@case
def stress_edge_collisions(build):
    rng = random.Random(506)
    stim = Stimulus()

    # The same cells go to three frames running, so to both contexts and back, each time with
    # other collisions and at a new shift.
    for _ in range(14):
        cells = edge_cells(rng)
        for _ in range(3):
            shift = rng.randint(0, EDGE_SHIFT_MAX)
            stim.write(REG_CTRL, shift)
            stim.frame(edge_frame(rng, cells, shift))
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


# everything above at once, drawn frame by frame

CHAOS_TRAFFIC = ((0, 0), (TRAFFIC_ALTERNATE, TRAFFIC_ALTERNATE), (0, TRAFFIC_ALTERNATE),
                 (TRAFFIC_ALTERNATE, 0), (10, 30), (0, 80))


def chaos_frame(rng, shift):
    draw = rng.random()
    if draw < 0.3:
        return frames.random_frame(rng, rng.choice([1, 2, rng.randint(3, 64),
                                                    rng.randint(65, 400)]), shift)
    if draw < 0.4:
        return zero_hit_frame(rng)
    if draw < 0.5:
        return aborted_frame(rng, rng.choice([0, 1, rng.randint(2, 300)]), shift)
    if draw < 0.55:
        return overflow_frame(rng, rng.randint(0, 3))
    if draw < 0.62:
        hits = frames.make_hits(rng, frames.mixed_cells(rng, rng.randint(1, 40)), shift=shift)
        if rng.random() < 0.5:
            return frames.cut_inside_hit(hits, rng, shift)
        return frames.header_with_tlast(hits, rng, shift)
    if draw < 0.7:
        # null words and dropped hits between good ones
        frame = frames.Frame()
        for cell in frames.mixed_cells(rng, rng.randint(1, 30)):
            if rng.random() < 0.3:
                frame.add_word(rng.getrandbits(60))
            if rng.random() < 0.2:
                frame.add_hit(frames.with_reserved_bit(make_hit(rng, cell, shift), 29))
            frame.add_hit(make_hit(rng, cell, shift, count=rng.choice([1, 4, 5, 28])))
        if rng.random() < 0.5:
            frame.add_word(0)
        return frame
    if draw < 0.8:
        cells = frames.dense_cells(rng, rng.randint(5, 200), rng.randint(3, 20),
                                   rng.randint(3, 20))
        return frame_of(frames.make_hits(rng, cells, shift=shift))
    if draw < 0.9 and shift <= EDGE_SHIFT_MAX:
        return edge_frame(rng, edge_cells(rng), shift)
    return frame_of([make_hit(rng, cell, shift, count=MAX_SAMPLES)
                     for cell in frames.mixed_cells(rng, rng.randint(1, 100))])


@case
def stress_chaos(build):
    rng = random.Random(507)
    stim = Stimulus()
    value = 0
    for index in range(90):
        if rng.random() < 0.15:
            stim.traffic(*rng.choice(CHAOS_TRAFFIC))
        if rng.random() < 0.05:
            stim.stall(rng.randint(100, 20000))
        if rng.random() < 0.3:
            value = rng.choice((0, POLICY_DROP)) | rng.randrange(4)
            stim.write(REG_CTRL, value)
        if rng.random() < 0.1:
            stim.write(REG_DRAIN_MAX, rng.getrandbits(32), rng.randrange(16))

        # some frames carry a CTRL write inside, which holds from the next frame on
        beats = chaos_frame(rng, value & MAX_SHIFT).beats()
        if len(beats) > 1 and rng.random() < 0.15:
            cut = rng.randrange(1, len(beats))
            stim.beats(beats[:cut])
            value = rng.choice((0, POLICY_DROP)) | rng.randrange(4)
            stim.write(REG_CTRL, value)
            stim.beats(beats[cut:])
        else:
            stim.beats(beats)

        if index % 30 == 29:
            check_registers(stim)
        elif rng.random() < 0.06:
            mode = rng.choice(("FILL", "WALK", "EMIT", "SCRUB", "LAST"))
            group, count = reset_trigger(rng, build, mode, value & MAX_SHIFT, value & POLICY_DROP)
            stim.reset(mode, count)
            stim.frames(group)
            stim.epoch()
            value = 0
            stim.stall(0)
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim
