#!/usr/bin/env python3
# ============================================================================
# mutants_lines.py
# RTL statements that an operator can fault
# ============================================================================
import re
import sys

from mutants_pick import OPERATORS

SKIP = re.compile(r"^\s*(//|logic\b|input\b|output\b|inout\b|wire\b|typedef\b|localparam\b|"
                  r"parameter\b|import\b|module\b|endmodule|function\b|task\b|genvar\b|"
                  r"`|a_\w+\s*:|assert\b|assume\b|cover\b|else\s+\$)")
NONBLOCKING = re.compile(r"^\s*[\w\.\[\]\+:\-\s]+?<=")

for path in sys.argv[1:]:
    with open(path) as source:
        lines = source.read().split("\n")
    inside_checks = False
    for number, text in enumerate(lines, start=1):
        if text.startswith("`ifndef SYNTHESIS"):
            inside_checks = True
        if inside_checks:
            if text.startswith("`endif"):
                inside_checks = False
            continue
        if SKIP.match(text) or "$" in text:
            continue
        code = text.split("//")[0]
        code = NONBLOCKING.sub("", code, count=1)
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            print(f"{path}\t{number}")
