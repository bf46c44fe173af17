#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

# Every line of a synthesis log must have one of these forms. Notes pass,
# warnings pass only with a code listed here, and anything else fails.
LINE_FORMS = [
    re.compile(r"^generated-by: gatesyn \S+"),
    re.compile(r"^Note: \[[A-Z]+-\d+\]"),
    re.compile(r"^(Warning|ERROR): \[[A-Z]+-\d+(/\S+)?\]"),
]
WARNINGS_ALLOWED = {
    "GUESS-109": "synthesis drops assertions, which only simulation and formal runs read",
}


def main():
    folder = Path(sys.argv[1])
    failures = []
    log = (folder / "run.log").read_text() if (folder / "run.log").is_file() else None
    if log is None:
        failures.append("no log")
        log = ""
    for line in log.splitlines():
        if not any(form.match(line) for form in LINE_FORMS):
            failures.append(f"unparsed line: {line}")
        elif line.startswith("ERROR"):
            failures.append(line)
        elif line.startswith("Warning"):
            code = re.match(r"^Warning: \[([A-Z]+-\d+)", line).group(1)
            if code not in WARNINGS_ALLOWED:
                failures.append(line)

    record_path = folder / "record.json"
    rc_path = folder / "rc"
    if not record_path.is_file() or not rc_path.is_file():
        failures.append("no run record or exit status")
    else:
        record = json.loads(record_path.read_text())
        rc = int(rc_path.read_text())
        if record.get("exit_code") != rc:
            failures.append(f"run record says exit {record.get('exit_code')}, the run gave {rc}")
        if rc != 0 or record.get("end") != "pass":
            failures.append(f"run ended {record.get('end')} with exit {rc}")

    for failure in failures:
        print(f"  {failure}")
    print(f"{folder.name}: {'FAIL' if failures else 'PASS'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
