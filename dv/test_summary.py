#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path


# Known failing tests are the entries "- ``name``: reason" of the section
# "Failing tests" in the known-issues list.
def read_known(path):
    known = {}
    lines = path.read_text().splitlines()
    inside = False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and set(lines[number + 1]) <= set("-=~^") and lines[number + 1]
        if underline:
            inside = line.strip() == "Failing tests"
            continue
        match = re.match(r"- ``([\w-]+)``: (.*)", line)
        if inside and match:
            known[match.group(1)] = match.group(2)
    return known


# A test passes when every simulator passed it. A failing known issue is
# reported on its own line and does not count as failed.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--sims", required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known = read_known(args.known)
    passed = failed = 0
    known_failing = []
    known_passing = []
    for test in args.tests:
        results = []
        for sim in args.sims.split():
            status = args.build / test / sim / "status"
            text = status.read_text().strip() if status.is_file() else "FAIL no result"
            results.append((sim, text or "FAIL no result"))
        ok = all(text == "PASS" for _, text in results)
        detail = ", ".join(f"{sim} {text.lower()}" for sim, text in results)
        passed += ok
        if test in known:
            verdict = "PASS" if ok else "KNOWN"
            (known_passing if ok else known_failing).append(test)
        else:
            verdict = "PASS" if ok else "FAIL"
            failed += not ok
        print(f"{verdict:5} {test:32} {detail}")

    if known_failing or known_passing:
        line = f"known issues: {len(known_failing)} still failing"
        if known_passing:
            line += f", {len(known_passing)} now passing ({' '.join(known_passing)})"
        print(line)
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or not args.tests else 0)


if __name__ == "__main__":
    main()
