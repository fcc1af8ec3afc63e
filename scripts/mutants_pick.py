#!/usr/bin/env python3
# ============================================================================
# mutants_pick.py
# Fault of each drawn line from the operator list
# ============================================================================
import re
import sys

OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("ge-to-gt", r"(?<![<>=!])>=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:>])-(?![-:>])", "+"),
    ("xor-to-or", r"\^(?!~)", "|"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]


TESTS = {
    "rtl/common/glj_fifo.sv": "common_fifo_ram",
    "rtl/common/glj_ram_1r1w.sv": "common_ram_1r1w",
    "rtl/common/glj_ram_1p.sv": "common_ram_1p",
    "rtl/common/glj_mult.sv": "common_mult",
    "rtl/pngen/glj_jump.sv": "jump",
    "rtl/pngen/glj_xor_tree.sv": "jump",
    "rtl/pngen/glj_replica.sv": "acq_search",
    "rtl/pngen/glj_pngen.sv": "pngen",
}

UNIT_TESTS = {
    "track": "track",
    "interp": "interp_random",
    "nco": "nco_phase",
    "agc": "agc_random",
    "freq": "freq_noise",
    "head": "head",
    "ctrl": "ctrl",
    "top": "top_all_channels",
    "acq": "acq_search",
}


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def test_of(path):
    return TESTS.get(path, UNIT_TESTS.get(unit_of(path), "top_all_channels"))


def main():
    # A second argument continues an existing table from that row number.
    first = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    if first == 1:
        print("# Deliberate test bugs: each row is a one-line fault applied to a copy of rtl/, never to the product.")
        print("id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest")
    with open(sys.argv[1]) as drawn:
        rows = [line.rstrip("\n").split("\t") for line in drawn if line.strip()]
    for number, (path, line, kind) in enumerate(rows, start=first):
        with open(path) as source:
            text = source.read().split("\n")[int(line) - 1]
        code = text.split("//")[0]
        target = re.match(r"^\s*[\w\.\[\]\+:\-\s]+?<=", code)
        head = target.group(0) if target else ""
        code = code[len(head):]
        # operator order rotates with the row number so the faults spread over the list
        order = OPERATORS[number % len(OPERATORS):] + OPERATORS[:number % len(OPERATORS)]
        for name, pattern, replacement in order:
            match = re.search(pattern, code)
            if match:
                new = head + code[:match.start()] + replacement + code[match.end():]
                new_text = new + text[len(head) + len(code):]
                print("\t".join([f"m{number:02d}", unit_of(path), kind, path, line, name,
                                 text.strip(), new_text.strip(), test_of(path)]))
                break
        else:
            print(f"mutants_pick: no operator applies to {path}:{line}", file=sys.stderr)


if __name__ == "__main__":
    main()
