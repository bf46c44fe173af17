#!/usr/bin/env python3
import argparse
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
STRIP = ROOT / "formal" / "strip_sva.py"


def read_row(table, ident):
    for line in table.read_text().splitlines():
        words = line.split("\t")
        if words[0] == ident:
            return words
    sys.exit(f"{ident}: no row in {table}")


def expand(list_file):
    files = []
    for line in list_file.read_text().splitlines():
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0] == "-f":
            files += expand(ROOT / words[1])
        else:
            files.append(ROOT / words[0])
    return files


def mutate(text, number, old, new):
    lines = text.split("\n")
    index = number - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != old:
        sys.exit(f"line {number} does not hold '{old}'")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    return "\n".join(lines)


# Both sides are read from copies without concurrent assertions, and the gate
# copy of the mutated file is changed before the assertions are taken out, so
# the table's line number still points at the right line.
def prepare(out, row, sources):
    ident, unit, path, number, old, new = row[:6]
    for side in ("gold", "gate"):
        folder = out / side
        folder.mkdir(parents=True)
        inputs = []
        for source in sources:
            if source.relative_to(ROOT).as_posix() == path and side == "gate":
                changed = out / "mutated" / source.name
                changed.parent.mkdir(parents=True)
                changed.write_text(mutate(source.read_text(), int(number), old, new))
                inputs.append(changed)
            else:
                inputs.append(source)
        subprocess.run([sys.executable, str(STRIP), str(folder)] + [str(name) for name in inputs], check=True)
        for name in inputs:
            if "assert property" in (folder / name.name).read_text():
                sys.exit(f"{side}/{name.name}: assertions left after stripping")
        (folder / "files.f").write_text("".join(f"{name.name}\n" for name in inputs))

    changed = Path(path).name
    if (out / "gold" / changed).read_text() == (out / "gate" / changed).read_text():
        sys.exit(f"{ident}: the gate copy of {changed} is unchanged")


# The job passes only with eqy's PASS, exit code 0 and every partition proved.
def judge(work, log, returncode):
    marks = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if (work / name).exists()]
    if marks != ["PASS"]:
        return marks[0] if marks else "ERROR"
    if returncode != 0:
        return "ERROR"
    listing = work / "partition.list"
    partitions = len(listing.read_text().splitlines()) if listing.is_file() else 0
    proved = log.read_text().count("Proved equivalence of partition")
    if partitions == 0 or proved != partitions:
        return "UNKNOWN"
    return "PASS"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--out", required=True)
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--eqy", default="eqy")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    row = read_row(Path(args.table), args.ident)
    unit, path = row[1], row[2]
    out = Path(args.out).resolve() / args.ident
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)

    sources = expand(ROOT / "rtl" / unit / f"{unit}.f")
    if ROOT / path not in sources:
        sys.exit(f"{args.ident}: {path} is not in rtl/{unit}/{unit}.f")
    prepare(out, row, sources)

    # PROOF
    script = ROOT / "formal" / "equiv" / f"{args.ident}.eqy"
    shutil.copy(script, out / script.name)
    # A proof that runs out of time is stopped with its whole process group.
    with open(out / "eqy.log", "w") as log:
        job = subprocess.Popen([args.eqy, "-f", script.name], cwd=out, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
        try:
            returncode = job.wait(timeout=args.timeout)
            status = judge(out / args.ident, out / "eqy.log", returncode)
        except subprocess.TimeoutExpired:
            os.killpg(job.pid, signal.SIGTERM)
            job.wait()
            status = "TIMEOUT"
    (out / "status").write_text(f"{status}\n")
    print(f"{args.ident}: {status}")
    sys.exit(0 if status == "PASS" else 1)


if __name__ == "__main__":
    main()
