#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation run and append them to the table."""

import argparse
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.md"

# packages and wrappers hold no unit logic
EXCLUDED = {
    "hrl_pkg.sv",
    "hrl_emit_pkg.sv",
    "hrl_ram_sp.sv",
    "hrl_clkgate.sv",
    "hrl_reset_sync.sv",
}

SKIP_START = ("//", "/*", "*", "logic", "localparam", "parameter", "input", "output", "typedef",
              "module", "import", "for (", "genvar", "`", "end", "begin", "case", "unique",
              "default", "always", "initial", "return", "function", "endfunction")

DATA_WORDS = re.compile(
    r"data|sum|charge|peak|addr|bin|channel|moment|quotient|centroid|_min|_max|number|row|"
    r"record|word|sample|product|dividend|divisor|position|time|shift|cell|hit\b", re.IGNORECASE)

CONTROL_SUFFIX = re.compile(
    r"(_en|\.en|_we|\.we|valid|ready|req|grant|done|pop|push|start|last|busy|first|take|"
    r"release|full|empty|sent|write|read|end)(_s\d|_c\d)?(\[[^\]]*\])?$")

CONTROL_WORDS = re.compile(
    r"valid|ready|_en\b|_en_|\ben\b|_we\b|\bwe\b|req|grant|done|pop|push|count|state|start|"
    r"last|busy|first|fire|take|release|pulse|full|empty|room|free|active|clear|wait|stall|"
    r"keep|abort|overflow|format|gate|init|scrub|seq|index|ptr|head|tail|pending|checks|"
    r"enable|ctx|slot|ebuf|sel|hold|load|mode|phase|cycle|drain|reset|frames|outstanding|credit",
    re.IGNORECASE)

HEADER = """# Mutants

Every row below is a deliberate one-line fault in the RTL. The rows were drawn by
`dv/mutants/draw.py --seed hrl-mutants-1`, which picks the lines with `shuf` from a seeded random
source and the fault from a fixed list of operators, and classifies each line as control or
datapath. `make mutants` applies each row to its own copy of `rtl/` and runs the named test case
there. A row is removed only when it does not build or its line is gone. Later draws only add
rows.

| id | file:line | old text | new text | kind | test |
|---|---|---|---|---|---|
"""


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def one_bit_names(text):
    """Signals declared as plain one-bit logic in a file."""
    return set(re.findall(r"^\s*(?:input|output)?\s*logic\s+(\w+)\s*[,;]", text, re.MULTILINE))


def operators(code, one_bit=None):
    """Faults that apply to one line of code, in a fixed order: (name, new code)."""
    found = []

    def once(old, new, name, pattern=None):
        regex = re.compile(pattern if pattern else re.escape(old))
        match = regex.search(code)
        if match:
            found.append((name, code[:match.start()] + new + code[match.end():]))

    condition = re.search(r"\bif \((.*)\) begin$", code)
    if condition:
        inner = condition.group(1)
        found.append(("invert condition",
                      code[:condition.start(1)] + f"!({inner})" + code[condition.end(1):]))
        terms = inner.rsplit(" && ", 1)
        if len(terms) == 2:
            found.append(("drop enable term",
                          code[:condition.start(1)] + terms[0] + code[condition.end(1):]))
    once("==", "!=", "== to !=", r"(?<![=!<>])==(?!=)")
    once("!=", "==", "!= to ==", r"!=(?!=)")
    once("&&", "||", "&& to ||", r"&&")
    once("||", "&&", "|| to &&", r"\|\|")
    once(" + ", " - ", "+ to -", r" \+ (?![^\[]*\])")
    once(" - ", " + ", "- to +", r" - (?![^\[]*\])")
    once(" < ", " <= ", "< to <=", r" < ")
    once(" > ", " >= ", "> to >=", r" > ")
    once(" >= ", " > ", ">= to >", r"(?<![<])(?<=\)|\w) >= ")
    once("1'b1", "1'b0", "constant 1 to 0", r"1'b1")
    once("1'b0", "1'b1", "constant 0 to 1", r"1'b0")
    once("[0]", "[1]", "bit index 0 to 1", r"\[0\]")
    once("[1]", "[0]", "bit index 1 to 0", r"\[1\]")
    once("!", "", "drop negation", r"!(?![=(])")
    once(" & ", " | ", "& to |", r" & ")
    once(" | ", " & ", "| to &", r" \| ")
    constant = re.search(r"(\w+'\()(\d+)(\))|(\d+'d)(\d+)", code)
    if constant:
        if constant.group(2):
            new = f"{constant.group(1)}{int(constant.group(2)) + 1}{constant.group(3)}"
        else:
            new = f"{constant.group(4)}{int(constant.group(5)) + 1}"
        found.append(("constant off by one", code[:constant.start()] + new + code[constant.end():]))
    stuck = re.match(r"^(\s*assign (\w+) = )(.+);$", code)
    if stuck and one_bit is not None and stuck.group(2) in one_bit:
        found.append(("stuck at 0", stuck.group(1) + "1'b0;"))
        found.append(("stuck at 1", stuck.group(1) + "1'b1;"))
    return found


def classify(text):
    """Control: conditions, handshakes, counters and enables. Datapath: everything else."""
    if text.startswith(("if", "end else if")):
        return "control"
    body = text.replace("assign ", "").rstrip(";")
    target, value = re.split(r" <= | = ", body, maxsplit=1)
    arithmetic = re.search(r" [+*-] |\{|<<|>>|\bcell_\w+\(", value)
    if re.search(r"&&|\|\||!|==|<|>", value) and not arithmetic:
        return "control"
    if CONTROL_SUFFIX.search(target):
        return "control"
    if re.fullmatch(r"[\w\[\]\.]+ [+-] (\w+'\(1\)|(\w+'\()?1'b1\)?)", value.strip()):
        return "control"
    if CONTROL_WORDS.search(target) and not DATA_WORDS.search(target):
        return "control"
    return "datapath"


def candidates():
    control = []
    datapath = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in EXCLUDED:
            continue
        pragma_off = False
        reset_indent = None
        one_bit = one_bit_names(path.read_text())
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            code = strip_comment(line)
            text = code.strip()
            indent = len(code) - len(code.lstrip())
            if "lint_off" in line:
                pragma_off = True
            if "lint_on" in line:
                pragma_off = False
            # a reset branch only loads constants, so it is left out
            if re.match(r"if \(!rst\w*\) begin$", text):
                reset_indent = indent
                continue
            if reset_indent is not None:
                if indent == reset_indent and text.startswith("end"):
                    reset_indent = None
                continue
            if not text or pragma_off or text.startswith(SKIP_START):
                continue
            if not (text.startswith(("assign ", "if (", "end else if (")) or " <= " in text
                    or re.match(r"^[\w\.\[\]]+ = ", text)):
                continue
            if not text.endswith((";", "begin")):
                continue
            if not operators(code, one_bit):
                continue
            kind = classify(text)
            entry = f"{path.relative_to(ROOT)}:{number}"
            (control if kind == "control" else datapath).append(entry)
    return control, datapath


def seeded_stream(seed, size):
    data = bytearray()
    counter = 0
    while len(data) < size:
        data += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(data)


def shuffled(entries, seed, count):
    with tempfile.NamedTemporaryFile() as source:
        source.write(seeded_stream(seed, 1 << 20))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}", "-n", str(count)],
                                input="\n".join(entries) + "\n", capture_output=True, text=True,
                                check=True)
    return result.stdout.split()


def existing_rows():
    if not TABLE.exists():
        return []
    return [line for line in TABLE.read_text().splitlines()
            if line.startswith("| M")]


def escape(text):
    return "`" + text.strip().replace("|", "\\|") + "`"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="hrl-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    args = parser.parse_args()

    rows = existing_rows()
    taken = {row.split("|")[2].strip() for row in rows}
    control, datapath = candidates()
    control = [entry for entry in control if entry not in taken]
    datapath = [entry for entry in datapath if entry not in taken]

    new_rows = []
    next_id = max((int(row.split("|")[1].strip()[1:]) for row in rows), default=0) + 1
    for kind, pool, count in (("control", control, args.control),
                              ("datapath", datapath, args.datapath)):
        for entry in shuffled(pool, f"{args.seed}:{kind}", count):
            file_name, number = entry.rsplit(":", 1)
            source = (ROOT / file_name).read_text()
            code = strip_comment(source.splitlines()[int(number) - 1])
            options = operators(code, one_bit_names(source))
            pick = int(hashlib.sha256(f"{args.seed}:{entry}".encode()).hexdigest(), 16)
            name, new_code = options[pick % len(options)]
            new_rows.append(f"| M{next_id:02d} | {entry} | {escape(code)} | {escape(new_code)} "
                            f"| {kind} | TBD |")
            next_id += 1

    text = TABLE.read_text() if TABLE.exists() else HEADER
    TABLE.write_text(text + "\n".join(new_rows) + "\n")
    print(f"{len(new_rows)} rows added, {len(control)} control and {len(datapath)} datapath "
          "lines were eligible")


if __name__ == "__main__":
    main()
