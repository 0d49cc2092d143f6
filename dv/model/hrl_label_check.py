"""Check received clusters against scipy.ndimage.label components.

The accepted hits of each input frame are labelled on a (channel, bin) grid
with the 3x3 structure below, whose centre row (same channel) links nothing
but the cell itself:

    1 1 1
    0 1 0
    1 1 1

Collision hits are left out of the grid. In F every cluster (the hits between
two records) must lie in one component, its consecutive hits must be
neighbors, and every unbranched component must leave as exactly one cluster.
S carries no hits, so there every unbranched component must match exactly one
cluster record in hit count, extents and charge.
"""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import ndimage

sys.path.insert(0, str(Path(__file__).resolve().parent))

import hrl_model  # noqa: E402
from hrl_model import BUILD_F, NUM_BINS, NUM_CHANNELS  # noqa: E402

STRUCTURE = np.array([[1, 1, 1],
                      [0, 1, 0],
                      [1, 1, 1]])


class CheckError(Exception):
    pass


def output_frames(beats, build):
    """Complete output frames of one epoch as lists of 64-bit words."""
    result = []
    words = []
    pending_high = None
    for data, last in beats:
        if build == BUILD_F:
            words.append(data)
        elif pending_high is None:
            pending_high = data
            if last:
                raise CheckError("tlast on the first half of a record word")
        else:
            words.append(pending_high << 32 | data)
            pending_high = None
        if last:
            result.append(words)
            words = []
    return result


def split_clusters(words, build):
    """Clusters of one output frame as (hit word lists, record word 0, word 1)."""
    clusters = []
    hits = []
    index = 0
    while index < len(words):
        word = words[index]
        word_type = (word >> 60) & 0xF
        if word_type == hrl_model.TYPE_CLUSTER:
            if index + 1 >= len(words):
                raise CheckError("cluster record cut short")
            clusters.append((hits, word, words[index + 1]))
            hits = []
            index += 2
        elif word_type == hrl_model.TYPE_FRAME:
            if hits:
                raise CheckError("hits after the last cluster record")
            if index + 2 != len(words):
                raise CheckError("frame record not at the end of the frame")
            return clusters, (word, words[index + 1])
        elif build == BUILD_F and word_type == hrl_model.TYPE_HIT:
            count = (word >> 24) & 0x1F
            length = 1 + (count + 3) // 4
            hits.append(tuple(words[index:index + length]))
            index += length
        else:
            raise CheckError(f"unexpected word {word:016x}")
    raise CheckError("output frame without a frame record")


def neighbors(a, b):
    return abs(a.channel - b.channel) == 1 and abs(a.bin - b.bin) <= 1


def components(hits):
    """Component label of each non-collision hit, and the components."""
    grid = np.zeros((NUM_CHANNELS, NUM_BINS), dtype=np.int32)
    owners = [hit for hit in hits if not hit.collision]
    for hit in owners:
        grid[hit.channel, hit.bin] = 1
    labels, count = ndimage.label(grid, structure=STRUCTURE)
    label_of = {hit.number: int(labels[hit.channel, hit.bin]) for hit in owners}
    members = {label: [] for label in range(1, count + 1)}
    for hit in owners:
        members[label_of[hit.number]].append(hit)
    return label_of, members


def is_unbranched(members):
    cells = {hit.cell for hit in members}
    edges = 0
    for channel, time_bin in cells:
        degree = sum(1 for dc in (-1, 1) for db in (-1, 0, 1)
                     if (channel + dc, time_bin + db) in cells)
        if degree > 2:
            return False
        edges += degree
    return edges // 2 == len(cells) - 1


def check_frame_f(result, clusters):
    by_words = {}
    for hit in result.hits:
        by_words.setdefault(tuple(hit.words), []).append(hit)
    label_of, members = components(result.hits)
    cluster_of = {}

    for number, (hit_words, record0, _) in enumerate(clusters):
        hits = []
        for words in hit_words:
            candidates = by_words.get(words)
            if not candidates:
                raise CheckError(f"cluster {number}: hit {words[0]:016x} not accepted "
                                 "or sent twice")
            hits.append(candidates.pop(0))
        if not hits:
            raise CheckError(f"cluster {number}: no hits")
        collision = bool((record0 >> 59) & 1)
        if collision:
            if len(hits) != 1 or not hits[0].collision:
                raise CheckError(f"cluster {number}: collision record on a non-collision "
                                 "cluster")
            continue
        if any(hit.collision for hit in hits):
            raise CheckError(f"cluster {number}: collision hit inside a cluster")
        labels = {label_of[hit.number] for hit in hits}
        if len(labels) != 1:
            raise CheckError(f"cluster {number}: spans {len(labels)} components")
        for first, second in zip(hits, hits[1:]):
            if not neighbors(first, second):
                raise CheckError(f"cluster {number}: hits {first.number} and "
                                 f"{second.number} are consecutive but not neighbors")
        for hit in hits:
            cluster_of[hit.number] = number

    left = [hit for hits in by_words.values() for hit in hits]
    if left:
        raise CheckError(f"{len(left)} accepted hits not sent, first {left[0].number}")

    for label, component in members.items():
        if not is_unbranched(component):
            continue
        sent_in = {cluster_of[hit.number] for hit in component}
        if len(sent_in) != 1:
            raise CheckError(f"unbranched component of {len(component)} hits at channel "
                             f"{component[0].channel} bin {component[0].bin} left as "
                             f"{len(sent_in)} clusters")


def record_summary(record0, record1):
    return ((record0 >> 16) & 0x7FF,
            (record0 >> 48) & 0xFF, (record0 >> 40) & 0xFF,
            (record0 >> 34) & 0x3F, (record0 >> 28) & 0x3F,
            record1 >> 32)


def component_summary(hits):
    channels = [hit.channel for hit in hits]
    bins = [hit.bin for hit in hits]
    return (len(hits), min(channels), max(channels), min(bins), max(bins),
            sum(hit.charge for hit in hits))


def check_frame_s(result, clusters):
    _, members = components(result.hits)
    records = [record_summary(record0, record1)
               for _, record0, record1 in clusters if not (record0 >> 59) & 1]
    collisions = len(clusters) - len(records)
    expected_collisions = sum(1 for hit in result.hits if hit.collision)
    if collisions != expected_collisions:
        raise CheckError(f"{collisions} collision records for "
                         f"{expected_collisions} collision hits")
    sent = sum(summary[0] for summary in records)
    owners = len(result.hits) - expected_collisions
    if sent != owners:
        raise CheckError(f"cluster records hold {sent} hits for {owners}")
    for component in members.values():
        if not is_unbranched(component):
            continue
        summary = component_summary(component)
        if records.count(summary) < 1:
            raise CheckError(f"unbranched component of {len(component)} hits at "
                             f"channel {component[0].channel} bin {component[0].bin} "
                             "has no single cluster record")


def check(stim_text, out_text, build):
    model = hrl_model.Model(build)
    items = hrl_model.parse_stimulus(stim_text)
    for item in items:
        if isinstance(item, hrl_model.Read):
            item.expected = None
        model.step(item)
    received = hrl_model.parse_beats(out_text)
    if len(received) > len(model.frames):
        raise CheckError(f"{len(received)} epochs received, {len(model.frames)} sent")

    checked = 0
    for epoch, beats in enumerate(received):
        for index, words in enumerate(output_frames(beats, build)):
            if index >= len(model.frames[epoch]):
                raise CheckError(f"epoch {epoch}: more output frames than input frames")
            result = model.frames[epoch][index]
            where = f"epoch {epoch} frame {index}"
            try:
                clusters, _ = split_clusters(words, build)
                if build == BUILD_F:
                    check_frame_f(result, clusters)
                else:
                    check_frame_s(result, clusters)
            except CheckError as error:
                raise CheckError(f"{where}: {error}") from None
            checked += 1
    return checked


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=("F", "S"), required=True)
    parser.add_argument("case", type=Path, help="case folder with stim.txt and out.txt")
    args = parser.parse_args()
    try:
        checked = check((args.case / "stim.txt").read_text(),
                        (args.case / "out.txt").read_text(), args.build)
    except (CheckError, OSError, ValueError) as error:
        print(f"label check failed: {error}")
        return 1
    print(f"label check passed: {checked} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
