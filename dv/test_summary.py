#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

ENTRY = re.compile(r"- ``([\w-]+)`` \((``[^`]+``(?:, ``[^`]+``)*)\): (.*)")
CHECK_LINE = re.compile(r"ERROR \S+:\d+ at [^:]*: (.*)")
RESULT_LINE = re.compile(r"YF_TB FAIL errors=(\d+) checks=(\d+)")
FINISH_LINE = re.compile(r"yf_tb_pkg\.svh:\d+")


# Known failing tests are the entries of the section "Failing tests" in the known-issues list,
# each "- ``name`` (``text``, ``text``): reason", where every text names a check that the test
# fails. A bullet of that section in another form is an error.
def read_known(path):
    known = {}
    errors = []
    lines = path.read_text().splitlines()
    inside = False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and set(lines[number + 1]) <= set("-=~^") and lines[number + 1]
        if underline:
            inside = line.strip() == "Failing tests"
            continue
        if not inside or not line.startswith("- "):
            continue
        match = ENTRY.match(line)
        if match:
            known[match.group(1)] = re.findall(r"``([^`]+)``", match.group(2))
        else:
            errors.append(f"{path}:{number + 1}: entry not in the form - ``name`` (``check``): reason")
    return known, errors


# A run that failed on its checks is excused only when the log holds its result line, every failed
# check is printed and names a listed check, and nothing else in the log reports an error. The
# lines that mention yf_tb_pkg.svh are the end of the failed run in yf_tb_pkg::finish.
def excused(log, checks):
    if not log.is_file():
        return "no run log"
    lines = log.read_text(errors="replace").splitlines()
    results = [RESULT_LINE.match(line) for line in lines if line.startswith("YF_TB ")]
    if len(results) != 1 or not results[0]:
        return "no single YF_TB FAIL line"
    failed = []
    for line in lines:
        match = CHECK_LINE.match(line)
        if match:
            failed.append(match.group(1))
        elif re.search(r"error|fatal", line, re.IGNORECASE) and not RESULT_LINE.match(line) \
                and not FINISH_LINE.search(line):
            return f"error outside the checks: {line.strip()[:80]}"
    if len(failed) != int(results[0].group(1)):
        return f"{results[0].group(1)} failed checks, {len(failed)} printed"
    for message in failed:
        if not any(check in message for check in checks):
            return f"unlisted check: {message[:80]}"
    return None


# A test passes when every simulator passed it. A listed test whose runs failed only on its listed
# checks is known and counts in neither figure of the closing line. Any other failure fails.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--sims", required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()

    known, entry_errors = read_known(args.known)
    for error in entry_errors:
        print(error)
    passed = failed = 0
    known_failing = []
    known_passing = []
    for test in args.tests:
        results = []
        for sim in args.sims.split():
            status = args.build / test / sim / "status"
            text = status.read_text().strip() if status.is_file() else ""
            text = text or "FAIL no result"
            if text == "FAIL checks" and test in known:
                reason = excused(args.build / test / sim / "run.log", known[test])
                text = "KNOWN checks" if reason is None else f"FAIL checks, {reason}"
            results.append((sim, text))
        detail = ", ".join(f"{sim} {text.lower()}" for sim, text in results)
        if all(text == "PASS" for _, text in results):
            verdict = "PASS"
            passed += 1
            if test in known:
                known_passing.append(test)
        elif all(text in ("PASS", "KNOWN checks") for _, text in results):
            verdict = "KNOWN"
            known_failing.append(test)
        else:
            verdict = "FAIL"
            failed += 1
        print(f"{verdict:5} {test:32} {detail}")

    if known_failing:
        print(f"{len(known_failing)} known failing on listed checks, counted in neither figure: "
              f"{' '.join(known_failing)}")
    if known_passing:
        print(f"{len(known_passing)} listed as failing but passed, so their entries can go: "
              f"{' '.join(known_passing)}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed or entry_errors or not args.tests else 0)


if __name__ == "__main__":
    main()
