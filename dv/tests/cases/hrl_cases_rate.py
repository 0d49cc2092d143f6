"""Sustained-rate cases: output always ready, input never paused, bound from the ideal schedule."""

import random

import hrl_frames as frames
from hrl_cases import LONG_CASES, case, check_registers
from hrl_frames import MAX_HITS, MAX_SAMPLES, NUM_BINS, NUM_CHANNELS, frame_of, make_hit
from hrl_model import Stimulus

WARMUP_FRAMES = 10
MEASURED_FRAMES = 200
RATE_FRAMES = WARMUP_FRAMES + MEASURED_FRAMES
GROUP_REPEATS = 4

LONG_CASES.update({"rate_n1024", "rate_random", "rate_alternate", "rate_ramp"})


def distinct_cells(rng, count):
    return [divmod(index, NUM_BINS) for index in rng.sample(range(NUM_CHANNELS * NUM_BINS), count)]


def rate_frame(rng, hits, samples, cells=frames.mixed_cells):
    # plain random samples, because drawing pulse shapes takes most of the time of a long case
    frame_hits = [make_hit(rng, cell, samples=[rng.getrandbits(16) for _ in range(samples)])
                  for cell in cells(rng, hits)]
    rng.shuffle(frame_hits)
    return frame_of(frame_hits)


def rate_case(seed, shapes, first, last, cells=frames.mixed_cells):
    """Frames of the given (hits, samples), measured over frames first+1 to last."""
    if not all(1 <= hits <= MAX_HITS and 1 <= samples <= MAX_SAMPLES for hits, samples in shapes):
        raise ValueError("a rate frame needs 1 to 1,024 hits of 1 to 28 samples")
    if not 0 <= first < last < len(shapes):
        raise ValueError(f"rate window {first} to {last} outside {len(shapes)} frames")
    rng = random.Random(seed)
    stim = Stimulus()

    # The traffic item and the window go before the first frame, because any item between
    # two frames lowers tvalid for a cycle.
    stim.traffic(0, 0)
    stim.rate(first, last)
    for hits, samples in shapes:
        stim.frame(rate_frame(rng, hits, samples, cells))
    check_registers(stim)
    return stim


def sized_case(seed, sizes, samples=15):
    if len(sizes) < RATE_FRAMES:
        raise ValueError("a sized rate case needs 210 frames")
    return rate_case(seed, [(size, samples) for size in sizes], WARMUP_FRAMES - 1, len(sizes) - 1)


def equal_case(seed, hits, samples=15):
    return sized_case(seed, [hits] * RATE_FRAMES, samples)


def group_case(seed, group):
    # the first group fills the block, the window covers the others
    shapes = group * GROUP_REPEATS
    return rate_case(seed, shapes, len(group) - 1, len(shapes) - 1, cells=distinct_cells)


@case
def rate_n1(build):
    return equal_case(101, 1)


@case
def rate_n2(build):
    return equal_case(102, 2)


@case
def rate_n3(build):
    return equal_case(103, 3)


@case
def rate_n4(build):
    return equal_case(104, 4)


@case
def rate_n8(build):
    return equal_case(105, 8)


@case
def rate_n16(build):
    return equal_case(106, 16)


@case
def rate_n64(build):
    return equal_case(107, 64)


@case
def rate_n1024(build):
    return equal_case(108, MAX_HITS)


@case
def rate_random(build):
    rng = random.Random(109)
    return sized_case(110, [rng.randint(1, MAX_HITS) for _ in range(RATE_FRAMES)])


@case
def rate_alternate(build):
    return sized_case(111, [MAX_HITS, 1] * (RATE_FRAMES // 2))


@case
def rate_ramp(build):
    steps = RATE_FRAMES // 2
    rising = [1 + round((MAX_HITS - 1) * step / (steps - 1)) for step in range(steps)]
    return sized_case(112, rising + rising[::-1])


@case
def rate_one_sample_n1(build):
    return equal_case(113, 1, samples=1)


@case
def rate_one_sample_n64(build):
    return equal_case(114, 64, samples=1)


@case
def rate_long_short(build):
    return group_case(115, [(MAX_HITS, 15)] + [(1, 15)] * 16)


@case
def rate_long_burst(build):
    return group_case(116, [(MAX_HITS, MAX_SAMPLES)] + [(1, 1)] * 200)


@case
def rate_short_hits(build):
    return group_case(117, [(MAX_HITS, 1)] + [(1, 1)] * 100)
