#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import tempfile
from pathlib import Path

HEADER = [
    "# Deliberate test bugs (mutants). Each row is one planted RTL fault that the named",
    "# test must catch. Rows are applied to a copy of the RTL tree, never to the product.",
    "# Lines are drawn by dv/mutants/draw.py and rows are only ever added.",
    "id\tunit\tfile\tline\told\tnew\ttest",
]

# OPERATORS
# Each is tried in this fixed order, starting at a place that turns with the
# row number, and the first that fits the line is its fault.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    ("<", "<="),
    (">=", ">"),
    (">", ">="),
    ("+", "-"),
    ("-", "+"),
    ("&&", "||"),
    ("||", "&&"),
    ("&", "|"),
    ("|", "&"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("if", "invert"),
    ("term", "drop"),
]
LONE = {
    "<": r"(?<![<=])<(?![<=])",
    ">": r"(?<![-=>])>(?![>=])",
    "+": r"(?<![+])\+(?![+:])",
    "-": r"(?<![-])-(?![-:>])",
    "&": r"(?<![&])&(?![&])",
    "|": r"(?<![|])\|(?![|=])",
}
SKIP = re.compile(
    r"^\s*($|//|`|module\b|endmodule|import\b|localparam\b|parameter\b|input\b|output\b|"
    r"logic\b|wire\b|typedef\b|function\b|endfunction|genvar\b|for \(genvar|end\b(?!\s*else\s+if)|"
    r"begin\b|\))|\b(assert|assume|cover|property|\$past|\$stable|\$isunknown|\$display)\b"
)
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+property\b|\|->|\|=>")
CONTROL = re.compile(
    r"\b(if|case)\s*\(|\?|\b\w*(valid|ready|en|state|push|pop|fire|grant|req|full|empty|busy|done)\w*\s*(<=|=)"
)
NBA_OR_ASSIGN = re.compile(r"^(\s*(assign\s+)?[\w.\[\]:'+-]+\s*(<=|=)(?!=))")


def expression_start(code):
    match = NBA_OR_ASSIGN.match(code)
    return match.end() if match else 0


def outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def mutate(code, operator):
    old, new = operator
    start = expression_start(code)
    if old == "if":
        match = re.search(r"\bif \((.*)\)(\s*begin)?\s*$", code)
        if not match:
            return None
        return code[: match.start(1)] + f"!({match.group(1)})" + code[match.end(1) :]
    if old == "term":
        match = re.search(r"\s*(&&|\|\|)\s*!?[\w.\[\]']+(?=\s*[);])", code[start:])
        if not match:
            return None
        return code[: start + match.start()] + code[start + match.end() :]
    pattern = LONE.get(old, re.escape(old))
    for match in re.finditer(pattern, code[start:]):
        position = start + match.start()
        if outside_brackets(code, position):
            return code[:position] + new + code[position + len(old) :]
    return None


# A file may be given as path:first-last, so a draw can keep to one block of a file. A file
# given without a range is read whole, as in the draws made before ranges existed.
def split_range(name):
    match = re.fullmatch(r"(.+):(\d+)-(\d+)", name)
    if not match:
        return name, 1, None
    return match.group(1), int(match.group(2)), int(match.group(3))


def candidates(root, files, taken):
    control, data = [], []
    for name in files:
        path, first, last = split_range(name)
        in_sim_only = False
        in_assertion = False
        for number, line in enumerate((root / path).read_text().splitlines(), 1):
            code = line.split("//")[0].rstrip()
            if re.match(r"\s*`ifndef (SYNTHESIS|FORMAL)\b", line):
                in_sim_only = True
            elif re.match(r"\s*`endif", line):
                in_sim_only = False
            if ASSERTION.search(code):
                in_assertion = True
            skip = in_sim_only or in_assertion or SKIP.search(code) or (str(path), number) in taken
            if in_assertion and code.endswith(";"):
                in_assertion = False
            if skip or number < first or (last is not None and number > last):
                continue
            if any(mutate(code, operator) for operator in OPERATORS):
                (control if CONTROL.search(code) else data).append(f"{path}:{number}")
    return control, data


def shuffled(items, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True,
    )
    return [item for item in result.stdout.splitlines() if item]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[2])
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--files", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    args = parser.parse_args()

    root = args.root.resolve()
    table = root / args.table
    rows = []
    if table.is_file():
        rows = [line.split("\t") for line in table.read_text().splitlines()
                if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], int(row[3])) for row in rows}
    files = args.files or sorted(
        str(path.relative_to(root)) for path in (root / "rtl" / args.unit).glob("*.sv"))
    control, data = candidates(root, files, taken)

    # The random source is a fixed byte stream, so a draw can be repeated.
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(args.seed).randbytes(1 << 20))
        source.flush()
        control = shuffled(control, source.name) if control else []
        data = shuffled(data, source.name) if data else []

    half = min(len(control), (args.count + 1) // 2)
    picked = control[:half] + data[: args.count - half]
    picked += control[half : half + args.count - len(picked)]

    next_id = max([int(row[0][1:]) for row in rows], default=0) + 1
    new_rows = []
    for place in picked:
        path, number = place.rsplit(":", 1)
        old = (root / path).read_text().splitlines()[int(number) - 1]
        code = old.split("//")[0].rstrip()
        for turn in range(len(OPERATORS)):
            operator = OPERATORS[(next_id + turn) % len(OPERATORS)]
            changed = mutate(code, operator)
            if changed:
                break
        new_rows.append([f"m{next_id:03d}", args.unit, path, number, code.strip(), changed.strip(), args.test])
        next_id += 1

    if not table.is_file():
        table.write_text("\n".join(HEADER) + "\n")
    with table.open("a") as out:
        for row in new_rows:
            out.write("\t".join(row) + "\n")
            print("\t".join(row))


if __name__ == "__main__":
    main()
