"""Payload ring cases: consecutive frames share segments, which run in ring order (build F)."""

import random

import hrl_frames as frames
from hrl_cases import LONG_CASES, POLICY_DROP, case, check_registers
from hrl_frames import (MAX_HITS, MAX_SAMPLES, NUM_BINS, NUM_CHANNELS, Frame, frame_of, make_hit,
                        null_frame)
from hrl_model import (BUILD_F, REG_CTRL, REG_FRAMES_OUT, REG_ID, REG_STATUS, STATUS_ALWAYS_ZERO,
                       TRAFFIC_ALTERNATE, Stimulus, process_frame)

PAYLOAD_SEGMENTS = 12
SEGMENT_WORDS = 2048
PAYLOAD_WORDS = PAYLOAD_SEGMENTS * SEGMENT_WORDS

COMMIT_QUEUE_DEPTH = 2048
STACK_RING_DEPTH = 8192
RECORD_RING_DEPTH = 4096
EMIT_FRAMES = 4096
NUM_CTX = 2

# The watchdog fires after 50,000 cycles without a transfer. A reset point that a block built to
# the specification reaches under this stall makes any block that holds the input back earlier
# fail on the watchdog.
RESET_STALL = 100000
FILL_STALL = 40000

LONG_CASES.update({"payload_share_ready", "payload_share_stall", "payload_ring_edges"})


# hits and frames

def hit_of_words(rng, cell, words, shift=0):
    """Hit of one header and words - 1 sample words."""
    return make_hit(rng, cell, shift, count=rng.randint(4 * words - 7, 4 * words - 4))


def short_frame(rng, hits=None, low=2, high=8):
    count = rng.randint(1, 4) if hits is None else hits
    return frame_of([hit_of_words(rng, cell, rng.randint(low, high))
                     for cell in frames.mixed_cells(rng, count)])


def one_hit_frame(rng):
    cell = (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS))
    return frame_of([make_hit(rng, cell)])


def bad_header_frame(rng, count):
    """A frame of headers that fail rows 3 to 5 of the format table, so it stores nothing."""
    hits = []
    for index in range(count):
        hit = make_hit(rng, (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS)))
        if index % 2:
            hits.append(frames.with_reserved_bit(hit, rng.choice((0, 7, 23, 29, 30, 31))))
        else:
            hits.append(frames.late_bin_hit(rng))
    return frame_of(hits)


def empty_frame(rng):
    draw = rng.random()
    if draw < 0.5:
        return null_frame()
    if draw < 0.7:
        return Frame(words=[0, rng.getrandbits(60), 0])
    if draw < 0.85:
        return bad_header_frame(rng, rng.randint(1, 6))
    return frames.header_with_tlast([], rng)


def frame_of_words(rng, words, hits=None):
    """Frame whose stored words add up to exactly words, in hits of 2 to 8 words."""
    count = hits if hits is not None else max(1, -(-words // 8))
    extra = words - 2 * count
    if not 0 <= extra <= 6 * count or count > MAX_HITS:
        raise ValueError(f"{count} hits cannot take {words} words")
    sizes = [2 + extra // count] * count
    for index in rng.sample(range(count), extra % count):
        sizes[index] += 1
    cells = frames.mixed_cells(rng, count)
    frame = frame_of([hit_of_words(rng, cell, size) for cell, size in zip(cells, sizes)])
    if stored_words(frame) != words:
        raise ValueError(f"frame stores {stored_words(frame)} words, not {words}")
    return frame


def cut_frame(rng, before, stored):
    """Hits of before words, then a 28-sample hit cut by tlast after stored - 1 sample words."""
    if not 2 <= stored <= 7:
        raise ValueError("a cut hit stores its header and one to six sample words")
    frame = frame_of_words(rng, before) if before else Frame()
    hit = make_hit(rng, (rng.randrange(NUM_CHANNELS), rng.randrange(NUM_BINS)), count=MAX_SAMPLES)
    frame.add_hit(hit)
    frame.last_at = len(frame.words) - 8 + stored - 1
    return frame


def aborted_frame(rng, before, word_type=None):
    """Hits of before words, then a reserved word type or a header that loses step."""
    frame = frame_of_words(rng, before) if before else Frame()
    if word_type is None:
        bad = frames.with_count(make_hit(rng, (9, 9), count=8), rng.choice((0, 29, 30, 31)))
        frame.add_hit(bad)
    else:
        frame.add_word(word_type << 60 | rng.getrandbits(60))
    frame.add_hits([hit_of_words(rng, cell, 3) for cell in frames.mixed_cells(rng, 3)])
    return frame


def overflow_frame(rng, count, words=2):
    return frame_of([hit_of_words(rng, cell, words)
                     for cell in frames.overflow_cells(count)])


# stored words, from the payload rule of the specification

def stored_words(frame, shift=0, drop=False):
    beats = frame.beats()
    index = 0
    complete = 0
    stored = 0
    while index < len(beats):
        word, last = beats[index]
        word_type = (word >> 60) & 0xF
        if word_type == 0:
            index += 1
            continue
        if word_type != 1:
            break
        count = (word >> 24) & 0x1F
        if count == 0 or count > MAX_SAMPLES or last:
            break
        bad = (word & ((0x7 << 29) | 0xFF_FFFF)) != 0 or ((word >> 48) & 0xFFF) >> shift >= NUM_BINS
        size = 1 + (count + 3) // 4
        hit = beats[index:index + size]
        ends = [position for position, (_, hit_last) in enumerate(hit) if hit_last]
        if ends and ends[0] < size - 1:
            if not bad and complete < MAX_HITS:
                stored += ends[0] + 1
            break
        index += size
        if bad:
            continue
        complete += 1
        if complete > MAX_HITS:
            if drop:
                break
            continue
        stored += size
    return stored


class Ring:
    """Stored words since reset, so the case knows where the next frame starts."""

    def __init__(self):
        self.words = 0

    @property
    def offset(self):
        return self.words % SEGMENT_WORDS

    @property
    def position(self):
        return self.words % PAYLOAD_WORDS

    def add(self, frame, drop=False):
        self.words += stored_words(frame, drop=drop)
        return frame


def fill_to(rng, ring, target, hits=None):
    """Frames that bring the ring position to target, each of at most 8,192 words."""
    group = []
    left = (target - ring.position) % PAYLOAD_WORDS
    if left == 1:
        # no frame stores a single word, so the ring goes round once more
        left += PAYLOAD_WORDS
    while left:
        words = min(left, 8 * MAX_HITS)
        if left - words == 1:
            words -= 2
        count = hits if hits is not None and 2 * hits <= words <= 8 * hits else None
        group.append(ring.add(frame_of_words(rng, words, count)))
        left -= words
    return group


# model costs, for the frames a stalled block holds

def cost(frame, build):
    result = process_frame(frame.beats(), 0, False, 0)
    words = stored_words(frame) if build == BUILD_F else 0
    return result.accepted, result.committed + 1, words, len(frame.beats())


def words_taken(group, build):
    """Input words a block built to the specification takes with its output stalled."""
    stack = records = walked = 0
    costs = [cost(frame, build) for frame in group]
    while walked < len(costs):
        hits = costs[walked][0]
        if (records + hits > RECORD_RING_DEPTH or walked + 1 > EMIT_FRAMES
                or (build == BUILD_F and stack + 2 * hits > STACK_RING_DEPTH)):
            break
        stack += 2 * hits
        records += hits
        walked += 1
    count = walked + NUM_CTX
    queue = 0
    while count < len(costs) and queue + costs[count][1] + 4 <= COMMIT_QUEUE_DEPTH:
        queue += costs[count][1]
        count += 1
    count = min(count, len(costs))
    taken = sum(beats for _, _, _, beats in costs[:count])
    if build == BUILD_F:
        stored = 0
        beats_in = 0
        for _, _, words, beats in costs:
            if stored + words > PAYLOAD_WORDS:
                taken = min(taken, beats_in + PAYLOAD_WORDS - stored)
                break
            stored += words
            beats_in += beats
    return taken


# status reads beside the traffic, fully checked by the testbench against the busy rule

def status_read(stim, build):
    stim.read(REG_STATUS, STATUS_ALWAYS_ZERO[build])


def status_run(stim, build, count):
    for _ in range(count):
        status_read(stim, build)


def quiet_status(stim):
    stim.quiesce()
    stim.read(REG_STATUS)
    stim.read(REG_FRAMES_OUT)


# short frames back to back with the emitter in the segment that ingest writes

SHARE_TRAFFIC = ((TRAFFIC_ALTERNATE, 0), (50, 0), (30, 0), (0, 0), (TRAFFIC_ALTERNATE, 0))


@case
def payload_share_ready(build):
    rng = random.Random(601)
    stim = Stimulus()
    ring = Ring()
    for gap, stall in SHARE_TRAFFIC:
        stim.traffic(gap, stall)
        for _ in range(1200):
            stim.frame(ring.add(short_frame(rng)))

    # one track of 8-word hits a frame, offered just below the output rate, so both payload ports
    # are busy in nearly every cycle
    for length, gap in ((8, 10), (16, 6), (2, 25)):
        stim.traffic(gap, 0)
        for _ in range(300):
            cells = frames.straight_track(rng.randrange(NUM_CHANNELS - length),
                                          rng.randrange(NUM_BINS), length)
            stim.frame(ring.add(frame_of([hit_of_words(rng, cell, 8) for cell in cells])))
    stim.traffic(0, 0)
    if ring.words < 3 * PAYLOAD_WORDS:
        raise ValueError(f"{ring.words} words go round the ring fewer than three times")
    check_registers(stim)
    return stim


STALL_TRAFFIC = ((0, 30), (0, TRAFFIC_ALTERNATE), (TRAFFIC_ALTERNATE, TRAFFIC_ALTERNATE),
                 (30, 60), (0, 70), (20, 10))


@case
def payload_share_stall(build):
    rng = random.Random(602)
    stim = Stimulus()
    ring = Ring()
    for gap, stall in STALL_TRAFFIC:
        stim.traffic(gap, stall)
        for index in range(1000):
            if index % 250 == 100:
                stim.stall(rng.randint(500, 6000))
            stim.frame(ring.add(short_frame(rng)))
            if rng.random() < 0.03:
                stim.frame(empty_frame(rng))
    stim.traffic(0, 0)
    if ring.words < 3 * PAYLOAD_WORDS:
        raise ValueError(f"{ring.words} words go round the ring fewer than three times")
    check_registers(stim)
    return stim


# frame ends on segment ends, frames of four segments and the ring wrap

def next_edge(ring, back=0):
    """The ring position back words before the next segment end that a frame can reach."""
    edge = ring.position - ring.offset + SEGMENT_WORDS - back
    if edge < ring.position or edge == ring.position + 1:
        edge += SEGMENT_WORDS
    return edge


def edge_round(rng, stim, ring, variant):
    group = []

    # frames that end exactly on a segment end, then one word before and after it
    group += fill_to(rng, ring, next_edge(ring))
    for words in (SEGMENT_WORDS, 1000, SEGMENT_WORDS - 1000, SEGMENT_WORDS - 1):
        group.append(ring.add(frame_of_words(rng, words)))
    group.append(ring.add(frame_of_words(rng, 2, 1)))
    group.append(ring.add(frame_of_words(rng, SEGMENT_WORDS - 2)))
    for words in (3, 2, 5, 8, 3):
        group.append(ring.add(frame_of_words(rng, words, 1)))

    # 1,024 hits of 28 samples at a non-zero offset take five segments, then four at offset 0
    group.append(ring.add(frame_of_words(rng, 8 * MAX_HITS, MAX_HITS)))
    group += fill_to(rng, ring, next_edge(ring))
    group.append(ring.add(frame_of_words(rng, 8 * MAX_HITS, MAX_HITS)))

    # tiny frames across segment ends up to the last segment
    while ring.position // SEGMENT_WORDS != PAYLOAD_SEGMENTS - 1:
        group += fill_to(rng, ring, next_edge(ring, rng.randint(1, 6)), hits=rng.randint(1, 900))
        group.append(ring.add(frame_of_words(rng, rng.randint(7, 16))))

    # the wrap from segment 11 to segment 0 inside a full frame, inside a hit, or on a frame end
    if variant == 0:
        group.append(ring.add(frame_of_words(rng, 8 * MAX_HITS, MAX_HITS)))
    elif variant == 1:
        group += fill_to(rng, ring, PAYLOAD_WORDS - 3)
        group.append(ring.add(frame_of_words(rng, 7, 1)))
    else:
        group += fill_to(rng, ring, 0)
        group.append(ring.add(frame_of_words(rng, SEGMENT_WORDS)))
    stim.frames(group)


@case
def payload_ring_edges(build):
    rng = random.Random(603)
    stim = Stimulus()
    ring = Ring()
    for variant, (gap, stall) in enumerate(((20, 0), (0, 60),
                                            (TRAFFIC_ALTERNATE, TRAFFIC_ALTERNATE))):
        stim.traffic(gap, stall)
        edge_round(rng, stim, ring, variant)
        quiet_status(stim)
    check_registers(stim)
    return stim


# cut hits, aborts, overflow and frames without stored words at segment ends

def error_round(rng, stim, ring):
    def to_edge(back):
        stim.frames(fill_to(rng, ring, next_edge(ring, back), hits=rng.randint(1, MAX_HITS)))

    # a hit cut by tlast across a segment end, with its header on either side
    for back, stored in ((2, 4), (1, 7), (3, 3), (0, 2), (4, 5)):
        to_edge(back)
        stim.frame(ring.add(cut_frame(rng, 0, stored)))
        stim.frame(ring.add(short_frame(rng)))
    to_edge(40)
    stim.frame(ring.add(cut_frame(rng, 37, 6)))
    stim.frame(empty_frame(rng))
    stim.frame(ring.add(short_frame(rng)))

    # aborts after stored words that reach, cross or end on a segment end
    for back, before in ((30, 28), (30, 30), (30, 36), (1, 0), (600, 600)):
        to_edge(back)
        word_type = rng.choice((None, 0x2, 0x7, 0x9, 0xC, 0xE, 0xF))
        stim.frame(ring.add(aborted_frame(rng, before, word_type)))
        stim.frame(bad_header_frame(rng, rng.randint(1, 4)))
        stim.frame(ring.add(short_frame(rng)))

    # frames without stored words between stored ones, at a segment end
    to_edge(0)
    for _ in range(30):
        stim.frame(empty_frame(rng))
    stim.frame(ring.add(short_frame(rng)))
    to_edge(1)
    stim.frame(bad_header_frame(rng, 9))
    stim.frame(ring.add(short_frame(rng)))

    # overflow under both policies, the 1,025th header never stored
    for policy in (0, POLICY_DROP):
        stim.write(REG_CTRL, policy)
        drop = bool(policy)
        to_edge(0)
        stim.frame(ring.add(overflow_frame(rng, MAX_HITS + 1), drop))
        stim.frame(ring.add(short_frame(rng), drop))
        to_edge(700)
        stim.frame(ring.add(overflow_frame(rng, MAX_HITS + 1, 3), drop))
        stim.frame(ring.add(short_frame(rng), drop))
        to_edge(5)
        stim.frame(ring.add(overflow_frame(rng, MAX_HITS + 40, 2), drop))
        stim.frame(empty_frame(rng))
        stim.frame(ring.add(short_frame(rng), drop))
    stim.write(REG_CTRL, 0)


@case
def payload_errors(build):
    rng = random.Random(604)
    stim = Stimulus()
    ring = Ring()
    for gap, stall in ((20, 0), (0, 75)):
        stim.traffic(gap, stall)
        error_round(rng, stim, ring)
        quiet_status(stim)
    check_registers(stim)
    return stim


# payload filled behind a stalled output, then null frames and one-hit frames

def fill_group(rng, words):
    group = []
    total = 0
    while total < words:
        group.append(short_frame(rng, low=5, high=8))
        total += stored_words(group[-1])
    return group


def tail_group(rng):
    group = []
    for _ in range(400):
        draw = rng.random()
        if draw < 0.4:
            group.append(null_frame())
        elif draw < 0.5:
            group.append(empty_frame(rng))
        elif draw < 0.9:
            group.append(one_hit_frame(rng))
        else:
            group.append(short_frame(rng))
    return group


@case
def payload_fill_release(build):
    rng = random.Random(605)
    stim = Stimulus()
    stim.traffic(0, 0)
    ring = Ring()
    for start in (0, 5000, 11 * SEGMENT_WORDS + 100):
        stim.frames(fill_to(rng, ring, start, hits=rng.randint(200, 600)))
        stim.quiesce()
        stim.stall(FILL_STALL)
        group = fill_group(rng, PAYLOAD_WORDS + 2000) + tail_group(rng)
        for frame in group:
            ring.add(frame)
        taken = words_taken(group, build)
        total = sum(len(frame.beats()) for frame in group)
        if build == BUILD_F and taken >= total - 2000:
            raise ValueError(f"the payload does not fill: {taken} of {total} words taken")
        if taken > FILL_STALL - 10000:
            raise ValueError(f"{taken} words are not taken well inside the stall")
        stim.frames(group)
        quiet_status(stim)
    check_registers(stim)
    return stim


def after_reset(stim, rng, build):
    """The first word meets the end of INIT, then traffic with reads beside it."""
    stim.epoch()
    stim.frame(one_hit_frame(rng))
    stim.stall(0)
    stim.read(REG_ID)
    stim.read(REG_CTRL)
    stim.traffic(30, 20)
    for index in range(300):
        stim.frame(short_frame(rng))
        if index % 10 == 0:
            status_run(stim, build, 3)
    quiet_status(stim)


@case
def payload_fill_reset(build):
    rng = random.Random(606)
    stim = Stimulus()
    stim.write(REG_CTRL, 1)
    stim.traffic(0, 0)

    # the reset point lies past the twelfth frame but within the payload, so a block that keeps
    # one frame a segment stops short of it and trips the watchdog
    group = fill_group(rng, PAYLOAD_WORDS + 3000)
    point = PAYLOAD_WORDS - 600
    taken = words_taken(group, build)
    if taken < point + 300:
        raise ValueError(f"a stalled block takes only {taken} words, short of {point}")
    stim.stall(RESET_STALL)
    stim.reset("FILL", point)
    stim.frames(group)
    after_reset(stim, rng, build)

    # a reset while the emitter reads the segment that ingest writes
    stim.traffic(40, 0)
    stim.reset("EMIT", 5000)
    stim.frames([short_frame(rng) for _ in range(800)])
    after_reset(stim, rng, build)

    # a reset with the payload full and null frames waiting, well after the input has stopped
    stim.traffic(0, 0)
    group = fill_group(rng, PAYLOAD_WORDS - 1000) + tail_group(rng)
    total = sum(len(frame.beats()) for frame in group)
    if build == BUILD_F and words_taken(group, build) >= total - 200:
        raise ValueError("the payload does not fill before the reset")
    stim.stall(RESET_STALL)
    stim.reset("LAST", FILL_STALL)
    stim.frames(group)
    after_reset(stim, rng, build)
    check_registers(stim)
    return stim


# busy edges of isolated frames, with reads placed around the first stored word and the end

def edge_frame(rng):
    draw = rng.random()
    if draw < 0.3:
        return short_frame(rng)
    if draw < 0.4:
        frame = Frame(words=[0] * rng.randint(1, 4))
        frame.words += bad_header_frame(rng, rng.randint(1, 3)).words
        frame.add_hits([hit_of_words(rng, (40, 40), rng.randint(2, 8))])
        return frame
    if draw < 0.5:
        return empty_frame(rng)
    if draw < 0.6:
        return cut_frame(rng, 0, rng.randint(2, 7))
    if draw < 0.7:
        return aborted_frame(rng, rng.choice((0, rng.randint(2, 20))), rng.choice((None, 0x3, 0xA)))
    if draw < 0.8:
        return frame_of_words(rng, rng.randint(100, 3000))
    return one_hit_frame(rng)


@case
def payload_busy_edges(build):
    rng = random.Random(607)
    stim = Stimulus()
    stim.traffic(0, 0)
    for index in range(300):
        if index == 150:
            stim.traffic(0, 40)
        if index % 3 == 0:
            stim.quiesce()
            stim.read(REG_STATUS)
        beats = edge_frame(rng).beats()
        cut = rng.randint(1, min(len(beats), 6))

        # reads that overlap the first words land on both sides of the rise
        status_run(stim, build, rng.randint(0, 3))
        stim.beats(beats[:cut])
        status_run(stim, build, rng.randint(1, 4))
        stim.beats(beats[cut:])
        status_run(stim, build, rng.randint(4, 16))
    quiet_status(stim)
    check_registers(stim)
    return stim
