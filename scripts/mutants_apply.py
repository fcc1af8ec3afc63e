#!/usr/bin/env python3
# ============================================================================
# mutants_apply.py
# Replaces one line of a copy with its mutant
# ============================================================================
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as source:
    lines = source.read().split("\n")

# The line number is a hint: the old text may have moved since the draw.
candidates = [line - 1] + [i for i, text in enumerate(lines) if text.strip() == old]
for index in candidates:
    if 0 <= index < len(lines) and lines[index].strip() == old:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new
        with open(path, "w") as target:
            target.write("\n".join(lines))
        sys.exit(0)
sys.exit(1)
