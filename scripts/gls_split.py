#!/usr/bin/env python3
# ============================================================================
# gls_split.py
# Netlist split into separately verilated blocks
# ============================================================================
"""Usage: gls_split.py NETLIST OUT_DIR LIMIT

Reads the cell-flattened glj_top netlist that Yosys writes, gives every unit
a plain module name, writes one file per module to OUT_DIR/modules and lists
in OUT_DIR/blocks.txt the units that are verilated on their own. A block is
the largest subtree below glj_top with at most LIMIT statements, or a unit
that alone has more. The units above the blocks, and subtrees of less than a
twentieth of LIMIT, stay with glj_top.
"""

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)", re.M)
INSTANCE = re.compile(r"^ +([A-Za-z_][A-Za-z0-9_$]*) +(?:\\\S+ |[A-Za-z_][A-Za-z0-9_$]*) *\($", re.M)
STATEMENT = re.compile(r"^ +(?:assign|always) ", re.M)


def plain_name(name):
    # \glj_mult$glj_top.u_agc.u_ki becomes glj_mult__u_agc__u_ki
    kind, _, path = name.partition("$")
    path = path.removeprefix("glj_top.")
    return kind + "__" + re.sub(r"[^A-Za-z0-9_]", "_", path.replace(".", "__"))


def main():
    netlist, out_dir, limit = Path(sys.argv[1]), Path(sys.argv[2]), int(sys.argv[3])
    text = netlist.read_text()

    # Plain module names
    escaped = [m.rstrip(" ")[1:] for m in MODULE.findall(text) if m.startswith("\\")]
    renames = {name: plain_name(name) for name in escaped}
    if len(set(renames.values())) != len(renames):
        sys.exit("gls_split.py: two units map to the same module name")
    if renames:
        pattern = re.compile(
            r"\\(" + "|".join(re.escape(n) for n in sorted(escaped, key=len, reverse=True)) + r") "
        )
        text = pattern.sub(lambda match: renames[match.group(1)] + " ", text)

    # One file per module
    modules_dir = out_dir / "modules"
    modules_dir.mkdir(parents=True, exist_ok=True)
    for old in modules_dir.glob("*.v"):
        old.unlink()
    bodies = {}
    for chunk in re.split(r"^(?=module )", text, flags=re.M)[1:]:
        name = re.match(r"module ([A-Za-z_][A-Za-z0-9_$]*)", chunk).group(1)
        body = chunk[: chunk.index("endmodule") + len("endmodule")] + "\n"
        bodies[name] = body
        (modules_dir / f"{name}.v").write_text(body)
    if "glj_top" not in bodies:
        sys.exit("gls_split.py: no module glj_top in the netlist")

    # Subtree sizes
    children = {
        name: [kind for kind in INSTANCE.findall(body) if kind in bodies] for name, body in bodies.items()
    }
    own = {name: len(STATEMENT.findall(body)) for name, body in bodies.items()}
    total = {}

    def subtree(name):
        if name not in total:
            total[name] = own[name] + sum(subtree(child) for child in children[name])
        return total[name]

    # Largest subtrees within the limit
    # Small subtrees stay with glj_top, because every block boundary costs a
    # call into its library on each change of its inputs.
    floor = limit // 20
    blocks = []

    def cut(name):
        for child in children[name]:
            if subtree(child) > limit and own[child] <= limit:
                cut(child)
            elif subtree(child) >= floor:
                blocks.append(child)

    cut("glj_top")
    kept = subtree("glj_top") - sum(total[block] for block in blocks)
    with open(out_dir / "blocks.txt", "w") as listing:
        for block in sorted(blocks, key=lambda b: -total[b]):
            listing.write(f"{block} {total[block]}\n")
    print(f"{len(blocks)} blocks, {subtree('glj_top')} statements, {kept} left with glj_top")


if __name__ == "__main__":
    main()
