"""Register cases: reset values, the address map, back-to-back accesses and writes under traffic."""

import random

import hrl_frames as frames
from hrl_cases import ALL_REGISTERS, LONG_CASES, POLICY_DROP, case, check_registers
from hrl_frames import MAX_HITS, frame_of, make_hit, make_hits, null_frame
from hrl_model import (MASK32, REG_ABORTS, REG_CLUSTERS, REG_COLLISIONS, REG_CTRL,
                       REG_DRAIN_LAST, REG_DRAIN_MAX, REG_FRAMES_IN, REG_FRAMES_OUT,
                       REG_HITS_ACCEPTED, REG_HITS_DROPPED, REG_ID, REG_OVERFLOWS, REG_STATUS,
                       REG_VERSION, Stimulus, is_mapped)

APB_SPACE = 0x1000
WALK_SLOT_CYCLES = 5

READ_ONLY = (REG_ID, REG_VERSION, REG_STATUS, REG_FRAMES_IN, REG_FRAMES_OUT, REG_HITS_ACCEPTED,
             REG_HITS_DROPPED, REG_COLLISIONS, REG_CLUSTERS, REG_OVERFLOWS, REG_ABORTS,
             REG_DRAIN_LAST)

# every CTRL field away from its reset value
CTRL_LOADED = POLICY_DROP | 1

LONG_CASES.add("ctl_dropped_limit")


def unmapped_words():
    return [addr for addr in range(0, APB_SPACE, 4) if not is_mapped(addr)]


def two_word_hits(rng, cells):
    return [make_hit(rng, cell, count=rng.randint(1, 4)) for cell in cells]


def load_registers(stim, rng):
    """Traffic that moves CTRL, every counter and both drain registers away from reset."""
    stim.write(REG_CTRL, CTRL_LOADED)
    stim.frame(frames.random_frame(rng, 40, shift=1))

    # a collision, a dropped hit, an abort and an overflow under the drop policy
    cells = frames.scattered_singletons(rng, 6)
    stim.frame(frame_of(make_hits(rng, cells + cells[:1], shift=1)))
    hits = make_hits(rng, frames.mixed_cells(rng, 12), shift=1)
    hits[3] = frames.with_reserved_bit(hits[3], 5)
    stim.frame(frame_of(hits))
    stim.frame(frames.reserved_type(two_word_hits(rng, frames.mixed_cells(rng, 20)), [], 0x5, rng))
    stim.frame(frame_of(two_word_hits(rng, frames.overflow_cells(MAX_HITS + 1))))
    check_registers(stim)


def read_all(stim):
    for addr in ALL_REGISTERS:
        stim.read(addr)


@case
def ctl_reset_values(build):
    rng = random.Random(401)
    stim = Stimulus()
    read_all(stim)

    # a reset in each state, every register read before the first word
    points = [
        ("FILL", 150, [300, 40]),
        ("WALK", 10, [500, 20]),
        ("EMIT", 30, [400, 50]),
        ("LAST", 6, [200, 30]),
    ]
    for mode, count, sizes in points:
        load_registers(stim, rng)
        stim.reset(mode, count)
        stim.frames([frames.random_frame(rng, size) for size in sizes])
        stim.epoch()
        read_all(stim)

    load_registers(stim, rng)
    stim.reset("SCRUB", 0)
    aborted = frames.reserved_type(make_hits(rng, frames.mixed_cells(rng, 700)), [], 0xA, rng)
    stim.frames([aborted, frames.random_frame(rng, 60)])
    stim.epoch()
    read_all(stim)

    # a reset inside INIT after CTRL was written
    stim.write(REG_CTRL, CTRL_LOADED)
    stim.read(REG_CTRL)
    stim.write(REG_DRAIN_MAX, MASK32)
    stim.reset("INIT", 700)
    stim.epoch()
    read_all(stim)
    stim.frames([frames.random_frame(rng, 25), null_frame()])
    check_registers(stim)
    return stim


@case
def ctl_address_map(build):
    rng = random.Random(402)
    stim = Stimulus()
    load_registers(stim, rng)
    stim.write(REG_CTRL, POLICY_DROP | 2)

    # every unmapped word, each low-bit offset in turn
    unmapped = unmapped_words()
    for index, addr in enumerate(unmapped):
        stim.error(addr | index % 4)
    read_all(stim)

    # writes of all ones to every unmapped word, so any alias of CTRL or DRAIN_MAX shows
    for index, addr in enumerate(unmapped):
        stim.write(addr | index % 4, MASK32, 0xF)
        if index % 16 == 15:
            stim.read(REG_CTRL)
            stim.read(REG_DRAIN_MAX)
            stim.read(REG_FRAMES_IN)
    read_all(stim)

    # writes to the read-only registers are ignored without an error
    for addr in READ_ONLY:
        stim.write(addr, 0)
        stim.write(addr, MASK32)
        stim.write(addr | 0x1, 0x5A5A_5A5A, 0x5)
        stim.read(addr)
    read_all(stim)

    # paddr bits 1:0 are ignored on mapped registers
    for addr in ALL_REGISTERS:
        for low in (1, 2, 3):
            stim.read(addr | low)
    stim.write(REG_CTRL | 0x3, 0x0000_0001, 0x3)
    stim.read(REG_CTRL | 0x1)
    stim.write(REG_DRAIN_MAX | 0x2, 0, 0x0)
    stim.read(REG_DRAIN_MAX)

    # counters go on from where they were
    stim.frames([frames.random_frame(rng, 30, shift=1), null_frame()])
    check_registers(stim)
    return stim


def random_access(stim, rng, unmapped, steady_only):
    draw = rng.random()
    if draw < 0.3:
        stim.write(REG_CTRL | rng.randrange(4), rng.getrandbits(32), rng.randrange(16))
    elif draw < 0.55:
        stim.read(REG_CTRL | rng.randrange(4))
    elif draw < 0.65:
        stim.error(rng.choice(unmapped) | rng.randrange(4))
    elif draw < 0.75:
        stim.write(rng.choice(unmapped) | rng.randrange(4), rng.getrandbits(32), rng.randrange(16))
    elif draw < 0.85:
        stim.read(rng.choice((REG_ID, REG_VERSION)))
    elif steady_only:
        stim.write(rng.choice((REG_ID, REG_VERSION)), rng.getrandbits(32), rng.randrange(16))
    else:
        addr = rng.choice(READ_ONLY + (REG_DRAIN_MAX,))
        stim.write(addr, rng.getrandbits(32), rng.randrange(16))
        stim.read(rng.choice(ALL_REGISTERS))


@case
def ctl_back_to_back(build):
    rng = random.Random(403)
    stim = Stimulus()
    unmapped = unmapped_words()

    # runs of accesses at idle, a write and its read back in consecutive transfers
    load_registers(stim, rng)
    for _ in range(600):
        random_access(stim, rng, unmapped, steady_only=False)
    stim.write(REG_CTRL, 0)
    stim.read(REG_CTRL)
    stim.write(REG_DRAIN_MAX, 0)
    stim.read(REG_DRAIN_MAX)
    stim.read(REG_DRAIN_LAST)
    check_registers(stim)

    # the same between the words of frames that are still filling and draining, with CTRL left at
    # the value each frame is built for before its first word
    stim.traffic(0, 20)
    for index in range(16):
        shift = index % 3
        stim.write(REG_CTRL, rng.choice((0, POLICY_DROP)) | shift)
        beats = frames.random_frame(rng, rng.randint(5, 60), shift=shift).beats()
        cut = rng.randrange(1, len(beats))
        stim.beats(beats[:cut])
        for _ in range(rng.randint(1, 8)):
            random_access(stim, rng, unmapped, steady_only=True)
        stim.beats(beats[cut:])
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


@case
def ctl_drain_clear(build):
    """DRAIN_MAX cleared by a write in the cycles around the end of a short walk."""
    rng = random.Random(404)
    stim = Stimulus()
    stim.traffic(0, 0)
    for hits in range(4):
        drain = WALK_SLOT_CYCLES * hits + 1
        for delay, late in [(delay, late) for delay in range(21) for late in (0, 1)
                            if delay or not late]:
            stim.frame(frame_of(two_word_hits(rng, frames.mixed_cells(rng, 20))))
            stim.quiesce()
            stim.read(REG_DRAIN_MAX)

            # The write lands before or after the release of the short frame, so DRAIN_MAX then
            # holds its drain or zero. The model cannot tell which and compares only the bits
            # outside that drain, where the earlier maximum has some. The testbench checks the
            # whole value against a probe run that reads DRAIN_LAST in the cycle of each write.
            cells = frames.scattered_singletons(rng, hits)
            stim.frame(frame_of(two_word_hits(rng, cells)) if hits else null_frame())
            for index in range(delay):
                stim.read(REG_ID)

                # ends a run of back-to-back reads, which moves the write by one cycle
                if late and index == 0:
                    stim.traffic(0, 0)
            stim.write(REG_DRAIN_MAX, rng.getrandbits(32), rng.randrange(16))
            stim.quiesce()
            stim.read(REG_DRAIN_MAX, MASK32 & ~drain)
            stim.read(REG_DRAIN_LAST)
    check_registers(stim)
    return stim


@case
def ctl_config_drain(build):
    rng = random.Random(405)
    stim = Stimulus()

    # CTRL written after every frame while earlier frames wait, walk and leave behind a stalled
    # output, with overflow frames under both policies
    for round_index in range(2):
        stim.stall(15000 if round_index == 0 else 0)
        stim.traffic(0, 0 if round_index == 0 else 40)
        for index in range(14):
            shift = rng.randrange(4)
            policy = rng.choice((0, POLICY_DROP))
            stim.write(REG_CTRL, policy | shift)
            if index % 5 == 2:
                cells = frames.overflow_cells(MAX_HITS + 3)
                stim.frame(frame_of([make_hit(rng, cell, shift=shift, count=2) for cell in cells]))
            elif index % 5 == 4:
                # built for another shift, so some bins land past the last one
                stim.frame(frames.random_frame(rng, 80, shift=shift + 1))
            else:
                stim.frame(frames.random_frame(rng, rng.randint(1, 300), shift=shift))
        stim.write(REG_CTRL, 0)
        check_registers(stim)
    return stim


@case
def ctl_dropped_limit(build):
    """More than 65,535 dropped hit headers in one frame, past the width of DROPPED."""
    rng = random.Random(406)
    stim = Stimulus()
    stim.traffic(0, 0)
    dropped = 65_536 + 3
    cells = frames.scattered_singletons(rng, 4)
    hits = [frames.with_reserved_bit(make_hit(rng, cells[0], count=1), 1) for _ in range(dropped)]
    hits[100:100] = two_word_hits(rng, cells[1:])
    stim.frame(frame_of(hits))
    stim.frame(frames.random_frame(rng, 10))
    check_registers(stim)
    return stim


@case
def ctl_config_edge(build):
    rng = random.Random(407)
    stim = Stimulus()
    stim.traffic(0, 0)

    # CTRL written in the cycle before the first word of a frame and again two cycles after it,
    # from an idle engine so the first word is taken at once
    for index in range(30):
        shift = rng.randrange(4)
        policy = rng.choice((0, POLICY_DROP))
        if index % 6 == 5:
            cells = frames.overflow_cells(MAX_HITS + 1)
            frame = frame_of([make_hit(rng, cell, shift=shift, count=1) for cell in cells])
        else:
            frame = frames.random_frame(rng, rng.randint(1, 40), shift=shift)
        if index % 3 == 1:
            # the first word is a null word, which takes the sample all the same
            frame.words[0:0] = [0] * rng.randint(1, 3)
        beats = frame.beats()
        stim.quiesce()
        stim.write(REG_CTRL, policy | shift)
        stim.beats(beats[:1])
        stim.write(REG_CTRL, (policy ^ POLICY_DROP) | (shift + 1 + rng.randrange(15)) % 16)
        stim.beats(beats[1:])
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


@case
def ctl_counter_width(build):
    rng = random.Random(408)
    stim = Stimulus()
    stim.traffic(0, 0)

    # ABORTS and COLLISIONS past 8 bits
    for _ in range(300):
        stim.frame(frames.reserved_type([], [], rng.choice((0x2, 0x8, 0xF)), rng))
    cell = (rng.randrange(frames.NUM_CHANNELS), rng.randrange(frames.NUM_BINS))
    stim.frame(frame_of([make_hit(rng, cell, count=1) for _ in range(301)]))
    check_registers(stim)
    return stim
