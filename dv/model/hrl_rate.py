"""Ideal schedule of a frame sequence and the sustained-rate bound it gives."""

from __future__ import annotations

from dataclasses import dataclass

COMMIT_WALK_CYCLES = 6
COMMIT_START_CYCLES = 2
COMMIT_CYCLES_PER_HIT = 2
COMMIT_EMPTY_CYCLES = 1
COMMIT_FRAME_GAP_CYCLES = 2
WALK_SLOT_CYCLES = 5


@dataclass(frozen=True)
class FrameCost:
    hits: int
    words: int
    beats: int
    input_words: int


@dataclass(frozen=True)
class Schedule:
    accept: list
    commit: list
    start: list
    release: list
    output: list


@dataclass(frozen=True)
class Bound:
    words: int
    beats: int
    span: int
    limit: str

    @property
    def rate(self):
        return self.words / self.span


def frame_costs(results, beats):
    """Hits, hit words, input words and output beats of each frame, from the model."""
    counts = []
    count = 0
    for _, last in beats:
        count += 1
        if last:
            counts.append(count)
            count = 0
    if len(counts) < len(results):
        raise ValueError("fewer output frames than frame results")
    costs = []
    for result, frame_beats in zip(results, counts):
        words = sum(len(hit.words) for hit in result.hits)
        costs.append(FrameCost(hits=result.accepted, words=words, beats=frame_beats,
                               input_words=result.input_words))
    return costs


def ideal_schedule(costs):
    accept, commit, start, release, output = [], [], [], [], []

    # terms of frames before the first are zero
    def back(values, distance):
        index = len(values) - distance
        return values[index] if index >= 0 else 0

    for cost in costs:
        # every word of the frame counts at the input, null words and dropped hits included
        accept_k = back(accept, 1) + cost.input_words

        # one frame at a time in the commit stage, a frame without hits taking one cycle
        commit_cycles = max(COMMIT_EMPTY_CYCLES, COMMIT_CYCLES_PER_HIT * cost.hits)
        commit_k = max(accept_k + COMMIT_START_CYCLES,
                       back(release, 2) + commit_cycles,
                       back(commit, 1) + commit_cycles + COMMIT_FRAME_GAP_CYCLES)
        start_k = max(commit_k + COMMIT_WALK_CYCLES, back(release, 1))
        release_k = start_k + WALK_SLOT_CYCLES * cost.hits
        # the frame record follows the last cluster, known only at the release
        output_k = max(max(back(output, 1), start_k) + cost.beats, release_k)
        accept.append(accept_k)
        commit.append(commit_k)
        start.append(start_k)
        release.append(release_k)
        output.append(output_k)
    return Schedule(accept, commit, start, release, output)


def rate_bound(costs, first, last):
    """Bound over frames first+1 to last, the window running from frame first."""
    if not 0 <= first < last < len(costs):
        raise ValueError(f"rate window {first} to {last} outside {len(costs)} frames")
    schedule = ideal_schedule(costs)
    window = costs[first + 1:last + 1]
    words = sum(cost.words for cost in window)
    beats = sum(cost.beats for cost in window)
    walk = WALK_SLOT_CYCLES * sum(cost.hits for cost in window)
    release_span = schedule.release[last] - schedule.release[first]
    spans = [
        ("input", schedule.accept[last] - schedule.accept[first]),
        ("walk" if release_span == walk else "context", release_span),
        ("output", schedule.output[last] - schedule.output[first]),
    ]
    limit, span = max(spans, key=lambda pair: pair[1])
    if words == 0 or span <= 0:
        raise ValueError("rate window without words")
    return Bound(words=words, beats=beats, span=span, limit=limit)
