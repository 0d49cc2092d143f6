"""Recompute every cluster and frame record of a case from the interface specification.

The input frames are parsed here, without the reference model. In F each cluster record is
recomputed from the hits that the output sent before it. In S each cluster record is recomputed
from the input with its membership taken from a walk written here, and compared with the
records of the F output of the same input frame where the F run of the case holds that frame.
"""

import argparse
import sys
from collections import Counter
from dataclasses import dataclass
from pathlib import Path

NUM_CHANNELS = 256
NUM_BINS = 64
MAX_HITS = 1024
MAX_SAMPLES = 28
DROPPED_TOP = 0xFFFF

TYPE_NULL = 0x0
TYPE_HIT = 0x1
TYPE_CLUSTER = 0xC
TYPE_FRAME = 0xF

CTRL_ADDRESS = 0x008
CTRL_BITS = 0x10F

HEADER_RESERVED = 0xE0FF_FFFF

MESSAGES_SHOWN = 20


class CheckError(Exception):
    pass


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


# input side

@dataclass
class InputHit:
    number: int
    channel: int
    bin: int
    words: tuple
    collision: bool = False


@dataclass
class InputFrame:
    beats: tuple
    shift: int
    drop_policy: bool
    hits: list
    dropped: int = 0
    overflow: bool = False
    abort: bool = False
    format_error: bool = False


def hit_length(header):
    return 1 + (field(header, 24, 5) + 3) // 4


def parse_input_frame(beats, ctrl):
    shift = ctrl & 0xF
    drop_policy = bool(ctrl >> 8 & 1)
    frame = InputFrame(tuple(beats), shift, drop_policy, [])
    headers = 0
    complete = 0
    index = 0

    while index < len(beats):
        word, last = beats[index]
        word_type = field(word, 60, 4)
        if word_type == TYPE_NULL:
            index += 1
            continue
        if word_type != TYPE_HIT:
            frame.abort = frame.format_error = True
            break

        headers += 1
        count = field(word, 24, 5)
        if count == 0 or count > MAX_SAMPLES:
            frame.abort = frame.format_error = True
            break
        if last:
            frame.format_error = True
            frame.dropped += 1
            break

        length = hit_length(word)
        words = beats[index:index + length]
        if len(words) < length or any(word_last for _, word_last in words[:-1]):
            frame.format_error = True
            frame.dropped += 1
            break
        index += length

        time_bin = field(word, 48, 12) >> shift
        if word & HEADER_RESERVED or field(word, 40, 8) >= NUM_CHANNELS or time_bin >= NUM_BINS:
            frame.format_error = True
            frame.dropped += 1
            continue

        complete += 1
        if complete > MAX_HITS:
            frame.overflow = True
            if drop_policy:
                frame.abort = True
                break
            frame.dropped += 1
            continue

        frame.hits.append(InputHit(complete - 1, field(word, 40, 8), time_bin,
                                   tuple(data for data, _ in words)))

    if frame.abort:
        frame.hits = []
        frame.dropped = headers
    frame.dropped = min(frame.dropped, DROPPED_TOP)

    owned = set()
    for hit in frame.hits:
        cell = (hit.channel, hit.bin)
        hit.collision = cell in owned
        owned.add(cell)
    return frame


def parse_stimulus(text):
    """Complete input frames of every epoch, each with the CTRL value of its first word."""
    epochs = [[]]
    ctrl = 0
    beats = []
    frame_ctrl = 0
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        kind = fields[0]
        if kind == "D":
            if not beats:
                frame_ctrl = ctrl
            last = fields[2] == "1"
            beats.append((int(fields[1], 16), last))
            if last:
                epochs[-1].append(parse_input_frame(beats, frame_ctrl))
                beats = []
        elif kind in ("W", "K"):
            address = int(fields[1], 16) & ~0x3
            if address == CTRL_ADDRESS:
                lanes = 0
                for lane in range(4):
                    if int(fields[3], 16) >> lane & 1:
                        lanes |= 0xFF << (8 * lane)
                ctrl = (ctrl & ~lanes | int(fields[2], 16) & lanes) & CTRL_BITS
        elif kind == "P":
            epochs.append([])
            ctrl = 0
            beats = []
        elif kind not in ("Q", "R", "E", "X", "G", "S", "T", "M"):
            raise CheckError(f"unknown stimulus line: {line}")
    return epochs


# walk

def neighbor_cells(channel, time_bin):
    order = ((channel + 1, time_bin), (channel + 1, time_bin - 1), (channel + 1, time_bin + 1),
             (channel - 1, time_bin), (channel - 1, time_bin - 1), (channel - 1, time_bin + 1))
    return [(c, b) for c, b in order if 0 <= c < NUM_CHANNELS and 0 <= b < NUM_BINS]


def walk(hits):
    """Clusters of the accepted hits as lists of hits, in output order."""
    owner = {}
    for hit in hits:
        if not hit.collision:
            owner[(hit.channel, hit.bin)] = hit
    pending = {hit.number: hit for hit in hits}

    def pending_cells(hit):
        return [cell for cell in neighbor_cells(hit.channel, hit.bin)
                if cell in owner and owner[cell].number in pending]

    def chain(start):
        hits_in_chain = [start]
        current = start
        while True:
            cells = pending_cells(current)
            if not cells:
                return hits_in_chain
            current = owner[cells[0]]
            del pending[current.number]
            hits_in_chain.append(current)

    clusters = []
    while pending:
        entry = pending.pop(max(pending))
        if entry.collision:
            clusters.append([entry])
            continue
        cells = pending_cells(entry)
        return_cell = cells[1] if len(cells) > 1 else None
        first = chain(entry)
        second = []
        if return_cell is not None and owner[return_cell].number in pending:
            start = owner[return_cell]
            del pending[start.number]
            second = chain(start)
        clusters.append(first[::-1] + second)
    return clusters


def component_count(hits):
    parent = {}

    def root(cell):
        while parent[cell] != cell:
            parent[cell] = parent[parent[cell]]
            cell = parent[cell]
        return cell

    for hit in hits:
        if not hit.collision:
            parent[(hit.channel, hit.bin)] = (hit.channel, hit.bin)
    for cell in parent:
        for other in neighbor_cells(*cell):
            if other in parent:
                parent[root(cell)] = root(other)
    return len({root(cell) for cell in parent})


# records

def cluster_record(hit_words, shift, collision):
    """The two record words of a cluster whose hits are given as their input words."""
    channels, bins, charges, peaks = [], [], [], []
    for words in hit_words:
        header = words[0]
        count = field(header, 24, 5)
        samples = [field(word, 16 * slot, 16) for word in words[1:] for slot in range(4)][:count]
        channels.append(field(header, 40, 8))
        bins.append(field(header, 48, 12) >> shift)
        charges.append(sum(samples))
        peaks.append(max(samples))

    charge = sum(charges)
    if charge:
        channel_centroid = 64 * sum(q * c for q, c in zip(charges, channels)) // charge
        bin_centroid = 64 * sum(q * b for q, b in zip(charges, bins)) // charge
    else:
        channel_centroid = 32 * (min(channels) + max(channels))
        bin_centroid = 32 * (min(bins) + max(bins))
    edge = any(b in (0, NUM_BINS - 1) for b in bins)

    word0 = (TYPE_CLUSTER << 60 | int(collision) << 59 | int(edge) << 58
             | min(channels) << 48 | max(channels) << 40 | min(bins) << 34 | max(bins) << 28
             | len(hit_words) << 16 | max(peaks))
    word1 = charge << 32 | channel_centroid << 16 | bin_centroid
    return word0, word1


def frame_record(frame, sequence, clusters):
    word0 = (TYPE_FRAME << 60 | int(frame.overflow) << 59 | int(frame.abort) << 58
             | int(frame.format_error) << 57 | int(sequence == 0) << 56 | frame.shift << 48
             | (sequence & 0xFFFF) << 32 | len(frame.hits) << 16 | frame.dropped)
    word1 = (clusters & 0xFFFF) << 48
    return word0, word1


CLUSTER_FIELDS = (("COLLISION", 0, 59, 1), ("FRAME_EDGE", 0, 58, 1), ("reserved", 0, 56, 2),
                  ("CHANNEL_MIN", 0, 48, 8), ("CHANNEL_MAX", 0, 40, 8), ("BIN_MIN", 0, 34, 6),
                  ("BIN_MAX", 0, 28, 6), ("reserved", 0, 27, 1), ("HIT_COUNT", 0, 16, 11),
                  ("PEAK", 0, 0, 16), ("CHARGE", 1, 32, 32), ("CHANNEL_CENTROID", 1, 16, 16),
                  ("BIN_CENTROID", 1, 0, 16))

FRAME_FIELDS = (("OVERFLOW", 0, 59, 1), ("ABORT", 0, 58, 1), ("FORMAT", 0, 57, 1),
                ("FIRST_AFTER_RESET", 0, 56, 1), ("reserved", 0, 52, 4), ("TBIN_SHIFT", 0, 48, 4),
                ("SEQUENCE", 0, 32, 16), ("ACCEPTED", 0, 16, 16), ("DROPPED", 0, 0, 16),
                ("CLUSTERS", 1, 48, 16), ("reserved", 1, 0, 48))


def compare(fields, expected, seen):
    """Names and values of the fields in which two records differ."""
    if expected == seen:
        return []
    if field(expected[0], 60, 4) != field(seen[0], 60, 4):
        return [f"record {seen[0]:016x} {seen[1]:016x} where "
                f"{expected[0]:016x} {expected[1]:016x} is due"]
    differ = []
    for name, word, low, width in fields:
        want = field(expected[word], low, width)
        got = field(seen[word], low, width)
        if want != got:
            differ.append(f"{name} expected {want} seen {got}")
    return differ


# output side

def parse_output(text):
    epochs = [[]]
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "P":
            epochs.append([])
        elif fields[0] == "B":
            epochs[-1].append((int(fields[1], 16), fields[2] == "1"))
        else:
            raise CheckError(f"unknown output line: {line}")
    return epochs


def output_frames(beats, build):
    """Complete output frames as lists of 64-bit words. A frame cut off by reset is left out."""
    frames = []
    words = []
    beat_width = 64 if build == "F" else 32
    for index, (data, last) in enumerate(beats):
        if data >> beat_width:
            raise CheckError(f"beat {index} wider than {beat_width} bits")
        words.append(data)
        if last:
            if build == "S":
                if len(words) % 4:
                    raise CheckError(f"beat {index}: tlast after {len(words)} beats, "
                                     "not a whole number of records")
                words = [high << 32 | low for high, low in zip(words[0::2], words[1::2])]
            frames.append(words)
            words = []
    return frames


def split_output_frame(words):
    """Clusters as (hit word tuples, record) and the frame record of one output frame."""
    clusters = []
    hits = []
    index = 0
    while index < len(words):
        word = words[index]
        word_type = field(word, 60, 4)
        if word_type == TYPE_HIT:
            length = hit_length(word)
            if field(word, 24, 5) == 0 or index + length > len(words):
                raise CheckError(f"word {index}: hit header {word:016x} cut short")
            hits.append(tuple(words[index:index + length]))
            index += length
        elif word_type in (TYPE_CLUSTER, TYPE_FRAME) and index + 1 < len(words):
            record = (word, words[index + 1])
            index += 2
            if word_type == TYPE_FRAME:
                if index != len(words):
                    raise CheckError("frame record before the frame end")
                if hits:
                    raise CheckError(f"{len(hits)} hits after the last cluster record")
                return clusters, record
            clusters.append((hits, record))
            hits = []
        else:
            raise CheckError(f"word {index}: unexpected {word:016x}")
    raise CheckError("no frame record")


# checks

class Report:

    def __init__(self):
        self.messages = []
        self.frames = 0
        self.clusters = 0
        self.compared = 0

    def add(self, where, text):
        self.messages.append(f"{where}: {text}")


def check_frame_f(frame, sequence, words, where, report):
    clusters, record = split_output_frame(words)
    hits_left = Counter((hit.words, hit.collision) for hit in frame.hits)
    shift = frame.shift

    for number, (hit_words, seen) in enumerate(clusters):
        place = f"{where} cluster {number}"
        if not hit_words:
            report.add(place, "cluster record without hits")
            continue
        flagged = bool(field(seen[0], 59, 1))
        collision_hits = 0
        for words in hit_words:
            for kind in (flagged, not flagged):
                if hits_left[(words, kind)]:
                    hits_left[(words, kind)] -= 1
                    collision_hits += kind
                    break
            else:
                report.add(place, f"hit {words[0]:016x} not accepted or sent twice")
        if collision_hits and len(hit_words) > 1:
            report.add(place, f"{collision_hits} collision hits in a cluster of "
                       f"{len(hit_words)} hits")
        collision = collision_hits == 1 and len(hit_words) == 1
        expected = cluster_record(hit_words, shift, collision)
        for text in compare(CLUSTER_FIELDS, expected, seen):
            report.add(place, text)
        report.clusters += 1

    missing = sum(hits_left.values())
    if missing:
        report.add(where, f"{missing} accepted hits not sent")

    sent = sum(len(hit_words) for hit_words, _ in clusters)
    if sent != len(frame.hits):
        report.add(where, f"{sent} hits sent, {len(frame.hits)} accepted")

    walked = [tuple(hit.words for hit in cluster) for cluster in walk(frame.hits)]
    if walked != [tuple(hit_words) for hit_words, _ in clusters]:
        report.add(where, f"cluster membership or order differs from the walk "
                   f"({len(walked)} clusters walked, {len(clusters)} sent)")

    check_frame_record(frame, sequence, record, len(clusters), where, report)


def check_frame_s(frame, sequence, words, reference, where, report):
    clusters, record = split_output_frame(words)
    walked = walk(frame.hits)
    expected_records = [cluster_record([hit.words for hit in cluster], frame.shift,
                                       len(cluster) == 1 and cluster[0].collision)
                        for cluster in walked]
    for number, (hit_words, seen) in enumerate(clusters):
        place = f"{where} cluster {number}"
        if hit_words:
            report.add(place, f"{len(hit_words)} hit words before the record in S")
        if number < len(expected_records):
            for text in compare(CLUSTER_FIELDS, expected_records[number], seen):
                report.add(place, text)
        report.clusters += 1
    if len(clusters) != len(expected_records):
        report.add(where, f"{len(clusters)} cluster records sent, {len(expected_records)} "
                   "walked")

    if reference is not None:
        report.compared += 1
        reference_records = [seen for _, seen in split_output_frame(reference)[0]]
        seen_records = [seen for _, seen in clusters]
        if seen_records != reference_records:
            report.add(where, "cluster records differ from those of the F output of this frame")

    check_frame_record(frame, sequence, record, len(clusters), where, report)


def check_frame_record(frame, sequence, seen, clusters, where, report):
    expected = frame_record(frame, sequence, clusters)
    for text in compare(FRAME_FIELDS, expected, seen):
        report.add(f"{where} frame record", text)

    # the cluster count lies between the components (each with its collision hits) and the hits
    collisions = sum(hit.collision for hit in frame.hits)
    fewest = component_count(frame.hits) + collisions
    if not fewest <= clusters <= len(frame.hits):
        report.add(where, f"{clusters} clusters for {len(frame.hits)} hits in {fewest} "
                   "components and collision hits")
    report.frames += 1


def check(stim_text, out_text, build, reference_text=None, reference_stim_text=None):
    inputs = parse_stimulus(stim_text)
    received = parse_output(out_text)
    if len(received) > len(inputs):
        raise CheckError(f"{len(received)} output epochs for {len(inputs)} input epochs")

    reference_inputs = reference = None
    if reference_text is not None:
        reference_inputs = parse_stimulus(reference_stim_text)
        reference = parse_output(reference_text)

    report = Report()
    for epoch, beats in enumerate(received):
        try:
            frames = output_frames(beats, build)
        except CheckError as error:
            report.add(f"epoch {epoch}", str(error))
            continue
        if len(frames) > len(inputs[epoch]):
            report.add(f"epoch {epoch}", f"{len(frames)} output frames for "
                       f"{len(inputs[epoch])} input frames")

        reference_frames = []
        if reference is not None and epoch < len(reference):
            try:
                reference_frames = output_frames(reference[epoch], "F")
            except CheckError:
                reference_frames = []

        for sequence, (frame, words) in enumerate(zip(inputs[epoch], frames)):
            where = f"epoch {epoch} frame {sequence}"
            try:
                if build == "F":
                    check_frame_f(frame, sequence, words, where, report)
                    continue
                same_input = (sequence < len(reference_frames)
                              and epoch < len(reference_inputs)
                              and sequence < len(reference_inputs[epoch])
                              and reference_inputs[epoch][sequence].beats == frame.beats
                              and reference_inputs[epoch][sequence].shift == frame.shift
                              and reference_inputs[epoch][sequence].drop_policy
                              == frame.drop_policy)
                check_frame_s(frame, sequence, words,
                              reference_frames[sequence] if same_input else None, where, report)
            except CheckError as error:
                report.add(where, str(error))
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=("F", "S"), required=True)
    parser.add_argument("--output", default="out.txt",
                        help="output file of the case folder to check (out.txt or expected.txt)")
    parser.add_argument("--reference", type=Path, default=None,
                        help="S: folder of the F run of the same case")
    parser.add_argument("case", type=Path, help="case folder with stim.txt and the output")
    args = parser.parse_args()

    try:
        reference_text = reference_stim_text = None
        if args.build == "S" and args.reference is not None:
            reference_file = args.reference / args.output
            if reference_file.exists():
                reference_text = reference_file.read_text()
                reference_stim_text = (args.reference / "stim.txt").read_text()
        report = check((args.case / "stim.txt").read_text(),
                       (args.case / args.output).read_text(), args.build,
                       reference_text, reference_stim_text)
    except (CheckError, OSError, ValueError, IndexError) as error:
        print(f"record check failed on {args.output}: {error}")
        return 1

    for message in report.messages[:MESSAGES_SHOWN]:
        print(message)
    counts = f"{report.frames} frames, {report.clusters} cluster records"
    if args.build == "S":
        counts += f", {report.compared} frames compared with the F output"
    if report.messages:
        print(f"record check failed on {args.output}: {len(report.messages)} mismatches in "
              f"{counts}, first {report.messages[0]}")
        return 1
    if report.frames == 0:
        print(f"record check failed on {args.output}: no complete output frame")
        return 1
    print(f"record check passed on {args.output}: {counts}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
