import re
import sys

lines = sys.stdin.read().split("\n")
out = []
index = 0
while index < len(lines):
    line = lines[index]
    label = re.match(r"\s*\w+\s*:\s*$", line)
    starts = re.match(r"\s*(assert|cover|assume)\s+property\b", line)
    if label and index + 1 < len(lines) and re.match(r"\s*(assert|cover|assume)\s+property\b", lines[index + 1]):
        index += 1
        starts = True
    if starts:
        while not lines[index].rstrip().endswith(");"):
            index += 1
        index += 1
        continue
    out.append(line)
    index += 1
sys.stdout.write("\n".join(out))
