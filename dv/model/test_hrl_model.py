"""Self-tests of the reference model on small frames worked out by hand."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hrl_label_check  # noqa: E402
import hrl_model  # noqa: E402
from hrl_model import (BUILD_F, BUILD_S, Beat, Epoch, Model, Read,  # noqa: E402
                       Write)


def header(channel, raw_time, count, flags=0, reserved=0):
    return 1 << 60 | raw_time << 48 | channel << 40 | flags << 32 | count << 24 | reserved


def hit_words(channel, raw_time, samples):
    words = [header(channel, raw_time, len(samples))]
    for start in range(0, len(samples), 4):
        word = 0
        for slot, sample in enumerate(samples[start:start + 4]):
            word |= sample << (16 * slot)
        words.append(word)
    return words


def frame_beats(words):
    return [Beat(word, index == len(words) - 1) for index, word in enumerate(words)]


def run_frames(frames, build=BUILD_F, extra=()):
    items = list(extra)
    for words in frames:
        items += frame_beats(words)
    model = Model(build).run(items)
    return model.epochs[0]


def decode_frame_f(beats):
    """Hits (header words) grouped by cluster, cluster records, frame record."""
    words = [data for data, _ in beats]
    clusters, records, hits = [], [], []
    index = 0
    while True:
        word = words[index]
        kind = word >> 60
        if kind == 0xC:
            clusters.append(hits)
            records.append((word, words[index + 1]))
            hits = []
            index += 2
        elif kind == 0xF:
            assert index + 2 == len(words)
            return clusters, records, (word, words[index + 1])
        else:
            count = (word >> 24) & 0x1F
            hits.append(word)
            index += 1 + (count + 3) // 4


def cells_of(headers, shift=0):
    return [((word >> 40) & 0xFF, ((word >> 48) & 0xFFF) >> shift) for word in headers]


def cluster_fields(record):
    word0, word1 = record
    return {
        "collision": (word0 >> 59) & 1,
        "edge": (word0 >> 58) & 1,
        "channel_min": (word0 >> 48) & 0xFF,
        "channel_max": (word0 >> 40) & 0xFF,
        "bin_min": (word0 >> 34) & 0x3F,
        "bin_max": (word0 >> 28) & 0x3F,
        "hits": (word0 >> 16) & 0x7FF,
        "peak": word0 & 0xFFFF,
        "charge": word1 >> 32,
        "channel_centroid": (word1 >> 16) & 0xFFFF,
        "bin_centroid": word1 & 0xFFFF,
    }


def frame_fields(record):
    word0, word1 = record
    return {
        "overflow": (word0 >> 59) & 1,
        "abort": (word0 >> 58) & 1,
        "format": (word0 >> 57) & 1,
        "first": (word0 >> 56) & 1,
        "shift": (word0 >> 48) & 0xF,
        "sequence": (word0 >> 32) & 0xFFFF,
        "accepted": (word0 >> 16) & 0xFFFF,
        "dropped": word0 & 0xFFFF,
        "clusters": word1 >> 48,
        "reserved": word1 & ((1 << 48) - 1),
    }


def one_frame(hits, build=BUILD_F):
    words = [word for hit in hits for word in hit]
    return decode_frame_f(run_frames([words], build))


# walk order

def test_track_entered_at_end():
    hits = [hit_words(10, 5, [1]), hit_words(11, 5, [1]), hit_words(12, 5, [1])]
    clusters, _, _ = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [[(10, 5), (11, 5), (12, 5)]]


def test_track_entered_in_middle():
    # entry is hit 2 at channel 11, first side goes up, return hit is channel 10
    hits = [hit_words(10, 5, [1]), hit_words(12, 5, [1]), hit_words(11, 5, [1])]
    clusters, _, _ = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [[(12, 5), (11, 5), (10, 5)]]


@pytest.mark.parametrize("cells, expected", [
    # channel + 1 before channel - 1
    ([(9, 5), (11, 5), (10, 5)], [(11, 5), (10, 5), (9, 5)]),
    # same bin before bin - 1
    ([(11, 4), (11, 5), (10, 5)], [(11, 5), (10, 5), (11, 4)]),
    # bin - 1 before bin + 1, on both sides
    ([(11, 4), (11, 6), (10, 5)], [(11, 4), (10, 5), (11, 6)]),
    ([(9, 4), (9, 6), (10, 5)], [(9, 4), (10, 5), (9, 6)]),
])
def test_neighbor_order(cells, expected):
    hits = [hit_words(channel, time_bin, [1]) for channel, time_bin in cells]
    clusters, _, _ = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [expected]


def test_ring():
    hits = [hit_words(5, 10, [1]), hit_words(6, 9, [1]), hit_words(7, 10, [1]),
            hit_words(6, 11, [1])]
    clusters, records, frame = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [[(5, 10), (6, 9), (7, 10), (6, 11)]]
    assert frame_fields(frame)["clusters"] == 1
    fields = cluster_fields(records[0])
    assert (fields["channel_min"], fields["channel_max"]) == (5, 7)
    assert (fields["bin_min"], fields["bin_max"]) == (9, 11)


def test_y_branch():
    hits = [hit_words(10, 5, [1]), hit_words(11, 5, [1]), hit_words(12, 4, [1]),
            hit_words(12, 6, [1])]
    clusters, _, frame = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [[(12, 4), (11, 5), (12, 6)], [(10, 5)]]
    assert frame_fields(frame)["clusters"] == 2


def test_turn_back():
    a, b, c, d, e = (10, 5), (11, 5), (12, 6), (11, 7), (10, 8)
    order = [c, a, b, d, e]
    hits = [hit_words(ch, tb, [1]) for ch, tb in order]
    clusters, _, _ = one_frame(hits)
    assert [cells_of(cl) for cl in clusters] == [[a, b, c, d, e]]


def test_collision():
    hits = [hit_words(5, 5, [10]), hit_words(5, 5, [20]), hit_words(6, 5, [30])]
    clusters, records, frame = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [[(5, 5), (6, 5)], [(5, 5)]]
    assert cluster_fields(records[0])["collision"] == 0
    second = cluster_fields(records[1])
    assert second["collision"] == 1
    assert second["hits"] == 1
    assert second["charge"] == 20
    assert frame_fields(frame)["accepted"] == 3

    model = Model(BUILD_F).run(frame_beats([w for h in hits for w in h])
                               + [hrl_model.Quiesce()])
    assert model.registers.read(hrl_model.REG_COLLISIONS) == 1
    assert model.registers.read(hrl_model.REG_CLUSTERS) == 2


def test_three_in_one_cell():
    hits = [hit_words(7, 7, [1]), hit_words(7, 7, [2]), hit_words(7, 7, [3])]
    clusters, records, _ = one_frame(hits)
    assert [len(c) for c in clusters] == [1, 1, 1]
    # entries by falling hit number: the two collision hits first
    assert [cluster_fields(r)["collision"] for r in records] == [1, 1, 0]
    assert [cluster_fields(r)["charge"] for r in records] == [3, 2, 1]


def test_edges():
    hits = [hit_words(255, 63, [1]), hit_words(254, 62, [1]), hit_words(0, 0, [1]),
            hit_words(1, 0, [1]), hit_words(100, 30, [1])]
    clusters, records, _ = one_frame(hits)
    assert [cells_of(c) for c in clusters] == [
        [(100, 30)], [(0, 0), (1, 0)], [(255, 63), (254, 62)]]
    assert [cluster_fields(r)["edge"] for r in records] == [0, 1, 1]


# cluster record arithmetic

def test_centroid():
    hits = [hit_words(10, 5, [100]), hit_words(11, 6, [50, 150])]
    _, records, _ = one_frame(hits)
    fields = cluster_fields(records[0])
    # Q = 300, sum(q c) = 3200, sum(q b) = 1700
    assert fields["charge"] == 300
    assert fields["peak"] == 150
    assert fields["channel_centroid"] == 682
    assert fields["bin_centroid"] == 362
    assert fields["hits"] == 2


def test_centroid_zero_charge():
    hits = [hit_words(10, 5, [0, 0, 0]), hit_words(11, 6, [0])]
    _, records, _ = one_frame(hits)
    fields = cluster_fields(records[0])
    assert fields["charge"] == 0
    assert fields["channel_centroid"] == 32 * (10 + 11)
    assert fields["bin_centroid"] == 32 * (5 + 6)


def test_charge_ignores_unused_slots():
    words = hit_words(20, 20, [5, 6, 7])
    words[1] |= 0xFFFF << 48
    clusters, records, _ = one_frame([words])
    fields = cluster_fields(records[0])
    assert fields["charge"] == 18
    assert fields["peak"] == 7
    # F forwards the word unchanged
    beats = run_frames([words])
    assert beats[1][0] == words[1]


def test_shift_and_bin():
    items = [Write(hrl_model.REG_CTRL, 2)]
    words = hit_words(30, 0x0FF, [1]) + hit_words(31, 0x0F8, [1])
    beats = run_frames([words], extra=items)
    clusters, records, frame = decode_frame_f(beats)
    assert frame_fields(frame)["shift"] == 2
    fields = cluster_fields(records[0])
    assert (fields["bin_min"], fields["bin_max"]) == (62, 63)
    assert fields["edge"] == 1


# format checks, abort, overflow

def test_abort_on_reserved_type():
    words = (hit_words(1, 1, [1]) + hit_words(50, 1, [1]) + [0x5 << 60 | 123]
             + hit_words(3, 3, [1]))
    beats = run_frames([words])
    assert len(beats) == 2
    fields = frame_fields((beats[0][0], beats[1][0]))
    assert (fields["abort"], fields["format"], fields["overflow"]) == (1, 1, 0)
    assert (fields["accepted"], fields["dropped"], fields["clusters"]) == (0, 2, 0)
    assert beats[1][1] and not beats[0][1]


@pytest.mark.parametrize("count", [0, 29, 31])
def test_abort_on_count(count):
    words = hit_words(1, 1, [1]) + [header(5, 5, count), 0, 0] + hit_words(9, 9, [1])
    _, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["abort"], fields["format"]) == (1, 1)
    assert (fields["accepted"], fields["dropped"]) == (0, 2)


def test_tlast_on_header():
    words = hit_words(1, 1, [1]) + [header(5, 5, 4)]
    clusters, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["abort"], fields["format"]) == (0, 1)
    assert (fields["accepted"], fields["dropped"]) == (1, 1)
    assert len(clusters) == 1


@pytest.mark.parametrize("reserved", [1 << 29, 1 << 31, 1 << 0, 1 << 23])
def test_reserved_header_bit(reserved):
    bad = hit_words(5, 5, [1] * 9)
    bad[0] |= reserved
    words = hit_words(1, 1, [1]) + bad + hit_words(9, 9, [1])
    clusters, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["abort"], fields["format"]) == (0, 1)
    assert (fields["accepted"], fields["dropped"]) == (2, 1)
    assert sorted(cell for c in clusters for cell in cells_of(c)) == [(1, 1), (9, 9)]


def test_bin_out_of_range():
    words = hit_words(1, 1, [1]) + hit_words(5, 64, [1]) + hit_words(9, 63, [1])
    clusters, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["format"], fields["accepted"], fields["dropped"]) == (1, 2, 1)


def test_tlast_inside_hit():
    bad = hit_words(5, 5, [1] * 12)
    words = hit_words(1, 1, [1]) + bad[:2]
    clusters, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["format"], fields["abort"]) == (1, 0)
    assert (fields["accepted"], fields["dropped"]) == (1, 1)


def test_null_words_and_null_frame():
    words = [0x0ABC_DEF0_1234_5678] + hit_words(1, 1, [1]) + [0x0123_4567_89AB_CDEF, 0]
    beats = run_frames([words, [0]])
    assert len(beats) == 8
    first = decode_frame_f(beats[:6])
    assert frame_fields(first[2])["accepted"] == 1
    null = frame_fields((beats[6][0], beats[7][0]))
    assert (null["accepted"], null["dropped"], null["clusters"]) == (0, 0, 0)
    assert null["sequence"] == 1 and null["first"] == 0


def overflow_hits(count):
    # even channels only, so every hit is a singleton
    words = []
    for number in range(count):
        channel = 2 * (number % 128)
        time_bin = number // 128
        words += hit_words(channel, time_bin, [number & 0xFF])
    return words


def test_overflow_keep():
    words = overflow_hits(1025)
    beats = run_frames([words])
    # 1,024 kept hits of two words, 1,024 records, one frame record
    assert len(beats) == 2048 + 2 * 1024 + 2
    clusters, _, frame = decode_frame_f(beats)
    fields = frame_fields(frame)
    assert (fields["overflow"], fields["abort"], fields["format"]) == (1, 0, 0)
    assert (fields["accepted"], fields["dropped"], fields["clusters"]) == (1024, 1, 1024)
    assert (2 * (1024 % 128), 1024 // 128) not in [cells_of(c)[0] for c in clusters]


def test_overflow_keep_counts_later_headers():
    words = overflow_hits(1027) + [header(3, 3, 4)]
    _, _, frame = decode_frame_f(run_frames([words]))
    fields = frame_fields(frame)
    assert (fields["overflow"], fields["format"]) == (1, 1)
    assert (fields["accepted"], fields["dropped"]) == (1024, 4)


def test_overflow_drop():
    beats = run_frames([overflow_hits(1026)],
                       extra=[Write(hrl_model.REG_CTRL, 0x100, 0x2)])
    assert len(beats) == 2
    fields = frame_fields((beats[0][0], beats[1][0]))
    assert (fields["overflow"], fields["abort"], fields["format"]) == (1, 1, 0)
    assert (fields["accepted"], fields["dropped"], fields["clusters"]) == (0, 1025, 0)


# DROPPED at the top of its field

def reserved_hits(count):
    return [header(7, 7, 1, reserved=1 << 30), 0] * count


def frame_and_hits_dropped(frames, extra=()):
    items = list(extra)
    for words in frames:
        items += frame_beats(words)
    read = Read(hrl_model.REG_HITS_DROPPED)
    model = Model(BUILD_F).run(items + [hrl_model.Quiesce(), read])
    records = []
    start = 0
    for end, (_, last) in enumerate(model.epochs[0]):
        if last:
            records.append(decode_frame_f(model.epochs[0][start:end + 1])[2])
            start = end + 1
    return [frame_fields(record) for record in records], read.expected


@pytest.mark.parametrize("count, dropped", [
    (65534, 65534), (65535, 65535), (65536, 65535), (65537, 65535)])
def test_dropped_stops_at_top(count, dropped):
    words = hit_words(1, 1, [1]) + reserved_hits(count)
    fields, hits_dropped = frame_and_hits_dropped([words])
    assert (fields[0]["format"], fields[0]["accepted"], fields[0]["dropped"]) == (1, 1, dropped)
    assert hits_dropped == dropped


def test_dropped_stops_at_top_after_overflow():
    words = overflow_hits(1024) + hit_words(7, 7, [1]) * 65537
    fields, hits_dropped = frame_and_hits_dropped([words, hit_words(3, 3, [1])])
    assert (fields[0]["overflow"], fields[0]["format"]) == (1, 0)
    assert (fields[0]["accepted"], fields[0]["dropped"]) == (1024, 65535)
    assert (fields[1]["accepted"], fields[1]["dropped"]) == (1, 0)
    assert hits_dropped == 65535


def test_dropped_stops_at_top_in_aborted_frame():
    # 65,540 format drops and the header with COUNT 0 are parsed, the hit after it is not
    words = (hit_words(1, 1, [1]) + reserved_hits(65540) + [header(5, 5, 0), 0]
             + hit_words(9, 9, [1]))
    fields, hits_dropped = frame_and_hits_dropped([words])
    assert (fields[0]["abort"], fields[0]["format"]) == (1, 1)
    assert (fields[0]["accepted"], fields[0]["dropped"]) == (0, 65535)
    assert hits_dropped == 65535


def test_hits_dropped_adds_field_as_sent():
    frames = [reserved_hits(65537), hit_words(2, 2, [1]) + reserved_hits(2), reserved_hits(65535)]
    fields, hits_dropped = frame_and_hits_dropped(frames)
    assert [frame["dropped"] for frame in fields] == [65535, 2, 65535]
    assert hits_dropped == 2 * 65535 + 2


# output formats and registers

def test_build_s_beats():
    beats = run_frames([hit_words(3, 4, [7])], build=BUILD_S)
    assert len(beats) == 8
    assert [last for _, last in beats] == [False] * 7 + [True]
    record0 = beats[0][0] << 32 | beats[1][0]
    record1 = beats[2][0] << 32 | beats[3][0]
    fields = cluster_fields((record0, record1))
    assert (fields["hits"], fields["charge"], fields["peak"]) == (1, 7, 7)
    assert (fields["channel_centroid"], fields["bin_centroid"]) == (3 * 64, 4 * 64)
    frame0 = beats[4][0] << 32 | beats[5][0]
    assert frame0 >> 60 == 0xF
    assert (frame0 >> 56) & 1 == 1


def test_sequence_and_first_after_reset():
    items = (frame_beats([0]) + [hrl_model.Reset("FILL", 0)] + frame_beats([0])
             + [Epoch()] + frame_beats([0]))
    model = Model(BUILD_F).run(items)
    firsts = [frame_fields((beats[i][0], beats[i + 1][0]))
              for beats in model.epochs for i in range(0, len(beats), 2)]
    assert [(f["sequence"], f["first"]) for f in firsts] == [(0, 1), (1, 0), (0, 1)]


def test_reset_that_cannot_fire():
    items = frame_beats([0]) + [hrl_model.Reset("EMIT", 3)] + frame_beats([0]) + [Epoch()]
    with pytest.raises(ValueError):
        Model(BUILD_F).run(items)


def test_read_in_the_first_cycle_out_of_reset():
    stim = hrl_model.Stimulus()
    stim.write(hrl_model.REG_CTRL, 0x103)
    for addr in (hrl_model.REG_STATUS, hrl_model.REG_CTRL, hrl_model.REG_CLUSTERS,
                 hrl_model.REG_ID, 0x038):
        stim.reset("LAST", 0, read=addr)
        stim.beats([(word, index == 1) for index, word in enumerate(hit_words(3, 3, [5]))])
        stim.epoch()
    Model(BUILD_S).run(stim.items)
    resets = [item for item in stim.items if isinstance(item, hrl_model.Reset)]
    assert [item.expected for item in resets] == [0x1, 0, 0, 0x4852_4C53, 0]
    text = hrl_model.format_stimulus(stim.items)
    assert "X LAST 0 00c 00000001" in text.splitlines()
    assert hrl_model.format_stimulus(hrl_model.parse_stimulus(text)) == text


def test_config_sampled_at_first_word():
    words = hit_words(1, 0x20, [1]) + hit_words(9, 0x20, [1])
    items = frame_beats(words)[:1] + [Write(hrl_model.REG_CTRL, 1)] + frame_beats(words)[1:]
    items += frame_beats(words)
    model = Model(BUILD_F).run(items)
    beats = model.epochs[0]
    half = len(beats) // 2
    assert frame_fields(decode_frame_f(beats[:half])[2])["shift"] == 0
    assert frame_fields(decode_frame_f(beats[half:])[2])["shift"] == 1


def test_write_beside_a_word():
    words = hit_words(1, 0x20, [1]) + hit_words(9, 0x20, [1])
    frame = [(word, index == len(words) - 1) for index, word in enumerate(words)]
    for lag in (0, 1):
        stim = hrl_model.Stimulus()
        stim.beats(frame[:1])
        stim.write_beside_word(hrl_model.REG_CTRL, 1, lag)
        stim.beats(frame[1:])
        stim.beats(frame)
        beats = Model(BUILD_F).run(stim.items).epochs[0]
        half = len(beats) // 2
        assert frame_fields(decode_frame_f(beats[:half])[2])["shift"] == 0
        assert frame_fields(decode_frame_f(beats[half:])[2])["shift"] == 1
        text = hrl_model.format_stimulus(stim.items)
        assert f"K 008 00000001 f {lag}" in text.splitlines()
        assert hrl_model.format_stimulus(hrl_model.parse_stimulus(text)) == text
    with pytest.raises(ValueError):
        stim.write_beside_word(hrl_model.REG_CTRL, 1, 2)


def test_registers():
    words = hit_words(1, 1, [1]) + hit_words(2, 1, [1]) + hit_words(9, 9, [1])
    items = [Write(hrl_model.REG_CTRL, 0xFFFF_FFFF, 0x1),
             Read(hrl_model.REG_CTRL),
             Write(hrl_model.REG_CTRL, 0xFFFF_FFFF, 0x2),
             Read(hrl_model.REG_CTRL | 0x2),
             Write(hrl_model.REG_CTRL, 0, 0x0),
             Read(hrl_model.REG_CTRL),
             Write(hrl_model.REG_CTRL, 0, 0x3),
             Write(hrl_model.REG_ID, 0),
             Read(hrl_model.REG_ID)]
    items += frame_beats(words) + frame_beats([0])
    items += [hrl_model.Quiesce(), Read(hrl_model.REG_DRAIN_LAST),
              Read(hrl_model.REG_DRAIN_MAX), Read(hrl_model.REG_HITS_ACCEPTED),
              Read(hrl_model.REG_FRAMES_OUT), Read(hrl_model.REG_STATUS),
              Write(hrl_model.REG_DRAIN_MAX, 0), Read(hrl_model.REG_DRAIN_MAX)]
    Model(BUILD_F).run(items)
    reads = [item.expected for item in items if isinstance(item, Read)]
    assert reads == [0xF, 0x10F, 0x10F, 0x4852_4C46, 1, 16, 3, 2, 0, 0]


def test_drain_max_write_under_traffic():
    one_hit = hit_words(1, 1, [1])
    three_hits = hit_words(1, 1, [1]) + hit_words(2, 1, [1]) + hit_words(9, 9, [1])

    # the frames since the last quiesce may still walk, so only the bits their drains share
    # with every outcome are expected: drains 16 and 6 give 0, 16 or 6
    items = frame_beats([0]) + [hrl_model.Quiesce()]
    items += frame_beats(three_hits) + frame_beats(one_hit)
    read = Read(hrl_model.REG_DRAIN_MAX)
    items += [Write(hrl_model.REG_DRAIN_MAX, 0), hrl_model.Quiesce(), read]
    Model(BUILD_F).run(items)
    assert read.mask == hrl_model.MASK32 & ~(16 | 6)
    assert read.expected == 0

    # a frame whose tlast follows the write counts in every outcome
    items = frame_beats(one_hit) + [Write(hrl_model.REG_DRAIN_MAX, 0)]
    items += frame_beats(three_hits) + [hrl_model.Quiesce()]
    read = Read(hrl_model.REG_DRAIN_MAX)
    Model(BUILD_F).run(items + [read])
    assert (read.mask, read.expected) == (hrl_model.MASK32, 16)

    # after a quiesce the write clears every drain
    read = Read(hrl_model.REG_DRAIN_MAX)
    items = frame_beats(three_hits) + [hrl_model.Quiesce(), Write(hrl_model.REG_DRAIN_MAX, 0),
                                       read]
    Model(BUILD_F).run(items)
    assert (read.mask, read.expected) == (hrl_model.MASK32, 0)


def test_status_fixed_bits_under_traffic():
    words = hit_words(3, 7, [5]) + hit_words(4, 7, [5])
    half = frame_beats(words)[:2]
    for build, mask in ((BUILD_F, 0x0D0), (BUILD_S, 0x0F0), (BUILD_S, 0x020),
                        (BUILD_F, 0xFFFF_F0D0)):
        read = Read(hrl_model.REG_STATUS, mask)
        Model(build).run(half + [read] + frame_beats(words)[2:])
        assert read.expected == 0
        assert read.mask == mask & hrl_model.STATUS_MASK

    # bits that can be set under traffic, an empty mask and other registers stay refused
    for build, addr, mask in ((BUILD_F, hrl_model.REG_STATUS, 0x008),
                              (BUILD_F, hrl_model.REG_STATUS, 0x020),
                              (BUILD_F, hrl_model.REG_STATUS, 0x0F0),
                              (BUILD_S, hrl_model.REG_STATUS, 0x001),
                              (BUILD_S, hrl_model.REG_STATUS, 0x1F0),
                              (BUILD_S, hrl_model.REG_STATUS, 0xFFFF_FC00),
                              (BUILD_F, hrl_model.REG_STATUS, hrl_model.MASK32),
                              (BUILD_F, hrl_model.REG_FRAMES_IN, 0x0D0)):
        with pytest.raises(ValueError, match="without a quiesce"):
            Model(build).run(half + [Read(addr, mask)])

    # once the frame has ended and a quiesce follows, the whole register is expected
    read = Read(hrl_model.REG_STATUS)
    Model(BUILD_F).run(frame_beats(words) + [hrl_model.Quiesce(), read])
    assert (read.mask, read.expected) == (hrl_model.STATUS_MASK, 0)


# first stored word of each frame

def stored_index(words, shift=0):
    items = [Write(hrl_model.REG_CTRL, shift)] + frame_beats(words)
    return Model(BUILD_F).run(items).frames[0][0].first_stored


def test_first_stored_word():
    bad_bit = hit_words(5, 5, [1] * 5)
    bad_bit[0] |= 1 << 30
    good = hit_words(9, 9, [1])
    assert stored_index(good + good) == 0
    assert stored_index([0, 0x0123] + good) == 2
    assert stored_index(bad_bit + good) == 3
    assert stored_index(hit_words(5, 64, [1]) + good) == 2
    assert stored_index(hit_words(5, 64, [1]) + good, shift=1) == 0

    # a hit cut short by tlast still takes a segment, a lone header with tlast does not
    assert stored_index(bad_bit + hit_words(5, 5, [1] * 12)[:2]) == 3
    assert stored_index(good + [header(5, 5, 4)]) == 0
    assert stored_index([0, header(5, 5, 4)]) is None

    # the word that aborts the frame comes first
    assert stored_index([0x5 << 60] + good) is None
    assert stored_index([header(5, 5, 0), 0] + good) is None
    assert stored_index(good + [0x5 << 60]) == 0


def test_frames_file():
    good = hit_words(9, 9, [1])
    items = (frame_beats([0]) + frame_beats([0] + good) + [hrl_model.Reset("LAST", 3)]
             + frame_beats(good) + [Epoch()] + frame_beats(good))
    # one-hit frames, each hit a header and one sample word followed by its cluster record
    for build, text in ((BUILD_F, "F -1 0 0 0 0 0\nF 1 1 0 0 0 0\nC 5 0\nF 0 1 0 0 0 0\nC 11 0\n"
                                  "P\nF 0 1 0 0 0 0\nC 3 0\n"),
                        (BUILD_S, "F -1 0 0 0 0 0\nF -1 1 0 0 0 0\nC 7 0\nF -1 1 0 0 0 0\n"
                                  "C 15 0\nP\nF -1 1 0 0 0 0\nC 3 0\n")):
        model = Model(build).run(list(items))
        assert hrl_model.format_frames(model.frames, build) == text

        # the beat after a record end starts the next record
        shift = 60 if build == BUILD_F else 28
        beats = model.epochs[0]
        for line in text.split("P")[0].splitlines():
            if line.startswith("C"):
                assert beats[int(line.split()[1]) + 1][0] >> shift in (hrl_model.TYPE_CLUSTER,
                                                                       hrl_model.TYPE_FRAME)


def test_frames_file_counts():
    good = hit_words(9, 9, [1])
    frames = [good + [0x5 << 60], [0x5 << 60] + good, good + hit_words(9, 9, [2])]
    items = [beat for words in frames for beat in frame_beats(words)]
    lines = hrl_model.format_frames(Model(BUILD_S).run(items).frames, BUILD_S).splitlines()

    # aborted after a complete hit and scrubbed, aborted at its first word and not scrubbed
    assert lines[:3] == ["F -1 0 1 0 1 1", "F -1 0 0 0 1 0", "F -1 2 0 0 0 0"]

    # two hits in one cell, the later one a collision singleton
    records = [line.split() for line in lines[3:]]
    assert [fields[1] for fields in records] == ["11", "15"]
    assert sorted(fields[2] for fields in records) == ["0", "1"]


def test_last_reset_needs_a_later_frame():
    items = frame_beats([0]) + [hrl_model.Reset("LAST", 0), Epoch()]
    with pytest.raises(ValueError, match="cannot fire"):
        Model(BUILD_F).run(items)


# label check

def test_label_check_accepts_and_rejects():
    words = hit_words(10, 5, [1]) + hit_words(11, 5, [1]) + hit_words(40, 5, [1])
    stim = hrl_model.format_stimulus(frame_beats(words))
    good = hrl_model.format_expected(Model(BUILD_F).run(frame_beats(words)).epochs,
                                     BUILD_F)
    assert hrl_label_check.check(stim, good, BUILD_F) == 1

    # the two-hit track sent as two clusters
    record = 0xC << 60
    split = [hit_words(40, 5, [1]), [record, 0], hit_words(11, 5, [1]), [record, 0],
             hit_words(10, 5, [1]), [record, 0], [0xF << 60, 3 << 48]]
    lines = [f"B {word:016x} 0" for part in split for word in part]
    lines[-1] = lines[-1][:-1] + "1"
    with pytest.raises(hrl_label_check.CheckError):
        hrl_label_check.check(stim, "\n".join(lines) + "\n", BUILD_F)

    # two components in one cluster
    merged = [hit_words(40, 5, [1]), hit_words(11, 5, [1]), hit_words(10, 5, [1]),
              [record, 0], [0xF << 60, 1 << 48]]
    lines = [f"B {word:016x} 0" for part in merged for word in part]
    lines[-1] = lines[-1][:-1] + "1"
    with pytest.raises(hrl_label_check.CheckError):
        hrl_label_check.check(stim, "\n".join(lines) + "\n", BUILD_F)


# frame generator shapes

def test_generator_shapes():
    import random

    import hrl_frames

    assert hrl_frames.is_simple_path(hrl_frames.straight_track(0, 0, 256))
    assert hrl_frames.is_simple_path(hrl_frames.diagonal_track(10, 10, 20))
    assert hrl_frames.is_simple_path(hrl_frames.turn_back(10, 10, 5, 4))
    assert hrl_frames.is_simple_path(hrl_frames.zigzag(1024))
    assert len(set(hrl_frames.zigzag(1024))) == 1024
    for width in range(1, 6):
        assert hrl_frames.is_ring(hrl_frames.ring(10, 10, width))
    assert not hrl_frames.is_simple_path(hrl_frames.y_branch(10, 10, 3, 3))
    assert not hrl_frames.is_simple_path(hrl_frames.block(10, 10))

    rng = random.Random(0)
    hit = hrl_frames.make_hit(rng, (17, 33), shift=3, count=13)
    words = hit.words()
    assert len(words) == 1 + 4
    assert (words[0] >> 40) & 0xFF == 17
    assert ((words[0] >> 48) & 0xFFF) >> 3 == 33
    assert (words[0] >> 24) & 0x1F == 13
    assert words[-1] >> 16 == 0


def test_stimulus_lines_round_trip():
    stim = hrl_model.Stimulus()
    stim.traffic(90, 5)
    stim.throughput(2, 10)
    stim.beats([(0x1234, False), (0, True)])
    stim.stall(5000)
    stim.write(hrl_model.REG_CTRL, 3, 0x1)
    stim.quiesce()
    stim.read(hrl_model.REG_CTRL)
    stim.error(0x100)
    stim.beats([(0, True)])
    stim.write_beside_word(hrl_model.REG_CTRL, 0x101, 1)
    stim.reset("FILL", 0)
    stim.beats([(0, True)])
    stim.epoch()
    Model(BUILD_S).run(stim.items)
    text = hrl_model.format_stimulus(stim.items)
    assert text.splitlines() == [
        "G 90 5", "T 2 10", "D 0000000000001234 0", "D 0000000000000000 1",
        "S 5000", "W 008 00000003 1", "Q", "R 008 00000003 ffffffff", "E 100",
        "D 0000000000000000 1", "K 008 00000101 f 1",
        "X FILL 0", "D 0000000000000000 1", "P"]
    assert hrl_model.format_stimulus(hrl_model.parse_stimulus(text)) == text

    # a write beside a word needs the word before it
    with pytest.raises(ValueError, match="beside a word"):
        hrl_model.Stimulus().write_beside_word(hrl_model.REG_CTRL, 1, 0)
