#!/usr/bin/env python3
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PATH_OPTIONS = ("-v", "-y", "-I")
VALUE_OPTIONS = ("-D", "-G", "-U")


def expand(name, seen, out):
    path = (ROOT / name).resolve()
    if path in seen:
        return
    seen.add(path)
    if path.suffix != ".f":
        out.append(str(path))
        return
    if not path.is_file():
        sys.exit(f"flist: no file list {name}")
    words = []
    for line in path.read_text().splitlines():
        words += line.split("//")[0].split()
    expand_words(words, seen, out)


def expand_words(words, seen, out):
    pending = None
    for word in words:
        if pending == "-f":
            expand(word, seen, out)
        elif pending in VALUE_OPTIONS:
            out.append(f"{pending} {word}")
        elif pending:
            out.append(f"{pending} {ROOT / word}")
        elif word in ("-f",) + PATH_OPTIONS + VALUE_OPTIONS:
            pending = word
            continue
        elif word.startswith("+incdir+"):
            out.append("+incdir+" + "+".join(str(ROOT / d) for d in word[8:].split("+") if d))
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            expand(word, seen, out)
        pending = None


# Lists name files relative to the repository root and nest with -f. The
# flat list names absolute paths, so a simulator can run in any folder, and a
# file named by two lists is kept once.
def main():
    out = []
    expand_words(sys.argv[1:], set(), out)
    for word in out:
        if not word.startswith(("-", "+")) and not Path(word).exists():
            sys.exit(f"flist: no file {word}")
    print("\n".join(out))


if __name__ == "__main__":
    main()
