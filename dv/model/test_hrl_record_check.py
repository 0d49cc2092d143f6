"""Self-tests of the record check on two frames worked out by hand."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hrl_record_check  # noqa: E402


def header(channel, raw_time, count, reserved=0):
    return 1 << 60 | raw_time << 48 | channel << 40 | count << 24 | reserved


def hit_words(channel, raw_time, samples, reserved=0):
    words = [header(channel, raw_time, len(samples), reserved)]
    for start in range(0, len(samples), 4):
        word = 0
        for slot, sample in enumerate(samples[start:start + 4]):
            word |= sample << (16 * slot)
        words.append(word)
    return words


# frame 0: a three-hit cluster with fractional centroids
TRACK = [hit_words(10, 5, [100, 50]), hit_words(11, 5, [30]), hit_words(11, 6, [20])]
TRACK_RECORD = [0xC << 60 | 10 << 48 | 11 << 40 | 5 << 34 | 6 << 28 | 3 << 16 | 100,
                200 << 32 | 656 << 16 | 326]
TRACK_FRAME = [0xF << 60 | 1 << 56 | 3 << 16, 1 << 48]

# frame 1: a zero-charge pair, a collision hit in its second cell and a reserved header bit
PAIR = [hit_words(3, 10, [0]), hit_words(4, 10, [0, 0]), hit_words(4, 10, [7]),
        hit_words(9, 9, [1], reserved=1 << 29)]
COLLISION_RECORD = [0xC << 60 | 1 << 59 | 4 << 48 | 4 << 40 | 10 << 34 | 10 << 28 | 1 << 16 | 7,
                    7 << 32 | 256 << 16 | 640]
PAIR_RECORD = [0xC << 60 | 3 << 48 | 4 << 40 | 10 << 34 | 10 << 28 | 2 << 16,
               224 << 16 | 640]
PAIR_FRAME = [0xF << 60 | 1 << 57 | 1 << 32 | 3 << 16 | 1, 2 << 48]


def stimulus():
    lines = []
    for frame in (TRACK, PAIR):
        words = [word for hit in frame for word in hit]
        lines += [f"D {word:016x} {int(index == len(words) - 1)}"
                  for index, word in enumerate(words)]
    return "\n".join(lines) + "\n"


def output_f(records=None):
    records = records or [TRACK_RECORD, TRACK_FRAME, COLLISION_RECORD, PAIR_RECORD, PAIR_FRAME]
    track, track_frame, collision, pair, pair_frame = records
    words = (TRACK[1] + TRACK[0] + TRACK[2] + track + track_frame
             + PAIR[2] + collision + PAIR[0] + PAIR[1] + pair + pair_frame)
    track_end = sum(map(len, TRACK)) + len(track) + len(track_frame) - 1
    return beats_text(words, [track_end, len(words) - 1], 16)


def output_s(records=None):
    records = records or [TRACK_RECORD, TRACK_FRAME, COLLISION_RECORD, PAIR_RECORD, PAIR_FRAME]
    beats = []
    for record in records:
        for word in record:
            beats += [word >> 32, word & 0xFFFF_FFFF]
    return beats_text(beats, [7, len(beats) - 1], 8)


def beats_text(beats, lasts, digits):
    return "".join(f"B {beat:0{digits}x} {int(index in lasts)}\n"
                   for index, beat in enumerate(beats))


def test_hand_frames_pass():
    report = hrl_record_check.check(stimulus(), output_f(), "F")
    assert report.messages == []
    assert (report.frames, report.clusters) == (2, 3)

    report = hrl_record_check.check(stimulus(), output_s(), "S", output_f(), stimulus())
    assert report.messages == []
    assert (report.frames, report.clusters, report.compared) == (2, 3, 2)


FIELDS = [("PEAK", 0, 0, 1), ("HIT_COUNT", 0, 0, 1 << 16), ("BIN_MAX", 0, 0, 1 << 28),
          ("CHANNEL_MIN", 0, 0, 1 << 48), ("FRAME_EDGE", 0, 0, 1 << 58),
          ("COLLISION", 2, 0, 1 << 59), ("CHARGE", 0, 1, 1 << 32),
          ("CHANNEL_CENTROID", 0, 1, 1 << 16), ("BIN_CENTROID", 3, 1, 1),
          ("SEQUENCE", 1, 0, 1 << 32), ("FIRST_AFTER_RESET", 4, 0, 1 << 56),
          ("DROPPED", 4, 0, 1), ("ACCEPTED", 1, 0, 1 << 16), ("FORMAT", 4, 0, 1 << 57),
          ("CLUSTERS", 4, 1, 1 << 48), ("reserved", 3, 0, 1 << 27)]


@pytest.mark.parametrize("name, record, word, flip", FIELDS)
@pytest.mark.parametrize("build", ["F", "S"])
def test_flipped_field_fails(build, name, record, word, flip):
    records = [list(each) for each in
               (TRACK_RECORD, TRACK_FRAME, COLLISION_RECORD, PAIR_RECORD, PAIR_FRAME)]
    records[record][word] ^= flip
    if build == "F":
        report = hrl_record_check.check(stimulus(), output_f(records), "F")
    else:
        report = hrl_record_check.check(stimulus(), output_s(records), "S")
    assert any(name in message for message in report.messages)


def test_s_differs_from_f():
    records = [list(each) for each in
               (TRACK_RECORD, TRACK_FRAME, COLLISION_RECORD, PAIR_RECORD, PAIR_FRAME)]
    records[0][1] ^= 1
    report = hrl_record_check.check(stimulus(), output_s(), "S", output_f(records), stimulus())
    assert any("F output" in message for message in report.messages)


def test_hit_sent_twice_fails():
    words = TRACK[1] + TRACK[1] + TRACK[2] + TRACK_RECORD + TRACK_FRAME
    text = beats_text(words, [len(words) - 1], 16)
    report = hrl_record_check.check(stimulus(), text, "F")
    assert any("sent twice" in message for message in report.messages)
