#!/usr/bin/env python3
"""Apply each fault of emit_order_faults.md to a copy of rtl/, run the order proof on that copy and
the emit unit testbench with the order checker. The rows of a fault share its id. A fault that
breaks the response, which the order proof cannot see, also gets the response proof, and it is
caught by that proof and the checker's response assertion."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
ROOT = FORMAL.parent
TABLE = FORMAL / "emit_order_faults.md"


def unquote(cell):
    return cell.strip().strip("`").replace("\\|", "|")


def read_table():
    faults = {}
    for line in TABLE.read_text().splitlines():
        if not line.startswith("| E"):
            continue
        cells = re.split(r"(?<!\\)\|", line)[1:-1]
        ident, place, old, new, breaks = (cell.strip() for cell in cells)
        file_name, number = place.rsplit(":", 1)
        fault = faults.setdefault(ident, dict(id=ident, breaks=breaks, edits=[]))
        fault["edits"].append(dict(file=file_name, line=int(number), old=unquote(old),
                                   new=unquote(new)))
    return list(faults.values())


def prepare(work, fault):
    """Copy rtl/ and formal/ and apply the fault. Returns an error text or None."""
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(FORMAL, work / "formal", ignore=shutil.ignore_patterns("*.py", "*.md"))
    (work / "dv").symlink_to(ROOT / "dv")

    # every row is checked before any is applied
    for edit in fault["edits"]:
        lines = (work / edit["file"]).read_text().splitlines()
        index = edit["line"] - 1
        if index >= len(lines) or lines[index].strip() != edit["old"]:
            return f"line {edit['line']} of {edit['file']} is not the old text"
    for edit in fault["edits"]:
        path = work / edit["file"]
        lines = path.read_text().splitlines(keepends=True)
        index = edit["line"] - 1
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + edit["new"] + "\n"
        path.write_text("".join(lines))
    return None


def prove(work, task):
    """A task of the order harness as make formal runs it. Returns the result and the failed
    assertions."""
    log = work / f"order_{task}.log"
    with log.open("w") as out:
        subprocess.run(["sby", "-f", "-d", str(work / f"order_{task}"), "hrl_emit_order.sby", task],
                       cwd=work / "formal", stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text()
    status = re.search(r"DONE \(([A-Z]+)", text)
    failed = sorted(set(re.findall(r"Assert failed in \S+: (\S+)", text)))
    return (status.group(1) if status else "no result"), failed


def simulate(work, pattern):
    """Emit unit testbench in build F, run on past the first failed assertion so that the order
    checker is heard even if another checker fails first. Returns the result and the first order
    checker message that matches pattern."""
    out = work / "emit"
    binary = out / "full_f" / "Vhrl_emit_tb"
    log = work / "unit.log"
    with log.open("w") as text:
        build = subprocess.run(["make", "--no-print-directory", "-C",
                                str(ROOT / "dv" / "tests" / "emit"), str(binary), f"ROOT={work}",
                                f"OUT={out}"], stdout=text, stderr=subprocess.STDOUT)
        if build.returncode != 0:
            return "no build", None
        run = subprocess.run([str(binary), "+seed=1", "+verilator+rand+reset+2",
                              "+verilator+seed+1", "+verilator+error+limit+100000"],
                             cwd=out / "full_f", stdout=text, stderr=subprocess.STDOUT)
    output = log.read_text(errors="replace")
    message = re.search(r"emit order: " + pattern + r"[^\n]*", output)
    passed = run.returncode == 0 and re.search(r"^PASS emit", output, re.M) is not None
    return ("PASS" if passed else "FAIL"), (message.group(0) if message else None)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("ids", nargs="*")
    arguments = parser.parse_args()

    status = 0
    for fault in read_table():
        if arguments.ids and fault["id"] not in arguments.ids:
            continue
        work = arguments.out.resolve() / fault["id"]
        error = prepare(work, fault)
        if error:
            print(f"{fault['id']}: not applied, {error}")
            status = 1
            continue

        # An order fault is caught only if the order proof does not pass and the order checker
        # fails in simulation, a response fault only if the response proof does not pass and the
        # response assertion fails in simulation.
        response = fault["breaks"] == "response"
        result, failed = prove(work, "prove")
        text = f"order proof {result}" + (f" ({', '.join(failed)})" if failed else "")
        caught = result != "PASS"
        if response:
            result, failed = prove(work, "response_prove")
            text += f", response proof {result}" + (f" ({', '.join(failed)})" if failed else "")
            caught = result != "PASS"
        unit, message = simulate(work, r"\d+ ready cycles after" if response else "")
        caught = caught and unit == "FAIL" and message is not None
        print(f"{fault['id']} {fault['breaks']}: {'caught' if caught else 'NOT CAUGHT'}, {text}"
              + f", unit testbench {unit}" + (f" ({message[:160]})" if message else ""))
        if not caught:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
