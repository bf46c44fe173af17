#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COPIED = ["Makefile", "rtl", "dv", "doc", "formal", "tools", "syn"]


def read_rows(table):
    return [line.split("\t") for line in table.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]


MAX_WAIVED = 2


def read_accepted(path):
    accepted = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split("\t")
            if len(words) == 3 and words[0].startswith("m") and words[1] in ("proved", "waived"):
                accepted[words[0]] = (words[1], words[2])
    return accepted


def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        units += words[:1]
    return units


# JOB SLOTS
# Under make -j the runner holds one job slot, and every further row that runs at once takes a
# token from make's jobserver, so the rows share the cores with the tests. Without a jobserver,
# --jobs rows run at once.
class Slots:
    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.fd = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR)
            except OSError:
                self.fd = None

    def acquire(self):
        with self.lock:
            if self.own_free or self.fd is None:
                self.own_free = False
                return None
        return os.read(self.fd, 1)

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fd, token)


def run_in_slot(slots, *args):
    token = slots.acquire()
    try:
        return run_mutant(*args)
    finally:
        slots.release(token)


# The mutant is applied to a fresh copy of the tree, and its test runs there in
# the simulator alone. A build error or a time-out is reported, never counted
# as a kill; the testbench's own cycle watchdog is a kill.
def run_mutant(root, build, row, timeout):
    ident, unit, path, number, old, new, test = row
    copy = build / ident
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("build"))
        elif source.is_file():
            shutil.copy2(source, copy / name)

    target = copy / path
    lines = target.read_text().split("\n") if target.is_file() else []
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != old:
        return ident, "line gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    target.write_text("\n".join(lines))

    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    subprocess.run(["make", "-C", str(copy), f"sim-{test}", f"TEST_TIMEOUT={timeout}"],
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, env=environment)
    statuses = [status for status in (copy / "build" / "test" / test).glob("*/status")]
    if len(statuses) != 1:
        return ident, "not run", "no status"
    status = statuses[0].read_text().strip()
    if status == "PASS":
        return ident, "survived", ""
    if status == "FAIL build":
        return ident, "no build", ""
    if status == "FAIL timeout":
        return ident, "timeout", ""
    if status in ("FAIL watchdog", "FAIL checks", "FAIL no result line") or status.startswith("FAIL exit"):
        return ident, "killed", status[5:]
    return ident, "not run", status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[2])
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--units", type=Path, default=Path("dv/mutants/units.txt"))
    parser.add_argument("--build", type=Path, default=Path("build/mutants"))
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--accepted", type=Path, default=Path("dv/mutants/equivalent.tsv"))
    args = parser.parse_args()

    root = args.root.resolve()
    units = read_units(root / args.units)
    table = root / args.table
    rows = [row for row in read_rows(table) if row[1] in units] if table.is_file() else []
    if not rows:
        print(f"no mutant rows for the units in {args.units} ({' '.join(units) or 'none listed'})")
        print("0 killed, 0 survived")
        return

    slots = Slots()
    workers = min(len(rows), os.cpu_count() or 1) if slots.fd is not None else args.jobs
    with ThreadPoolExecutor(max_workers=workers) as pool:
        build = root / args.build
        results = list(pool.map(lambda row: run_in_slot(slots, root, build, row, args.timeout), rows))
    # A survivor passes only when it is proved equivalent, or is one of at most
    # MAX_WAIVED rows waived with a written reason.
    accepted = read_accepted(root / args.accepted)
    waived_total = sum(1 for kind, _ in accepted.values() if kind == "waived")
    counts = {}
    for (ident, verdict, detail), row in zip(results, rows):
        if verdict == "survived" and ident in accepted:
            kind, evidence = accepted[ident]
            verdict = "equivalent" if kind == "proved" else "waived"
            detail = evidence
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{ident} {verdict:10} {row[2]}:{row[3]} {row[6]} {detail}".rstrip())
    others = [f"{count} {verdict}" for verdict, count in sorted(counts.items())
              if verdict not in ("killed", "survived")]
    print(", ".join([f"{counts.get('killed', 0)} killed", f"{counts.get('survived', 0)} survived"] + others))
    if waived_total > MAX_WAIVED:
        print(f"{waived_total} rows waived, more than {MAX_WAIVED}")
    good = sum(counts.get(verdict, 0) for verdict in ("killed", "equivalent", "waived"))
    sys.exit(0 if good == len(rows) and waived_total <= MAX_WAIVED else 1)


if __name__ == "__main__":
    main()
