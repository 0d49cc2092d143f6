#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test case on that copy."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.md"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"


def code_of(line):
    return line.split("//", 1)[0].strip()


def unquote(cell):
    return cell.strip().strip("`").replace("\\|", "|")


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.startswith("| M"):
            continue
        cells = re.split(r"(?<!\\)\|", line)[1:-1]
        ident, place, old, new, kind, test = (cell.strip() for cell in cells)
        file_name, number = place.rsplit(":", 1)
        rows.append(dict(id=ident, file=file_name, line=int(number), old=unquote(old),
                         new=unquote(new), kind=kind, test=test))
    return rows


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split(None, 1)
                waivers[ident] = reason.strip()
    return waivers


def read_equivalent():
    proofs = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, *arguments = line.split()
                proofs[ident] = arguments
    return proofs


def prove_equivalent(ident, arguments, out_root):
    proof = subprocess.run([sys.executable, str(Path(__file__).resolve().parent / "equiv.py"),
                            ident, "--out", str(out_root / "equiv")] + arguments, cwd=ROOT,
                           capture_output=True, text=True)
    return proof.returncode == 0, proof.stdout.strip().splitlines()[-1:]


def prepare(work, mutant, revision=None):
    """Copy the tree a case run needs and apply the mutant. Returns an error text or None."""
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    if revision:
        archive = subprocess.run(["git", "archive", revision, "rtl", "dv", "Makefile"], cwd=ROOT,
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(work)], input=archive.stdout, check=True)
    else:
        shutil.copytree(ROOT / "rtl", work / "rtl")
        (work / "dv").symlink_to(ROOT / "dv")
        (work / "Makefile").symlink_to(ROOT / "Makefile")
    if mutant is None:
        return None
    path = work / mutant["file"]
    lines = path.read_text().splitlines(keepends=True)
    # edits above the line move it, so the nearest line with the same text is taken
    matches = [index for index, line in enumerate(lines) if code_of(line) == mutant["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda candidate: abs(candidate + 1 - mutant["line"]))
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    comment = line.split("//", 1)[1] if "//" in line else None
    lines[index] = indent + mutant["new"] + (f"  //{comment}" if comment else "\n")
    path.write_text("".join(lines))
    return None


def run_cases(work, build, cases, jobs, timeout):
    """Build the testbench on the copy once and run the named cases with the Makefile's case
    rule. Returns the status and detail of each case."""
    out = work / "out"
    environment = dict(os.environ, PYTHONDONTWRITEBYTECODE="1")
    generate = subprocess.run(
        [sys.executable, "dv/model/hrl_mkcases.py", "--build", build, "--out",
         f"out/cases/{build}", *cases], cwd=work, capture_output=True, text=True, env=environment)
    if generate.returncode != 0:
        return {case: ("case error", generate.stderr.strip().splitlines()[-1:]) for case in cases}

    # line coverage is left out because it only slows the build and the run
    make = ["make", "--no-print-directory", "BUILD_DIR=out", f"JOBS={jobs}",
            f"CASE_TIMEOUT={timeout}", "LINE_COVERAGE="]
    built = subprocess.run(make + [f"out/sim/{build}/Vhrl_tb"], cwd=work, capture_output=True,
                           text=True, env=environment)
    if built.returncode != 0:
        return {case: ("build error", built.stdout.strip().splitlines()[-2:]) for case in cases}
    subprocess.run(make + [f"-j{jobs}"] + [f"out/results/{build}/{case}.sim" for case in cases],
                   cwd=work, capture_output=True, text=True, env=environment)

    statuses = {}
    for case in cases:
        result = (out / "results" / build / f"{case}.sim").read_text().strip()
        log = out / "cases" / build / case / "sim.log"
        log_text = log.read_text(errors="replace") if log.exists() else ""
        if result.startswith("PASS"):
            statuses[case] = ("pass", [])
        elif "no PASS line" in result and "watchdog" not in log_text:
            statuses[case] = ("timeout", [result])
        else:
            statuses[case] = ("fail", [result])
    return statuses


def evaluate(mutant, out_root, timeout, revision):
    work = out_root / mutant["id"]
    error = prepare(work, mutant, revision)
    if error:
        return mutant["id"], error, []
    build, case = mutant["test"].split("/")
    status, detail = run_cases(work, build, [case], 1, timeout)[case]
    outcome = {"pass": "survived", "fail": "killed"}.get(status, status)
    return mutant["id"], outcome, detail


def baseline(build, cases, out_root, timeout, revision):
    work = out_root / "baseline" / build
    prepare(work, None, revision)
    statuses = run_cases(work, build, sorted(cases), 2, timeout)
    return {f"{build}/{case}": status for case, status in statuses.items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--rev", help="take rtl/, dv/ and the Makefile from this git revision "
                        "instead of the working tree")
    args = parser.parse_args()

    out_root = (ROOT / args.out).resolve()
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    waivers = read_waivers()
    tests = defaultdict(set)
    for row in rows:
        build, case = row["test"].split("/")
        tests[build].add(case)

    # The unmutated runs share the pool with the mutants. A mutant whose test fails unmutated is
    # reported as not run, whatever its own result.
    reference = {}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        references = [pool.submit(baseline, build, cases, out_root, args.timeout, args.rev)
                      for build, cases in sorted(tests.items())]
        futures = {pool.submit(evaluate, row, out_root, args.timeout, args.rev): row["test"]
                   for row in rows}
        for future in concurrent.futures.as_completed(references):
            reference.update(future.result())
        broken = {test for test, (status, _) in reference.items() if status != "pass"}
        for test in sorted(broken):
            print(f"baseline {test}: {reference[test][0]} {' '.join(reference[test][1])}",
                  flush=True)
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, detail = future.result()
            if futures[future] in broken:
                continue
            print(f"{ident} {outcome} {' '.join(detail)[:200]}", flush=True)
            results[ident] = (outcome, detail)

    proofs = read_equivalent()
    for ident, (outcome, detail) in list(results.items()):
        if outcome == "survived" and ident in proofs:
            proved, text = prove_equivalent(ident, proofs[ident], out_root)
            if proved:
                results[ident] = ("equivalent", text)
            print(f"{ident} equivalence {'shown' if proved else 'not shown'} {' '.join(text)}")

    lines = ["| id | test | result | detail |", "|---|---|---|---|"]
    killed = survived = equivalent = 0
    for row in rows:
        outcome, detail = results.get(row["id"], ("not run, baseline fails", []))
        if outcome == "survived" and row["id"] in waivers:
            outcome = f"survived, waived: {waivers[row['id']]}"
        killed += outcome == "killed"
        survived += outcome == "survived"
        equivalent += outcome == "equivalent"
        lines.append(f"| {row['id']} | {row['test']} | {outcome} | "
                     f"{' '.join(detail)[:160].replace('|', '/')} |")
    (out_root / "results.md").write_text("\n".join(lines) + "\n")
    waived = sum(1 for row in rows if results.get(row["id"], ("",))[0] == "survived"
                 and row["id"] in waivers)
    print(f"mutants: {killed} killed, {equivalent} equivalent, {waived} waived, {survived} "
          f"survived, {len(rows)} in table (results in {out_root / 'results.md'})")
    return 0 if killed + equivalent + waived == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
