"""Self-tests of the ideal schedule and the rate bound, on sequences worked out by hand."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hrl_model  # noqa: E402
import hrl_rate  # noqa: E402
from hrl_rate import FrameCost  # noqa: E402

# one null word, two output beats in F
NULL_FRAME = FrameCost(hits=0, words=0, beats=2, input_words=1)


def hit_words(channel, raw_time, samples):
    words = [1 << 60 | raw_time << 48 | channel << 40 | len(samples) << 24]
    for start in range(0, len(samples), 4):
        word = 0
        for slot, sample in enumerate(samples[start:start + 4]):
            word |= sample << (16 * slot)
        words.append(word)
    return words


def hit_frame(hits, words, beats):
    """A frame of accepted hits alone, so its input words are the words of its hits."""
    return FrameCost(hits, words, beats, words)


def test_schedule_by_hand():
    costs = [hit_frame(2, 10, 14), hit_frame(1, 5, 9), hit_frame(3, 15, 21)]
    schedule = hrl_rate.ideal_schedule(costs)
    assert schedule.accept == [10, 15, 30]
    assert schedule.commit == [12, 17, 34]
    assert schedule.start == [18, 28, 40]
    assert schedule.release == [28, 33, 55]
    assert schedule.output == [32, 41, 62]

    bound = hrl_rate.rate_bound(costs, 0, 2)
    assert (bound.words, bound.beats, bound.span, bound.limit) == (20, 30, 30, "output")


def test_equal_frames_limits():
    # 15-sample hits, so W = 5n and the walk keeps pace with the input
    walk = hrl_rate.rate_bound([hit_frame(64, 320, 40)] * 40, 9, 39)
    assert (walk.span, walk.limit) == (30 * 320, "input")

    # F output of W + 2C + 2 beats
    output = hrl_rate.rate_bound([hit_frame(64, 320, 320 + 2 * 10 + 2)] * 40, 9, 39)
    assert (output.span, output.limit) == (30 * 342, "output")

    # one-sample hits, W = 2n, so the walk limits
    slow = hrl_rate.rate_bound([hit_frame(64, 128, 40)] * 40, 9, 39)
    assert (slow.span, slow.limit) == (30 * 320, "walk")

    # single hits: two commits, the walk delay and one slot for every two frames
    single = hrl_rate.rate_bound([hit_frame(1, 2, 6)] * 40, 9, 39)
    assert (single.span, single.limit) == (15 * (2 + hrl_rate.COMMIT_WALK_CYCLES + 5),
                                           "context")


def test_alternating_frames_wait_for_their_context():
    # the big frame's commits start after the walk of the big frame before it
    big = hit_frame(1024, 5120, 4 * 300 + 4)
    small = hit_frame(1, 5, 8)
    costs = [big, small] * 20
    bound = hrl_rate.rate_bound(costs, 9, 39)
    pair = 2 * 1024 + hrl_rate.COMMIT_WALK_CYCLES + 5 * 1024
    assert (bound.span, bound.limit) == (15 * pair, "context")


def test_frame_record_waits_for_the_walk():
    # one-sample hits, so the beats of the frame are ready long before its walk ends
    big = hit_frame(1024, 2048, 2048 + 2 * 1024 + 2)
    schedule = hrl_rate.ideal_schedule([big])
    assert (schedule.accept, schedule.commit, schedule.start) == ([2048], [2050], [2056])
    assert schedule.release == [2056 + 5 * 1024]
    assert schedule.output == schedule.release

    # a window that opens on that frame counts from its release
    small = hit_frame(1, 2, 6)
    schedule = hrl_rate.ideal_schedule([big, small, small])
    assert schedule.commit == [2050, 2054, 7178]
    assert schedule.release == [7176, 7181, 7189]
    assert schedule.output == [7176, 7182, 7190]
    bound = hrl_rate.rate_bound([big, small, small], 0, 2)
    assert (bound.words, bound.span, bound.limit) == (4, 14, "output")


def test_frames_without_hits_take_the_commit_stage_in_turn():
    # one commit cycle from r(k-2) + 1 and r = c + 6, so two frames every 7 cycles
    schedule = hrl_rate.ideal_schedule([NULL_FRAME] * 40)
    assert schedule.accept[:4] == [1, 2, 3, 4]
    assert schedule.commit[:8] == [3, 6, 10, 13, 17, 20, 24, 27]
    assert schedule.release[:8] == [9, 12, 16, 19, 23, 26, 30, 33]
    assert {schedule.release[k] - schedule.release[k - 2] for k in range(2, 40)} == {7}


def test_null_frames_wait_for_the_commits_of_a_hit():
    # 16 cycles a group, where overlapping the commits of consecutive frames gives 13
    hit = hit_frame(1, 2, 6)
    costs = [hit, NULL_FRAME, NULL_FRAME] * 3
    schedule = hrl_rate.ideal_schedule(costs)
    assert schedule.accept == [2, 3, 4, 6, 7, 8, 10, 11, 12]
    assert schedule.commit == [4, 7, 16, 20, 23, 32, 36, 39, 48]
    assert schedule.start == [10, 15, 22, 26, 31, 38, 42, 47, 54]
    assert schedule.release == [15, 15, 22, 31, 31, 38, 47, 47, 54]
    assert schedule.output == [16, 18, 24, 32, 34, 40, 48, 50, 56]
    bound = hrl_rate.rate_bound(costs, 2, 8)
    assert (bound.words, bound.beats, bound.span, bound.limit) == (4, 20, 32, "context")


def test_input_words_count_every_accepted_word():
    # a null word, a hit and a hit dropped for a reserved header bit
    dropped = hit_words(12, 5, [1])
    dropped[0] |= 1
    words = [0] + hit_words(10, 5, [1]) + dropped
    stim = hrl_model.Stimulus()
    stim.beats([(word, index == len(words) - 1) for index, word in enumerate(words)])
    model = hrl_model.Model(hrl_model.BUILD_S).run(stim.items)
    costs = hrl_rate.frame_costs(model.frames[0], model.epochs[0])
    assert costs == [FrameCost(hits=1, words=2, beats=8, input_words=5)]
    assert hrl_rate.ideal_schedule(costs).accept == [5]


def test_window_outside_frames():
    costs = [hit_frame(1, 5, 9)] * 5
    for first, last in ((3, 5), (-1, 2), (2, 2)):
        with pytest.raises(ValueError):
            hrl_rate.rate_bound(costs, first, last)


def test_model_fills_rate_window():
    frames = [hit_words(10, 5, [1] * 15) + hit_words(11, 5, [2] * 15),
              hit_words(40, 9, [3]),
              hit_words(60, 9, [1] * 15) + hit_words(80, 9, [1] * 15) + hit_words(81, 10, [1])]
    for build, beats in ((hrl_model.BUILD_F, [10 + 2 + 2, 2 + 2 + 2, 12 + 4 + 2]),
                         (hrl_model.BUILD_S, [8, 8, 12])):
        stim = hrl_model.Stimulus()
        stim.rate(0, 2)
        for words in frames:
            stim.beats([(word, index == len(words) - 1) for index, word in enumerate(words)])
        model = hrl_model.Model(build).run(stim.items)
        rate = stim.items[0]
        costs = [hit_frame(2, 10, beats[0]), hit_frame(1, 2, beats[1]),
                 hit_frame(3, 12, beats[2])]
        expected = hrl_rate.rate_bound(costs, 0, 2)
        assert [len(beats) for beats in model.epochs] == [sum(beats)]
        assert (rate.words, rate.beats, rate.span, rate.limit) == (
            14, beats[1] + beats[2], expected.span, expected.limit)

        text = hrl_model.format_stimulus(stim.items)
        assert text.splitlines()[0] == (
            f"M 0 2 14 {beats[1] + beats[2]} {expected.span} {expected.limit}")
        assert hrl_model.format_stimulus(hrl_model.parse_stimulus(text)) == text


def test_model_rejects_short_window():
    stim = hrl_model.Stimulus()
    stim.rate(0, 3)
    stim.beats([(word, index == 1) for index, word in enumerate(hit_words(1, 1, [1]))])
    with pytest.raises(ValueError):
        hrl_model.Model(hrl_model.BUILD_S).run(stim.items)
