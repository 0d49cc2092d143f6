"""Sustained-rate cases: output always ready, input never paused, bound from the ideal schedule."""

import random

import hrl_frames as frames
from hrl_cases import LONG_CASES, case, check_registers
from hrl_frames import MAX_HITS, frame_of, make_hit
from hrl_model import Stimulus

WARMUP_FRAMES = 10
MEASURED_FRAMES = 200
RATE_FRAMES = WARMUP_FRAMES + MEASURED_FRAMES

LONG_CASES.update({"rate_n1024", "rate_random", "rate_alternate", "rate_ramp"})


def rate_frame(rng, hits, samples):
    # plain random samples, because drawing pulse shapes takes most of the time of a long case
    frame_hits = [make_hit(rng, cell, samples=[rng.getrandbits(16) for _ in range(samples)])
                  for cell in frames.mixed_cells(rng, hits)]
    rng.shuffle(frame_hits)
    return frame_of(frame_hits)


def rate_case(seed, sizes, samples=15):
    if len(sizes) < RATE_FRAMES or not all(1 <= size <= MAX_HITS for size in sizes):
        raise ValueError("a rate case needs 210 frames of 1 to 1,024 hits")
    rng = random.Random(seed)
    stim = Stimulus()

    # The traffic item and the window go before the first frame, because any item between
    # two frames lowers tvalid for a cycle.
    stim.traffic(0, 0)
    stim.rate(WARMUP_FRAMES - 1, len(sizes) - 1)
    for size in sizes:
        stim.frame(rate_frame(rng, size, samples))
    check_registers(stim)
    return stim


def equal_case(seed, hits, samples=15):
    return rate_case(seed, [hits] * RATE_FRAMES, samples)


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
    return rate_case(110, [rng.randint(1, MAX_HITS) for _ in range(RATE_FRAMES)])


@case
def rate_alternate(build):
    return rate_case(111, [MAX_HITS, 1] * (RATE_FRAMES // 2))


@case
def rate_ramp(build):
    steps = RATE_FRAMES // 2
    rising = [1 + round((MAX_HITS - 1) * step / (steps - 1)) for step in range(steps)]
    return rate_case(112, rising + rising[::-1])


@case
def rate_one_sample_n1(build):
    return equal_case(113, 1, samples=1)


@case
def rate_one_sample_n64(build):
    return equal_case(114, 64, samples=1)
