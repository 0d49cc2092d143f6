"""Specification cases: CTRL written in the cycle of an input word, and STATUS through INIT."""

import random

import hrl_frames as frames
from hrl_cases import ALL_REGISTERS, POLICY_DROP, case, check_registers
from hrl_frames import MAX_HITS, Frame, frame_of, make_hit, make_hits, null_frame
from hrl_model import MASK32, REG_CTRL, REG_DRAIN_MAX, REG_STATUS, Stimulus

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
