"""Merge Verilator coverage files and report line, branch and cover-point coverage of the RTL."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

RTL_PREFIX = "rtl/"
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    for text in path.read_text(errors="replace").splitlines():
        match = RECORD.match(text)
        if match:
            fields = dict(FIELD.findall(match.group(1)))
            yield fields, int(match.group(2))


def read_waivers(path):
    waivers = []
    if not path.exists():
        return waivers
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"{path}:{number}: a waiver needs a file, a line or range and a reason")
        first, _, last = parts[1].partition("-")
        waivers.append((parts[0], int(first), int(last or first), parts[2]))
    return waivers


def waived(waivers, name, line):
    return any(name == file and first <= line <= last for file, first, last, _ in waivers)


def collect(data):
    """Point counts per build, summed over instances, and cover counts."""
    points = {}
    covers = {}
    for build, path in data.items():
        build_points = defaultdict(int)
        build_covers = defaultdict(int)
        for fields, count in read_points(path):
            kind = fields.get("t")
            if kind == "user":
                module = fields.get("page", "").split("/")[-1].split("__")[0]
                build_covers[f"{module}.{fields.get('o')}"] += count
            elif kind in ("line", "branch") and fields.get("f", "").startswith(RTL_PREFIX):
                key = (fields["f"], int(fields["l"]), fields.get("S", ""), kind,
                       fields.get("o", ""), int(fields.get("n", 0)))
                build_points[key] += count
        points[build] = build_points
        covers[build] = build_covers
    return points, covers


def check_runs(builds, case_root, result_root):
    """Every case of a build needs a passing result and the coverage file of that run."""
    problems = []
    for build in builds:
        cases = sorted(path.parent.name for path in (case_root / build).glob("*/stim.txt"))
        if not cases:
            problems.append(f"no cases of build {build} under {case_root}")
        for case in cases:
            result = result_root / build / f"{case}.sim"
            if not result.exists():
                problems.append(f"no result of case {build}/{case} under {result_root}")
            elif not result.read_text().startswith("PASS"):
                problems.append(f"case failed: {build}/{case}")
            elif not (case_root / build / case / "coverage.dat").exists():
                problems.append(f"no coverage file of case {build}/{case}")
    return problems


def union(points):
    """Points of all builds, one per source point. The same point in two builds is matched by
    its rank among the points of equal file, line, range, type and comment."""
    merged = defaultdict(int)
    for build_points in points.values():
        groups = defaultdict(list)
        for key, count in build_points.items():
            groups[key[:5]].append((key[5], count))
        for key, entries in groups.items():
            for rank, (_, count) in enumerate(sorted(entries)):
                merged[key + (rank,)] = max(merged[key + (rank,)], count)
    return merged


def tally(points, waivers):
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = defaultdict(list)
    excluded = 0
    for key, count in points.items():
        name, line, _, kind = key[:4]
        if waived(waivers, name, line):
            excluded += 1
            continue
        files[name][kind][1] += 1
        if count:
            files[name][kind][0] += 1
        else:
            missed[name].append(f"{line}{'b' if kind == 'branch' else ''}")
    return files, missed, excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def totals(files):
    lines = [sum(entry["line"][i] for entry in files.values()) for i in (0, 1)]
    branches = [sum(entry["branch"][i] for entry in files.values()) for i in (0, 1)]
    return lines, branches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="BUILD=FILE, the merged coverage file of a build")
    parser.add_argument("--cases", type=Path, required=True, help="case folders of the runs")
    parser.add_argument("--results", type=Path, required=True, help="pass or fail of each run")
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--min", type=float, default=90.0, help="required percentage")
    args = parser.parse_args()

    data = dict(item.split("=", 1) for item in args.data)
    data = {build: Path(path) for build, path in data.items()}
    builds = list(data)
    waivers = read_waivers(args.waivers)
    points, covers = collect(data)
    for build in builds:
        if not points[build]:
            sys.exit(f"no line or branch points in {data[build]}, so its bench was built "
                     "without line coverage")

    files, missed, excluded = tally(union(points), waivers)
    lines, branches = totals(files)
    report = ["Verilator line and branch points of rtl/, builds " + " and ".join(builds)
              + " merged", ""]
    report.append(f"{'file':28} {'line points':>18} {'branch points':>19}")
    for name in sorted(files):
        entry = files[name]
        report.append(f"{name[len(RTL_PREFIX):]:28} "
                      f"{entry['line'][0]:5}/{entry['line'][1]:<5} {percent(*entry['line']):5.1f}% "
                      f"{entry['branch'][0]:5}/{entry['branch'][1]:<5} {percent(*entry['branch']):5.1f}%")
    report.append(f"{'total':28} {lines[0]:5}/{lines[1]:<5} {percent(*lines):5.1f}% "
                  f"{branches[0]:5}/{branches[1]:<5} {percent(*branches):5.1f}%")
    for build in builds:
        build_files, _, _ = tally(points[build], waivers)
        build_lines, build_branches = totals(build_files)
        report.append(f"{'build ' + build + ' alone':28} {percent(*build_lines):18.1f}% "
                      f"{percent(*build_branches):19.1f}%")
    report.append(f"points excluded by {args.waivers}: {excluded}")

    report.append("")
    report.append("uncovered points (line, b for a branch)")
    for name in sorted(missed):
        report.append(f"  {name}: {' '.join(sorted(set(missed[name]), key=lambda t: int(t.rstrip('b'))))}")

    report.append("")
    report.append("cover points, hits summed over cases and instances")
    zero_covers = []
    for build in builds:
        for name in sorted(covers[build]):
            count = covers[build][name]
            report.append(f"  {build} {name:56} {count}")
            if count == 0:
                zero_covers.append(f"{build} {name}")

    problems = []
    if percent(*lines) < args.min:
        problems.append(f"line coverage {percent(*lines):.1f}% is below {args.min:.0f}%")
    if percent(*branches) < args.min:
        problems.append(f"branch coverage {percent(*branches):.1f}% is below {args.min:.0f}%")
    problems += [f"cover point never hit: {name}" for name in zero_covers]
    problems += check_runs(builds, args.cases, args.results)
    report.append("")
    report += problems or ["all targets met"]

    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
