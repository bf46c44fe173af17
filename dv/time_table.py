#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path


# A .time file holds "wall user system" in seconds, as bash's time keyword
# writes it with TIMEFORMAT="%R %U %S".
def read_time(path):
    words = path.read_text().split()
    if len(words) != 3:
        return None
    try:
        wall, user, system = (float(word) for word in words)
    except ValueError:
        return None
    return wall, user + system


# Step names follow the folders of the Makefile and of the mutant runner.
def step_name(build, path):
    parts = path.relative_to(build).parts
    kind = path.stem
    if parts[0] == "mutants" and len(parts) > 2:
        return "mutant " + parts[1] + " " + step_name(build / "mutants" / parts[1] / "build", path)
    if parts[0] == "test" and len(parts) == 3:
        return f"{parts[1]} generator"
    if parts[0] == "test" and len(parts) == 4:
        return f"{parts[1]} {parts[2]} {kind}"
    if parts[0] == "vbuild":
        return f"{parts[1]} verilator build"
    return " ".join(parts[:-1] + (kind,))


# Groups of the summary: lint, elab, mutants, and the builds, generators and runs of the
# top-level tests (named top_*) apart from those of the unit tests.
def group_name(name):
    words = name.split()
    if words[0] in ("lint", "elab", "mutant"):
        return {"lint": "lint", "elab": "elab", "mutant": "mutants"}[words[0]]
    level = "top-level" if words[0].startswith("top_") else "unit"
    if words[-2:] == ["verilator", "build"]:
        return f"{level} Verilator builds"
    if words[-1] == "generator":
        return f"{level} generators"
    if len(words) == 3:
        return f"{level} runs in {words[1]}"
    return "other"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path)
    parser.add_argument("--limit", type=float, required=True, help="seconds, TEST_TIMEOUT")
    parser.add_argument("--limits", default="", help="name=seconds of the tests with their own")
    args = parser.parse_args()
    limits = dict((name, float(value)) for name, value in (word.split("=") for word in args.limits.split()))

    rows = []
    unreadable = []
    for path in sorted(args.build.rglob("*.time")):
        if "obj" in path.relative_to(args.build).parts:
            continue
        figures = read_time(path)
        if figures is None:
            unreadable.append(path)
            continue
        rows.append((figures[1], figures[0], step_name(args.build, path)))

    rows.sort(reverse=True)
    print(f"{'wall s':>9} {'CPU s':>9}  step")
    for cpu, wall, name in rows:
        print(f"{wall:9.1f} {cpu:9.1f}  {name}")
    for path in unreadable:
        print(f"{'?':>9} {'?':>9}  {path} cannot be read")
    groups = {}
    for cpu, wall, name in rows:
        group = groups.setdefault(group_name(name), [0.0, 0.0, 0])
        group[0] += wall
        group[1] += cpu
        group[2] += 1
    print()
    print(f"{'wall s':>9} {'CPU s':>9} {'steps':>6}  group")
    for name, (wall, cpu, count) in sorted(groups.items(), key=lambda item: -item[1][1]):
        print(f"{wall:9.1f} {cpu:9.1f} {count:6d}  {name}")
    print()
    total_wall = sum(row[1] for row in rows)
    total_cpu = sum(row[0] for row in rows)
    print(f"{len(rows)} steps: {total_wall / 60:.1f} min of wall and {total_cpu / 60:.1f} min of CPU "
          f"(user and system) in all")
    # A run counts against its test's own limit, every other step against TEST_TIMEOUT.
    over = [f"{name} ({wall:.0f} of {limit:.0f} s)" for cpu, wall, name in rows
            for limit in [limits.get(name.split()[0], args.limit) if name.endswith(" run") else args.limit]
            if wall > limit / 2]
    print(f"{len(over)} steps over half their time limit" + (f": {', '.join(over)}" if over else ""))
    sys.exit(1 if unreadable or not rows else 0)


if __name__ == "__main__":
    main()
