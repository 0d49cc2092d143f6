"""Self-tests of the ideal schedule and the rate bound, on sequences worked out by hand."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hrl_model  # noqa: E402
import hrl_rate  # noqa: E402
from hrl_rate import FrameCost  # noqa: E402


def hit_words(channel, raw_time, samples):
    words = [1 << 60 | raw_time << 48 | channel << 40 | len(samples) << 24]
    for start in range(0, len(samples), 4):
        word = 0
        for slot, sample in enumerate(samples[start:start + 4]):
            word |= sample << (16 * slot)
        words.append(word)
    return words


def test_schedule_by_hand():
    costs = [FrameCost(2, 10, 14), FrameCost(1, 5, 9), FrameCost(3, 15, 21)]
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
    walk = hrl_rate.rate_bound([FrameCost(64, 320, 40)] * 40, 9, 39)
    assert (walk.span, walk.limit) == (30 * 320, "input")

    # F output of W + 2C + 2 beats
    output = hrl_rate.rate_bound([FrameCost(64, 320, 320 + 2 * 10 + 2)] * 40, 9, 39)
    assert (output.span, output.limit) == (30 * 342, "output")

    # one-sample hits, W = 2n, so the walk limits
    slow = hrl_rate.rate_bound([FrameCost(64, 128, 40)] * 40, 9, 39)
    assert (slow.span, slow.limit) == (30 * 320, "walk")

    # single hits: two commits, the walk delay and one slot for every two frames
    single = hrl_rate.rate_bound([FrameCost(1, 2, 6)] * 40, 9, 39)
    assert (single.span, single.limit) == (15 * (2 + hrl_rate.COMMIT_WALK_CYCLES + 5),
                                           "context")


def test_alternating_frames_wait_for_their_context():
    # the big frame's commits start after the walk of the big frame before it
    big = FrameCost(1024, 5120, 4 * 300 + 4)
    small = FrameCost(1, 5, 8)
    costs = [big, small] * 20
    bound = hrl_rate.rate_bound(costs, 9, 39)
    pair = 2 * 1024 + hrl_rate.COMMIT_WALK_CYCLES + 5 * 1024
    assert (bound.span, bound.limit) == (15 * pair, "context")


def test_frame_record_waits_for_the_walk():
    # one-sample hits, so the beats of the frame are ready long before its walk ends
    big = FrameCost(1024, 2048, 2048 + 2 * 1024 + 2)
    schedule = hrl_rate.ideal_schedule([big])
    assert (schedule.accept, schedule.commit, schedule.start) == ([2048], [2050], [2056])
    assert schedule.release == [2056 + 5 * 1024]
    assert schedule.output == schedule.release

    # a window that opens on that frame counts from its release
    small = FrameCost(1, 2, 6)
    schedule = hrl_rate.ideal_schedule([big, small, small])
    assert schedule.release == [7176, 7181, 7189]
    assert schedule.output == [7176, 7182, 7190]
    bound = hrl_rate.rate_bound([big, small, small], 0, 2)
    assert (bound.words, bound.span, bound.limit) == (4, 14, "output")


def test_window_outside_frames():
    costs = [FrameCost(1, 5, 9)] * 5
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
        costs = [FrameCost(2, 10, beats[0]), FrameCost(1, 2, beats[1]),
                 FrameCost(3, 12, beats[2])]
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
