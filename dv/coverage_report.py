#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0  # percent, of lines and of branches, per unit and in total
EXCLUSION = re.compile(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))? (line|branch|if|else|cond_then|cond_else) (\S.*)$")
BRANCH_SIDES = ("if", "else", "cond_then", "cond_else")


# A point of a Verilator coverage file is a quoted key of \x01name\x02value fields and a count.
def read_points(path):
    points = []
    for number, text in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            sys.exit(f"FAIL unparsed line {number} of {path}")
        fields = dict(re.findall(r"\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
        points.append((fields, int(match.group(2))))
    return points


def line_span(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = EXCLUSION.match(text)
        if not match:
            sys.exit(f"FAIL {path}:{number} is not 'file:line[-line] kind reason'")
        file, first, last, kind, _ = match.groups()
        exclusions.append([file, int(first), int(last or first), kind, number, 0])
    return exclusions


# A branch exclusion names one side, or both with the word branch.
def excluded(exclusions, file, line, kind):
    for entry in exclusions:
        if entry[0] != file or not entry[1] <= line <= entry[2]:
            continue
        if entry[3] == kind or (entry[3] == "branch" and kind in BRANCH_SIDES):
            entry[5] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--exclude", type=Path, required=True)
    parser.add_argument("--points", default="", help="cover points that must be hit")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    root = Path.cwd().resolve()
    out = args.build / "coverage"
    out.mkdir(parents=True, exist_ok=True)

    # every test of the list must have left its file
    files = [args.build / "test" / test / "verilator" / "coverage.dat" for test in args.tests]
    missing = [str(file) for file in files if not file.is_file()]
    if missing:
        print("FAIL missing coverage files:\n  " + "\n  ".join(missing))
        return 1
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print("FAIL verilator_coverage:\n" + result.stdout + result.stderr)
        return 1

    # lines and branches of rtl/, merged over instances and builds, and cover points anywhere
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    exclusions = read_exclusions(args.exclude)
    for fields, count in read_points(merged):
        path = Path(fields["f"]).resolve()
        kind = fields.get("t")
        if kind == "user":
            covers[fields.get("o", "")] += count
            continue
        if root / "rtl" not in path.parents:
            continue
        file = str(path.relative_to(root))
        if kind == "line":
            for line in line_span(fields):
                if not excluded(exclusions, file, line, "line"):
                    lines[file, line] += count
        elif kind == "branch":
            line = int(fields["l"])
            if not excluded(exclusions, file, line, fields.get("o", "")):
                branches[file, line, fields.get("o", "")] += count
        else:
            print(f"FAIL unknown point type {kind} in {file}")
            return 1

    # missed points and annotated sources, for reading the gaps
    with open(out / "missed.txt", "w") as missed:
        for file, line in sorted(key for key, count in lines.items() if not count):
            missed.write(f"{file}:{line} line\n")
        for file, line, side in sorted(key for key, count in branches.items() if not count):
            missed.write(f"{file}:{line} {side}\n")
    annotated = out / "annotated"
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), str(merged)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print("FAIL verilator_coverage --annotate:\n" + result.stdout + result.stderr)
        return 1

    status = 0
    for file, first, _, kind, number, used in exclusions:
        if not used:
            print(f"FAIL exclusion on line {number} matches no {kind} point ({file}:{first})")
            status = 1

    # per unit, a unit being a folder of rtl/
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (file, *_), count in lines.items():
        units[file.split("/")[1]][0] += count > 0
        units[file.split("/")[1]][1] += 1
    for (file, *_), count in branches.items():
        units[file.split("/")[1]][2] += count > 0
        units[file.split("/")[1]][3] += 1
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]
    print(f"{'unit':12} {'lines':>18} {'branches':>18}")
    for name, (line_hit, line_all, branch_hit, branch_all) in sorted(units.items()) + [("total", total)]:
        line_share = percent(line_hit, line_all)
        branch_share = percent(branch_hit, branch_all)
        low = line_share < LIMIT or branch_share < LIMIT
        status |= low
        print(f"{name:12} {line_hit:6}/{line_all:<5} {line_share:5.1f}% "
              f"{branch_hit:6}/{branch_all:<5} {branch_share:5.1f}%{'  below 90%' if low else ''}")

    # cover points, the required ones first
    required = args.points.split()
    for name in required + sorted(set(covers) - set(required)):
        state = "hit" if covers.get(name, 0) else "missed" if name in covers else "missed, in no file"
        if name in required:
            status |= state != "hit"
        print(f"cover {name:32} {covers.get(name, 0):8} {state}{'' if name in required else '  (not required)'}")
    if not total[1]:
        print("FAIL no RTL lines in the coverage files")
        status = 1
    print("coverage passed" if status == 0 else "coverage failed")
    return status


if __name__ == "__main__":
    sys.exit(main())
