"""Frame-flow cases: commit queue, emission rings and payload ring under load."""

import math
import random
from dataclasses import dataclass

import hrl_frames as frames
import hrl_rate
from hrl_cases import LONG_CASES, POLICY_DROP, case, check_registers
from hrl_frames import MAX_HITS, Frame, frame_of, make_hit, null_frame
from hrl_model import (BUILD_F, REG_CTRL, REG_FRAMES_IN, REG_FRAMES_OUT, REG_ID,
                       REG_STATUS, STATUS_ALWAYS_ZERO, Stimulus, process_frame)

COMMIT_QUEUE_DEPTH = 2048
STACK_RING_DEPTH = 8192
RECORD_RING_DEPTH = 4096
EMIT_FRAMES = 4096
PAYLOAD_SEGMENTS = 12
SEGMENT_WORDS = 2048
PAYLOAD_WORDS = PAYLOAD_SEGMENTS * SEGMENT_WORDS
NUM_CTX = 2

# From an empty block whose write position is at offset x of the open segment, the payload takes
# PAYLOAD_WORDS - x words before the input is held. The held check allows the most. The fill bound
# allows one word less than the least, because a frame that ends on the last word taken can still
# have a null word held behind it.
PAYLOAD_TAKEN_MAX = PAYLOAD_WORDS
PAYLOAD_TAKEN_MIN = PAYLOAD_WORDS - SEGMENT_WORDS

# The testbench watchdog fires after 50,000 cycles without a transfer, so every stall leaves the
# input blocked for well under that.
LONG_STALL = 40000

# a fill measured under a stall must end this long before the stall does
FILL_SLACK = 2000
FILL_MARGIN = 5000

# A reset point that a block built to the specification reaches under this stall, twice the
# watchdog, so a block that holds the input back earlier fails on the watchdog.
RESET_STALL = 100000


LONG_CASES.update({"flow_ring_wrap", "flow_rings_full", "flow_queue_full"})


# hits and frames

def hit_of_words(rng, cell, words):
    """Hit of one header and words - 1 sample words, with a sample count drawn to match."""
    return make_hit(rng, cell, count=rng.randint(4 * words - 7, 4 * words - 4))


def short_hits(rng, cells):
    return [hit_of_words(rng, cell, 2) for cell in cells]


def frame_of_words(rng, count, words):
    """Frame of count hits whose words add up to exactly words."""
    extra = words - 2 * count
    if not 0 <= extra <= 6 * count:
        raise ValueError(f"{count} hits cannot take {words} words")
    sizes = [2 + extra // count] * count
    for index in rng.sample(range(count), extra % count):
        sizes[index] += 1
    cells = frames.mixed_cells(rng, count)
    hits = [hit_of_words(rng, cell, size) for cell, size in zip(cells, sizes)]
    rng.shuffle(hits)
    frame = frame_of(hits)
    if cost_of(frame).words != words:
        raise ValueError(f"frame of {count} hits holds {cost_of(frame).words} words, not {words}")
    return frame


def words_of(group):
    return sum(len(frame.beats()) for frame in group)


def short_frame(rng, count):
    return frame_of(short_hits(rng, frames.mixed_cells(rng, count)))


def chain_frame(rng, count=MAX_HITS, words=None, far_end=False):
    """One unbranched cluster entered at an end, so its first emitted hit is its last walked."""
    cells = frames.zigzag(count, start_bin=rng.randint(0, 55))
    if words is None:
        hits = [hit_of_words(rng, cell, rng.randint(2, 8)) for cell in cells]
    else:
        hits = [hit_of_words(rng, cell, words) for cell in cells]
    entry = hits.pop(len(hits) - 1 if far_end else 0)
    rng.shuffle(hits)
    frame = frame_of(hits + [entry])
    if len(result_of(frame).clusters) != 1:
        raise ValueError("chain frame is not one cluster")
    return frame


def one_hit_frame(rng):
    cell = (rng.randrange(frames.NUM_CHANNELS), rng.randrange(frames.NUM_BINS))
    return frame_of([make_hit(rng, cell)])


def zero_hit_frame(rng):
    """A frame that sends no hit, mostly the single null word."""
    draw = rng.random()
    if draw < 0.7:
        return null_frame()
    if draw < 0.8:
        return Frame(words=[0, rng.getrandbits(60), 0])
    if draw < 0.9:
        return frames.header_with_tlast([], rng)
    hit = frames.with_reserved_bit(make_hit(rng, (30, 30)), rng.choice((0, 23, 30)))
    return frame_of([hit])


def aborted_frame(rng, count, word_type):
    hits = short_hits(rng, frames.mixed_cells(rng, count))
    after = short_hits(rng, frames.mixed_cells(rng, 5))
    return frames.reserved_type(hits, after, word_type, rng)


# what each frame takes from the buffers, from the reference model

@dataclass
class Cost:
    hits: int
    words: int
    entries: int
    beats: int


def result_of(frame):
    """The model's result at shift 0 under the keep policy, kept with the frame for reuse."""
    if "flow_result" not in frame.__dict__:
        frame.flow_result = process_frame(frame.beats(), 0, False, 0)
    return frame.flow_result


def cost_of(frame):
    result = result_of(frame)
    words = sum(len(hit.words) for hit in result.hits)
    return Cost(hits=result.accepted, words=words, entries=result.committed + 1,
                beats=len(frame.beats()))


def schedule_of_costs(costs):
    """The ideal schedule of frames given by cost_of, whose output is not needed."""
    return hrl_rate.ideal_schedule(
        [hrl_rate.FrameCost(cost.hits, cost.words, 0, cost.beats) for cost in costs])


def absorbed(costs, build, payload_words):
    """Frames that walk, and frames taken in whole, while the output is stalled.

    Frames walk while the rings have room, two more wait in the frame contexts and the rest fit
    in the commit queue. In F the words of the frames taken must also fit in payload_words. The
    words that an aborted frame or a hit cut short by tlast stores are not counted, which can
    only raise the figure.
    """
    stack = records = walked = 0
    while walked < len(costs):
        hits = costs[walked].hits
        if (records + hits > RECORD_RING_DEPTH or walked + 1 > EMIT_FRAMES
                or (build == BUILD_F and stack + 2 * hits > STACK_RING_DEPTH)):
            break
        stack += 2 * hits
        records += hits
        walked += 1
    count = walked + NUM_CTX
    queue = 0
    while count < len(costs) and queue + costs[count].entries <= COMMIT_QUEUE_DEPTH:
        queue += costs[count].entries
        count += 1
    count = min(count, len(costs))
    if build == BUILD_F:
        words = 0
        for position, cost in enumerate(costs):
            words += cost.words
            if words > payload_words:
                count = min(count, position)
                break
    return walked, count


def fill_cycles(costs, walked, count):
    """Cycles in which a block built to the specification takes the first count frames.

    Frame k is committed from the release of the walk of frame k-2 and after the commits of
    frame k-1, so the frames in the contexts are in once the ideal schedule has committed the
    second of them, and the frames in the queue need at most their own words after that.
    """
    if count >= walked + NUM_CTX:
        schedule = schedule_of_costs(costs[:walked + NUM_CTX])
        contexts_in = schedule.commit[-1] + hrl_rate.COMMIT_START_CYCLES
        return contexts_in + sum(cost.beats for cost in costs[walked + NUM_CTX:count])
    if sum(cost.entries for cost in costs[NUM_CTX:count]) <= COMMIT_QUEUE_DEPTH:
        return sum(cost.beats for cost in costs[:count])
    return None


def stalled_round(stim, group, build, measure=True):
    """Send group under a long output stall, which must hold the input back.

    When measured, the words the buffers can hold must be taken well before the stall ends, so
    a queue, ring or payload smaller than specified fails the throughput window.
    """
    costs = [cost_of(frame) for frame in group]
    walked, count = absorbed(costs, build, PAYLOAD_TAKEN_MAX)
    # one more frame may sit half parsed in front of the queue
    if count + 1 >= len(group):
        raise ValueError("the stalled frames fit in the buffers, so the input is never held")
    stim.stall(LONG_STALL)
    if measure:
        walked, count = absorbed(costs, build, PAYLOAD_TAKEN_MIN)
        results = [result_of(frame) for frame in group[:count]]
        if any(result.abort or result.format_error for result in results):
            raise ValueError("the fill counts no payload words of aborted or cut frames")
        cycles = fill_cycles(costs, walked, count)
        if cycles is None or cycles + FILL_SLACK > LONG_STALL - FILL_MARGIN:
            raise ValueError(f"cannot bound the fill of {count} frames under the stall")
        stim.throughput(words_of(group[:count]), cycles + FILL_SLACK)
    stim.frames(group)


def straddles(start, size, depth):
    return int(start % depth + size > depth)


@dataclass
class RingUse:
    stack: int = 0
    records: int = 0
    payload: int = 0
    stack_straddles: int = 0
    record_straddles: int = 0
    payload_straddles: int = 0

    def add(self, cost):
        if cost.hits:
            self.stack_straddles += straddles(self.stack, 2 * cost.hits, STACK_RING_DEPTH)
            self.record_straddles += straddles(self.records, cost.hits, RECORD_RING_DEPTH)
            self.stack += 2 * cost.hits
            self.records += cost.hits
        if cost.words:
            self.payload_straddles += straddles(self.payload, cost.words, PAYLOAD_WORDS)
            self.payload += cost.words


def quiet_status(stim):
    stim.quiesce()
    stim.read(REG_STATUS)
    stim.read(REG_FRAMES_OUT)


# ring wrap

def filler_frames(rng, words):
    """Frames of hits of about six words that store exactly words, which must not be 1."""
    group = []
    while words:
        size = min(words, rng.randint(10, 1500))
        if words - size == 1:
            size -= 1
        group.append(frame_of_words(rng, math.ceil(size / 6), size))
        words -= size
    return group


@case
def flow_ring_wrap(build):
    rng = random.Random(201)
    stim = Stimulus()
    stim.traffic(0, 40)
    group = []

    # small frames walk the rings round several times, many to a payload segment
    for index in range(2000):
        group.append(short_frame(rng, 5) if index % 2 else
                     frame_of(frames.make_hits(rng, frames.mixed_cells(rng, 7))))

    # Full frames of 2,048 to 8,192 words, every second one placed close enough to the payload
    # ring end to straddle it. The words between them are filled with smaller frames, and a gap
    # of one word cannot be filled, so such a frame starts a word later.
    use = RingUse()
    for frame in group:
        use.add(cost_of(frame))
    sizes = (8192, 2049, 6145, 4096, 2048, 4097, 6144, 8191, 3000, 5000, 7000, 8192)
    for index, words in enumerate(sizes):
        frame = frame_of_words(rng, MAX_HITS, words)
        if index % 2 == 0:
            start = rng.randint(PAYLOAD_WORDS + 1 - words, PAYLOAD_WORDS)
            gap = (start - use.payload) % PAYLOAD_WORDS
            for filler in filler_frames(rng, gap + 1 if gap == 1 else gap):
                group.append(filler)
                use.add(cost_of(filler))
        group.append(frame)
        use.add(cost_of(frame))
    counted = len(group)

    # 1,024 hits of 8 words with dropped hits and null words between them
    hits = [hit_of_words(rng, cell, 8) for cell in frames.mixed_cells(rng, MAX_HITS + 2)]
    hits.insert(300, frames.with_reserved_bit(hit_of_words(rng, (40, 40), 8), 30))
    hits.insert(700, frames.late_bin_hit(rng))
    frame = frame_of(hits[:500])
    frame.add_word(0).add_word(rng.getrandbits(60))
    frame.add_hits(hits[500:])
    group.append(frame)

    for index in range(600):
        count = rng.choice([1, 3, 5, 6, 7, 9])
        group.append(short_frame(rng, count) if index % 3 else
                     frame_of(frames.make_hits(rng, frames.mixed_cells(rng, count))))
    group.append(frame_of_words(rng, MAX_HITS, 8192))

    for frame in group[counted:]:
        use.add(cost_of(frame))
    turns = (use.stack // STACK_RING_DEPTH, use.records // RECORD_RING_DEPTH,
             use.payload // PAYLOAD_WORDS)
    straddles = (use.stack_straddles, use.record_straddles, use.payload_straddles)
    if min(turns) < 3 or min(straddles) < 3:
        raise ValueError(f"rings turn {turns} times with {straddles} straddling reservations")

    stim.frames(group)
    check_registers(stim)
    return stim


# both rings round once in five frames, short enough for the gate-level test

@case
def flow_ring_wrap_short(build):
    rng = random.Random(208)
    stim = Stimulus()
    group = []
    for count in (1000, 1000, 1000, 1000, 300):
        taken = set()
        cells = []
        for _ in range(10):
            cells += frames.place(rng, frames.straight_track(0, 0, 4), taken)
            taken.update(cells)
        cells += frames.scattered_singletons(rng, count - len(cells), taken)
        group.append(frame_of(short_hits(rng, cells)))

    # one stack entry per hit and per cluster, one record per cluster, and the last frame's
    # entries straddle the end of both rings
    stack = 0
    records = 0
    for frame in group[:-1]:
        result = result_of(frame)
        stack += result.accepted + len(result.clusters)
        records += len(result.clusters)
    last = result_of(group[-1])
    if not (stack < STACK_RING_DEPTH < stack + last.accepted + len(last.clusters)
            and records < RECORD_RING_DEPTH < records + len(last.clusters)):
        raise ValueError(f"the last frame starts at stack {stack} and record {records}")

    stim.frames(group)
    check_registers(stim)
    return stim


# full rings under a stalled output

@case
def flow_rings_full(build):
    rng = random.Random(202)
    stim = Stimulus()
    stim.traffic(0, 10)

    # two-word hits, 2,048 words a frame, so the rings fill before the payload
    group = []
    for index in range(8):
        group.append(chain_frame(rng, words=2, far_end=index % 2 == 1))
        group.append(one_hit_frame(rng))
    stalled_round(stim, group, build)
    quiet_status(stim)

    # eight-word hits, 8,192 words a frame, so in F the payload fills first
    group = []
    for index in range(7):
        group.append(chain_frame(rng, words=8, far_end=index % 2 == 0))
        group.append(one_hit_frame(rng))
    # in S the words alone take most of the stall, so only F is timed
    stalled_round(stim, group, build, measure=build == BUILD_F)

    # a stall that starts while the last round is still leaving
    group = []
    for index in range(8):
        group.append(chain_frame(rng, far_end=index % 3 == 0))
        group.append(one_hit_frame(rng))
    stalled_round(stim, group, build, measure=False)
    check_registers(stim)
    return stim


# long chains between runs of tiny frames

@case
def flow_chain_small(build):
    rng = random.Random(203)
    stim = Stimulus()
    stim.traffic(0, 10)
    for repeat in range(5):
        stim.frame(chain_frame(rng, words=2 if repeat % 2 else None, far_end=repeat % 2 == 1))
        index = 0
        while index < 850:
            if rng.random() < 0.1:
                # a run of null frames, one frame end a cycle
                run = rng.randint(20, 120)
                stim.frames([null_frame()] * run)
                index += run
                continue
            stim.frame(one_hit_frame(rng) if rng.random() < 0.5 else zero_hit_frame(rng))
            index += 1
        if repeat == 2:
            quiet_status(stim)
    stim.frame(chain_frame(rng))
    check_registers(stim)
    return stim


# commit queue full

@case
def flow_queue_full(build):
    rng = random.Random(204)
    stim = Stimulus()
    stim.traffic(0, 0)

    # rings exactly full with four frames, two frames in the contexts, and the queue exactly
    # full with two frames of 1,023 hits and their ends
    group = [short_frame(rng, MAX_HITS) for _ in range(6)]
    group += [short_frame(rng, MAX_HITS - 1) for _ in range(2)]
    group += [short_frame(rng, MAX_HITS) for _ in range(2)]
    stalled_round(stim, group, build)
    quiet_status(stim)

    # null frames back to back, a frame end every cycle, with no rate given for their walk
    stalled_round(stim, [null_frame()] * 7000, build, measure=False)
    quiet_status(stim)

    # the queue split between two frames at other points
    group = [short_frame(rng, size) for size in
             (MAX_HITS, MAX_HITS, MAX_HITS, MAX_HITS, 1000, MAX_HITS, 1, MAX_HITS, 1022, 3,
              MAX_HITS, 500, MAX_HITS)]
    stalled_round(stim, group, build)
    quiet_status(stim)

    # two-word hits at random sizes and backpressure
    stim.traffic(0, 50)
    for _ in range(20):
        stim.frame(short_frame(rng, rng.choice([1, 2, rng.randint(3, 64),
                                                rng.randint(64, MAX_HITS), MAX_HITS])))
    check_registers(stim)
    return stim


# aborts while earlier frames wait in the queue

@case
def flow_abort_queued(build):
    rng = random.Random(205)
    stim = Stimulus()
    stim.traffic(0, 0)
    for repeat in range(2):
        if repeat:
            stim.stall(20000)
        stim.frame(chain_frame(rng, words=2))
        stim.frame(short_frame(rng, MAX_HITS))
        stim.frame(short_frame(rng, 600))

        # reserved word types after hundreds of queued hits, and at the first word
        stim.frame(aborted_frame(rng, 400, 0x2))
        stim.frame(short_frame(rng, 300))
        stim.frame(aborted_frame(rng, 0, 0xD))
        stim.frame(short_frame(rng, 200))

        # overflow under the drop policy, then a loss of step on a bad count
        stim.write(REG_CTRL, POLICY_DROP)
        stim.frame(short_frame(rng, MAX_HITS + 3))
        stim.frame(short_frame(rng, 100))
        stim.write(REG_CTRL, 0)
        hits = short_hits(rng, frames.mixed_cells(rng, 700))
        hits.append(frames.with_count(make_hit(rng, (60, 20), count=4), 0))
        hits += short_hits(rng, frames.mixed_cells(rng, 4))
        stim.frame(frame_of(hits))
        stim.frame(aborted_frame(rng, MAX_HITS, 0xF))
        stim.frame(short_frame(rng, 50))
        quiet_status(stim)
    check_registers(stim)
    return stim


# resets with the buffers loaded

def after_reset(stim, rng):
    """The first word is offered from the first cycle out of reset, so it meets the end of INIT."""
    stim.epoch()
    stim.frame(one_hit_frame(rng))
    # end any output stall left from before the reset
    stim.stall(0)
    stim.read(REG_ID)
    stim.read(REG_CTRL)
    stim.frames([short_frame(rng, 300), null_frame(), frames.random_frame(rng, 40)])
    check_registers(stim)


@case
def flow_reset_queue(build):
    rng = random.Random(206)
    stim = Stimulus()
    stim.write(REG_CTRL, 1)
    stim.traffic(0, 0)

    # one frame walks, one waits in its context, a third and half a fourth wait in the queue
    group = [chain_frame(rng, words=2), short_frame(rng, MAX_HITS), short_frame(rng, 600),
             short_frame(rng, 600), short_frame(rng, 100)]
    stim.reset("FILL", words_of(group[:3]) + 600)
    stim.frames(group)
    after_reset(stim, rng)

    # the same with an aborted frame first in the queue
    stim.write(REG_CTRL, 1)
    stim.traffic(0, 0)
    group = [chain_frame(rng, words=2), short_frame(rng, MAX_HITS), aborted_frame(rng, 800, 0x3),
             short_frame(rng, 700), short_frame(rng, 700)]
    stim.reset("FILL", words_of(group[:3]) + 300)
    stim.frames(group)
    after_reset(stim, rng)
    return stim


@case
def flow_reset_scrub(build):
    rng = random.Random(207)
    stim = Stimulus()
    stim.write(REG_CTRL, 1)
    stim.traffic(0, 0)

    # the aborted frame is scrubbed while the first still walks, and the two after it wait in
    # the queue, one for each context
    stim.reset("SCRUB", 0)
    stim.frames([chain_frame(rng, words=2), aborted_frame(rng, 900, 0x9), short_frame(rng, 300),
                 short_frame(rng, 300), short_frame(rng, 700)])
    after_reset(stim, rng)
    return stim


@case
def flow_reset_rings_full(build):
    rng = random.Random(208)
    stim = Stimulus()
    stim.write(REG_CTRL, 1)
    stim.traffic(0, 0)

    # four frames fill the rings, two the contexts, and two wait in the queue when the reset
    # comes, while the output is still stalled
    group = [short_frame(rng, MAX_HITS) for _ in range(10)]
    walked, count = absorbed([cost_of(frame) for frame in group], build, PAYLOAD_TAKEN_MAX)
    if (walked, count) != (4, 7):
        raise ValueError(f"{walked} frames walk and {count} fit, not 4 and 7")
    stim.stall(RESET_STALL)
    stim.reset("FILL", words_of(group[:7]) + 1000)
    stim.frames(group)
    after_reset(stim, rng)
    return stim


# status at idle between loads, and its fixed bits under traffic

@case
def flow_status(build):
    rng = random.Random(209)
    stim = Stimulus()
    stim.read(REG_STATUS)
    stim.traffic(0, 30)
    loads = [
        [null_frame()],
        [one_hit_frame(rng)],
        [chain_frame(rng, words=2)],
        [frame_of_words(rng, MAX_HITS, 8192), frame_of_words(rng, MAX_HITS, 2049)],
        [aborted_frame(rng, 600, 0x4)],
        [null_frame()] * 200,
        [short_frame(rng, 5), short_frame(rng, 7)] * 40,
    ]
    for group in loads:
        stim.frames(group)
        quiet_status(stim)
        stim.read(REG_FRAMES_IN)

    # fixed bits mid-frame, with the output stalled, and with null frames queued
    zero = STATUS_ALWAYS_ZERO[build]
    beats = short_frame(rng, 600).beats()
    stim.beats(beats[:500])
    stim.read(REG_STATUS, zero)
    stim.beats(beats[500:])
    stim.stall(20000)
    stim.frames([short_frame(rng, MAX_HITS) for _ in range(3)])
    stim.read(REG_STATUS, zero)
    stim.frames([null_frame()] * 300)
    stim.read(REG_STATUS, zero)
    quiet_status(stim)

    # the same after the output was stalled with the rings full
    stalled_round(stim, [short_frame(rng, MAX_HITS) for _ in range(10)], build)
    quiet_status(stim)
    check_registers(stim)
    return stim
