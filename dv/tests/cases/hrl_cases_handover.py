"""Cases on the hand-over between the two frame contexts and on the first cycles after INIT."""

import random

import hrl_frames as frames
import hrl_rate
from hrl_cases import check_registers, case
from hrl_cases_flow import (cost_of, frame_of_words, one_hit_frame, schedule_of_costs,
                            short_frame)
from hrl_frames import make_hit, frame_of, null_frame
from hrl_model import REG_ID, REG_STATUS, Stimulus

WALK_HITS = 6
FOLLOW_HITS = 5

# The walk of a frame sent to an idle engine starts this many cycles after its tlast is accepted,
# the earliest that the interface specification allows (section Busy bits).
WALK_START_CYCLES = 11

# A LAST reset asserts rst_n in the second cycle after its count runs out.
RESET_LAST_DELAY = 2

# the reset sweep runs this many cycles either side of the prefetch cycle
RESET_SPREAD = 8


def schedule_of(group):
    return schedule_of_costs(map(cost_of, group))


def one_hit_pair(rng):
    """A two-word and an eight-word one-hit frame, sent straight after INIT."""
    cells = frames.scattered_singletons(rng, 2)
    return [frame_of([make_hit(rng, cells[0], count=1)]),
            frame_of([make_hit(rng, cells[1], count=28)])]


@case
def walk_handover(build):
    rng = random.Random(301)
    stim = Stimulus()
    stim.traffic(0, 0)
    stim.frames(one_hit_pair(rng))
    stim.quiesce()

    # The second frame arrives right behind the first, with a word count that moves the end of
    # its fill across the release of the first. Its walk then starts in that release cycle,
    # through the prefetch, or in one of the cycles after it from idle.
    gaps = set()
    for flip in (False, True):
        if flip:
            stim.frame(null_frame())
            stim.quiesce()
        for extra in range(-4, 6):
            walk = short_frame(rng, WALK_HITS)
            follow = frame_of_words(rng, FOLLOW_HITS,
                                    hrl_rate.WALK_SLOT_CYCLES * WALK_HITS + extra)
            schedule = schedule_of([walk, follow])
            gaps.add(schedule.commit[1] + hrl_rate.COMMIT_WALK_CYCLES - schedule.release[0])
            stim.frames([walk, follow])
            stim.quiesce()
            stim.read(REG_STATUS)
    if not {0, 1, 2}.issubset(gaps):
        raise ValueError(f"follow frames ready at {sorted(gaps)} cycles from the release")

    # the same at a context-limited rate, where the third frame commits from the release on
    stim.frames([frame_of([make_hit(rng, cell, count=1)])
                 for cell in frames.scattered_singletons(rng, 40)])
    check_registers(stim)
    return stim


@case
def reset_prefetch(build):
    rng = random.Random(302)
    stim = Stimulus()
    walk_hits = 8
    offsets = range(-RESET_SPREAD, RESET_SPREAD + 1)
    for index, offset in enumerate(list(offsets) * 2):
        stim.traffic(0, 0)
        stim.frames(one_hit_pair(rng) if index < len(offsets) else one_hit_pair(rng)[:1])
        stim.quiesce()

        # reset around the cycle in which the fourth cycle of the last slot of the first frame
        # reads the entry of the second
        walk = short_frame(rng, walk_hits)
        follow = short_frame(rng, 3)
        schedule = schedule_of([walk, follow])
        if schedule.start[1] != schedule.release[0]:
            raise ValueError("the second frame does not follow the first without a gap")
        prefetch = WALK_START_CYCLES + hrl_rate.WALK_SLOT_CYCLES * (walk_hits - 1) + 3
        stim.reset("LAST", prefetch - RESET_LAST_DELAY + offset)
        stim.frames([walk, follow, one_hit_frame(rng)])
        stim.epoch()
        stim.read(REG_ID)

    stim.traffic(0, 0)
    stim.frames(one_hit_pair(rng) + [short_frame(rng, 50), null_frame()])
    check_registers(stim)
    return stim
