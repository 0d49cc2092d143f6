#!/usr/bin/env python3
"""Show that a surviving mutant is equivalent to the RTL at the ports of its unit.

Both designs are synthesized flat with Yosys, every same-named wire and register is matched with
equiv_make and proved with equiv_simple and equiv_induct. Only the internal wires named with
--internal may stay unproven, and none of them may be a port.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402

ROOT = run.ROOT


def unit_files(top, work):
    sources = []
    for line in (ROOT / "rtl" / "hrl_f.f").read_text().split():
        if line.endswith(".sv"):
            sources.append(line)
    return [str(work / source) for source in sources]


def synthesize(files, top, build, output, log):
    script = (f"read_slang {' '.join(files)} --top {top} -G BUILD=hrl_pkg::BUILD_{build}; "
              f"synth -flatten -top {top}; opt -full; opt_clean -purge; "
              f"write_verilog -noattr {output}")
    subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], check=True,
                   stdout=subprocess.DEVNULL)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--top", required=True)
    parser.add_argument("--internal", action="append", default=[])
    parser.add_argument("--out", default="build/mutants/equiv")
    args = parser.parse_args()

    mutant = next(row for row in run.read_table() if row["id"] == args.id)
    out = (ROOT / args.out / args.id).resolve()
    gold = out / "gold"
    gate = out / "gate"
    run.prepare(gold, None)
    error = run.prepare(gate, mutant)
    if error:
        print(f"{args.id}: {error}")
        return 1

    failed = False
    for build in ("F", "S"):
        netlists = {}
        for name, work in (("gold", gold), ("gate", gate)):
            netlists[name] = out / f"{name}_{build}.v"
            synthesize(unit_files(args.top, work), args.top, build, netlists[name],
                       out / f"{name}_{build}_synth.log")
        script = out / f"equiv_{build}.ys"
        script.write_text("\n".join([
            f"read_verilog {netlists['gold']}", "proc", f"rename {args.top} gold",
            "design -stash gold",
            f"read_verilog {netlists['gate']}", "proc", f"rename {args.top} gate",
            "design -stash gate",
            "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
            "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
            "equiv_simple -seq 2", "equiv_induct -seq 2", "equiv_status", ""]))
        log = out / f"equiv_{build}.log"
        subprocess.run(["yosys", "-q", "-l", str(log), str(script)], check=True,
                       stdout=subprocess.DEVNULL)
        text = log.read_text()
        unproven = set(re.findall(r"Unproven \$equiv \S+ \\(\S+)_gold ", text))
        ports = set(re.findall(r"^\s*(?:input|output)\s+(?:\[[^\]]*\]\s*)?(\w+);",
                               netlists["gold"].read_text(), re.MULTILINE))
        allowed = set(args.internal) - ports
        left = unproven - allowed
        proven = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
        summary = proven.group(0) if proven else "no equiv summary"
        print(f"{args.id} build {build}: {summary}")
        if left:
            print(f"{args.id} build {build}: not shown equivalent, {len(left)} wires unproven, "
                  f"for example {sorted(left)[:5]}")
            failed = True
    if not failed:
        print(f"{args.id}: equivalent at the ports of {args.top} in both builds")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
