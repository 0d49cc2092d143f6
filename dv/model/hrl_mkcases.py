"""Write the stimulus and expected output of named top-level test cases."""

import argparse
import importlib
import sys
from pathlib import Path

MODEL_DIR = Path(__file__).resolve().parent
CASES_DIR = MODEL_DIR.parent / "tests" / "cases"

sys.path.insert(0, str(MODEL_DIR))
sys.path.insert(0, str(CASES_DIR))

import hrl_model  # noqa: E402


def load_cases():
    """The case registry, once every case module has added its cases to it."""
    registry = importlib.import_module("hrl_cases")
    for path in sorted(CASES_DIR.glob("hrl_cases*.py")):
        importlib.import_module(path.stem)
    return registry


def write_case(name, function, build, out_dir):
    stim = function(build)
    model = hrl_model.Model(build).run(stim.items)
    folder = out_dir / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "stim.txt").write_text(hrl_model.format_stimulus(stim.items))
    (folder / "expected.txt").write_text(hrl_model.format_expected(model.epochs, build))
    (folder / "frames.txt").write_text(hrl_model.format_frames(model.frames, build))
    return sum(len(beats) for beats in model.epochs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=("F", "S"), required=True)
    parser.add_argument("--out", type=Path, default=None)
    parser.add_argument("--list", action="store_true",
                        help="print the case names and stop")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    cases = load_cases()
    available = [name for name in cases.CASES
                 if cases.BUILD_ONLY.get(name, args.build) == args.build]
    if args.list:
        for name in available:
            suffix = " long" if name in cases.LONG_CASES else ""
            print(f"{name}{suffix}")
        return 0

    if args.out is None:
        parser.error("--out is required unless --list is given")
    names = args.names or available
    unknown = [name for name in names if name not in cases.CASES]
    if unknown:
        parser.error(f"unknown case: {' '.join(unknown)}")
    skipped = [name for name in names if name not in available]
    for name in skipped:
        print(f"{name}: not a build {args.build} case, skipped")
    names = [name for name in names if name in available]

    for name in names:
        beats = write_case(name, cases.CASES[name], args.build, args.out)
        print(f"{name}: {beats} expected beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
