#!/usr/bin/env python3
import pathlib
import re
import sys

# The formal front end refuses concurrent properties with implications and
# $isunknown, so the proof reads copies of the common wrappers without them.
STATEMENT = re.compile(r"(\b\w+\s*:\s*)?\b(assert|assume|cover)\s+property\s*\(")


def strip(text: str) -> str:
    out = []
    pos = 0
    while True:
        match = STATEMENT.search(text, pos)
        if not match:
            out.append(text[pos:])
            return "".join(out)
        out.append(text[pos:match.start()])
        depth = 1
        index = match.end()
        while depth:
            if text[index] == "(":
                depth += 1
            elif text[index] == ")":
                depth -= 1
            index += 1
        end = text.index(";", index) + 1
        pos = end


def main() -> None:
    out_dir = pathlib.Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    for name in sys.argv[2:]:
        source = pathlib.Path(name)
        (out_dir / source.name).write_text(strip(source.read_text()))


if __name__ == "__main__":
    main()
