"""Specification cases: CTRL written in the cycle of an input word, STATUS through INIT and every
register in the first cycle out of reset."""

import random

import hrl_frames as frames
from hrl_cases import ALL_REGISTERS, POLICY_DROP, case, check_registers
from hrl_cases_flow import one_hit_frame
from hrl_cases_stress import aborted_frame, overflow_frame, reset_trigger
from hrl_frames import MAX_HITS, Frame, frame_of, make_hit, make_hits, null_frame
from hrl_model import (INIT_CYCLES, MASK32, REG_CTRL, REG_DRAIN_MAX, REG_HITS_DROPPED, REG_ID,
                       REG_OVERFLOWS, REG_STATUS, REG_VERSION, Stimulus)

RAW_TIME_MAX = frames.RAW_TIME_MAX

# the largest shift at which raw times still reach bins 0 to 3
WIDE_SHIFT = 10

# about four STATUS reads every nine cycles, so this many cover the 2,048 cycles of INIT
INIT_READS = 1000


def shifted_frame(rng, count, shift):
    """Random clusters in the first bins, which a raw time reaches at every shift up to 10."""
    bins = min(4, (RAW_TIME_MAX >> shift) + 1)
    cells = [(channel, time_bin % bins) for channel, time_bin in frames.mixed_cells(rng, count)]
    return frame_of(make_hits(rng, cells, shift=shift))


def send_with_write(stim, frame, position, value):
    """The frame with a CTRL write whose access phase is the cycle of the word at position."""
    beats = frame.beats()
    stim.beats(beats[:position + 1])
    stim.write_beside_word(REG_CTRL, value, 0)
    stim.beats(beats[position + 1:])


@case
def spec_ctrl_word_cycle(build):
    rng = random.Random(501)
    stim = Stimulus()
    stim.traffic(0, 0)
    stim.frame(shifted_frame(rng, 10, 0))

    # Each frame starts on an idle engine, so its words are taken as they are offered. The write
    # meets the first word, a later word or the last word, and the next frame, written for the
    # new value, must take it.
    shift = 0
    for index in range(24):
        frame = shifted_frame(rng, rng.randint(1, 30), shift)
        words = len(frame.beats())
        position = (0, 1, words - 1, rng.randrange(words))[index % 4]
        new_shift = rng.choice([value for value in range(WIDE_SHIFT + 1) if value != shift])
        stim.quiesce()
        send_with_write(stim, frame, position, new_shift)
        shift = new_shift
    stim.frame(shifted_frame(rng, 10, shift))

    # a frame of one word, a null word first, and a lone header with tlast
    for first in (null_frame(), Frame(words=[0, 0] + make_hit(rng, (5, 1)).words()),
                  frames.header_with_tlast([], rng)):
        new_shift = (shift + 7) % (WIDE_SHIFT + 1)
        stim.quiesce()
        send_with_write(stim, first, 0, new_shift)
        stim.frame(shifted_frame(rng, 5, new_shift))
        shift = new_shift

    # the same while earlier frames walk and wait behind a stalled output, which leaves the
    # commit queue and the payload with room for the next word
    stim.quiesce()
    stim.stall(3000)
    for index in range(8):
        frame = shifted_frame(rng, rng.randint(50, 200), shift)
        new_shift = rng.choice([value for value in range(WIDE_SHIFT + 1) if value != shift])
        send_with_write(stim, frame, 0 if index % 2 else len(frame.beats()) - 1, new_shift)
        shift = new_shift
    stim.frame(shifted_frame(rng, 10, shift))

    # OVF_POLICY written with the first word of a 1,025-hit frame, either way
    for policy in (POLICY_DROP, 0, POLICY_DROP):
        frame = frame_of([make_hit(rng, cell, count=1)
                          for cell in frames.overflow_cells(MAX_HITS + 1)])
        stim.quiesce()
        stim.write(REG_CTRL, POLICY_DROP - policy)
        send_with_write(stim, frame, 0, policy)
        stim.frame(shifted_frame(rng, 20, 0))
    stim.write(REG_CTRL, 0)
    check_registers(stim)
    return stim


def read_through_init(stim, rng):
    """STATUS back to back from the first cycle out of reset to past INIT, with register writes
    and reads of unmapped words among them."""
    for index in range(INIT_READS):
        stim.read(REG_STATUS)
        if index % 50 == 10:
            stim.write(REG_CTRL, rng.getrandbits(32), rng.randrange(16))
            stim.read(REG_CTRL)
        if index % 50 == 30:
            stim.error(0x040 + 4 * rng.randrange(1000))
            stim.write(REG_DRAIN_MAX, MASK32)
    stim.write(REG_CTRL, 0)
    for addr in ALL_REGISTERS:
        stim.read(addr)


@case
def spec_init_status(build):
    rng = random.Random(502)
    stim = Stimulus()
    read_through_init(stim, rng)
    stim.frames([frames.random_frame(rng, 40), null_frame()])
    check_registers(stim)

    # INIT again after a reset under traffic, and after a reset inside the INIT that follows
    stim.reset("FILL", 100)
    stim.frames([frames.random_frame(rng, 200), frames.random_frame(rng, 30)])
    stim.epoch()
    read_through_init(stim, rng)
    stim.frame(frames.random_frame(rng, 10))
    stim.reset("FILL", 0)
    stim.frame(frames.random_frame(rng, 10))
    stim.epoch()
    stim.reset("INIT", 900)
    stim.frame(frames.random_frame(rng, 10))
    stim.epoch()
    read_through_init(stim, rng)
    stim.frames([frames.random_frame(rng, 25), null_frame()])
    check_registers(stim)
    return stim


# registers read in the first cycle out of reset, each after resets in these states
FIRST_READ_MODES = {REG_STATUS: ("FILL", "WALK", "EMIT", "SCRUB", "LAST", "INIT"),
                    REG_CTRL: ("FILL", "LAST", "INIT")}
COUNTER_READ_MODES = (("WALK", "EMIT"), ("FILL", "SCRUB"), ("LAST", "EMIT"))
UNMAPPED_WORDS = (0x038, 0xFFC)


def counted_traffic(stim, rng, addr, shift, policy):
    """Frames that move every counter and both drain registers away from zero."""
    stim.frame(frames.random_frame(rng, rng.randint(20, 200), shift))
    cells = frames.mixed_cells(rng, 40)
    cells += [rng.choice(cells) for _ in range(3)]
    stim.frame(frame_of(make_hits(rng, cells, shift=shift)))
    stim.frame(aborted_frame(rng, rng.randint(1, 60), shift))
    stim.frame(frames.header_with_tlast(make_hits(rng, frames.mixed_cells(rng, 5), shift=shift),
                                        rng, shift))
    if addr in (REG_OVERFLOWS, REG_HITS_DROPPED):
        stim.frame(overflow_frame(rng, rng.randint(0, 3)))
    stim.frame(null_frame())


def first_read_epoch(stim, rng, build, mode, addr):
    """One epoch that ends in a reset of the given state, with a read of addr in the first cycle
    out of it."""
    shift = rng.randint(1, 3)
    policy = rng.choice((0, POLICY_DROP))
    if mode == "INIT":
        # CTRL and DRAIN_MAX written during INIT, then a reset before INIT ends
        stim.write(REG_CTRL, policy | shift)
        stim.write(REG_DRAIN_MAX, MASK32)
        stim.reset("INIT", rng.randint(40, INIT_CYCLES - 1), read=addr)
        stim.frame(one_hit_frame(rng))
        stim.epoch()
        return

    stim.write(REG_CTRL, policy | shift)
    counted_traffic(stim, rng, addr, shift, policy)
    stim.quiesce()
    group, count = reset_trigger(rng, build, mode, shift, policy)
    stim.reset(mode, count, read=addr)
    stim.frames(group)
    stim.epoch()


@case
def spec_reset_first_read(build):
    rng = random.Random(503)
    stim = Stimulus()
    reads = []
    for addr in ALL_REGISTERS:
        if addr in FIRST_READ_MODES:
            modes = FIRST_READ_MODES[addr]
        elif addr in (REG_ID, REG_VERSION):
            modes = (rng.choice(("FILL", "EMIT")),)
        else:
            modes = COUNTER_READ_MODES[len(reads) % len(COUNTER_READ_MODES)]
        reads += [(addr, mode) for mode in modes]
    reads += [(addr, "EMIT") for addr in UNMAPPED_WORDS]
    rng.shuffle(reads)
    for addr, mode in reads:
        first_read_epoch(stim, rng, build, mode, addr)
    stim.frames([frames.random_frame(rng, 30), null_frame()])
    check_registers(stim)
    return stim


def full_frame(rng):
    """Exactly MAX_HITS complete hits of two to three words, as realistic clusters."""
    return frame_of([make_hit(rng, cell, count=rng.randint(1, 8))
                     for cell in frames.mixed_cells(rng, MAX_HITS)])


def after_full_frame(rng, kind):
    """A frame of MAX_HITS complete hits and a tail. Only a complete hit after them overflows."""
    frame = full_frame(rng)
    cell = (rng.randrange(frames.NUM_CHANNELS), rng.randrange(frames.NUM_BINS))
    if kind == "lone header":
        frame.add_word(make_hit(rng, cell).header())
    elif kind == "cut hit":
        hit = make_hit(rng, cell, count=rng.randint(9, frames.MAX_SAMPLES))
        frame.add_hit(hit)
        frame.last_at = len(frame.words) - 1 - rng.randint(1, len(hit.sample_words()) - 1)
    elif kind == "reserved bit":
        frame.add_hit(frames.with_reserved_bit(make_hit(rng, cell), rng.choice((0, 23, 29, 31))))
        frame.add_word(rng.getrandbits(60))
    elif kind == "late bin, then a hit":
        frame.add_hit(frames.late_bin_hit(rng))
        frame.add_hit(make_hit(rng, cell))
    elif kind == "bad count":
        frame.add_hit(frames.with_count(make_hit(rng, cell, count=4), rng.choice((0, 29, 31))))
    elif kind == "reserved type":
        frame.add_word(rng.randint(0x2, 0xF) << 60 | rng.getrandbits(60))
        frame.add_hit(make_hit(rng, cell))
    elif kind == "null words":
        frame.add_word(0).add_word(rng.getrandbits(60))
    elif kind == "collision":
        # the 1,025th complete hit lands in the cell of a kept hit
        first = (frame.words[0] >> 40) & 0xFF, frame.words[0] >> 48 & 0xFFF
        frame.add_hit(frames.InputHit(channel=first[0], raw_time=first[1], samples=[7, 9]))
    return frame


OVERFLOW_EDGE_TAILS = ("lone header", "cut hit", "reserved bit", "late bin, then a hit",
                       "bad count", "reserved type", "null words", "collision")


@case
def spec_overflow_edge(build):
    rng = random.Random(504)
    stim = Stimulus()
    for policy in (0, POLICY_DROP, 0):
        stim.write(REG_CTRL, policy)
        tails = list(OVERFLOW_EDGE_TAILS)
        rng.shuffle(tails)
        for kind in tails:
            stim.frame(after_full_frame(rng, kind))
            stim.frame(frames.random_frame(rng, rng.randint(1, 20)))
        check_registers(stim)
    stim.write(REG_CTRL, 0)
    return stim
