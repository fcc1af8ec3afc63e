#!/usr/bin/env python3
# ============================================================================
# chan_state.py
# Per-channel flop state against the reset state table
# ============================================================================

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TCL = os.path.join(ROOT, "scripts", "chan_state.tcl")
SPEC = os.path.join(ROOT, "doc", "interface.rst")
SPEC_TABLE = "Per-channel state that is reset"

# Channel counts of the three elaborations, the shipped one first. The
# smaller ones also size MAX_CHANNELS and CH_W of glj_pkg to match.
CHANNELS = (32, 16, 8)
PACKAGE = "glj_pkg.sv"

RAM_FILES = {"glj_ram_1r1w.sv", "glj_ram_1p.sv", "glj_ram_hold.sv"}
STORAGE_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe",
                 "$sdffce", "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff",
                 "$dlatch", "$adlatch", "$dlatchsr", "$mem_v2"}


class CheckError(Exception):
    pass


# ============================================================================
# Specification table
# ============================================================================

def spec_rows(path):
    """Unit cells of the reset state table of the interface specification."""
    if not os.path.isfile(path):
        raise CheckError(f"missing specification {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    start = next((i for i, line in enumerate(lines)
                  if line.strip() == f".. list-table:: {SPEC_TABLE}"), None)
    if start is None:
        raise CheckError(f"table '{SPEC_TABLE}' not found in {path}")

    rows = []
    for line in lines[start + 1:]:
        if line and not line.startswith(" "):
            break
        match = re.match(r"^\s+\* - (.*)$", line)
        if match:
            rows.append(match.group(1).replace("``", "").strip())
    if len(rows) < 2:
        raise CheckError(f"table '{SPEC_TABLE}' in {path} has no rows")
    return rows[1:]


# ============================================================================
# Lists
# ============================================================================

def read_list(path, columns, rows):
    """Entries of a tab-separated list: instance, register, row and notes."""
    if not os.path.isfile(path):
        raise CheckError(f"missing list {path}")
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != columns or not all(field.strip() for field in fields):
                raise CheckError(f"{path}:{number}: expected {columns} tab-separated fields")
            if fields[2] not in rows:
                raise CheckError(f"{path}:{number}: '{fields[2]}' is no row of the "
                                 f"specification table")
            entries.append({"where": f"{path}:{number}", "instance": fields[0],
                            "register": fields[1], "row": fields[2],
                            "note": fields[3], "used": False})
    return entries


def match(entries, instance, register):
    for entry in entries:
        if fnmatch.fnmatchcase(instance, entry["instance"]) and \
                fnmatch.fnmatchcase(register, entry["register"]):
            entry["used"] = True
            return entry
    return None


# ============================================================================
# Elaboration
# ============================================================================

def sized_sources(work, flist, channels):
    """File list whose glj_pkg sizes its channel constants for a smaller count."""
    with open(os.path.join(ROOT, flist), encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    package = [i for i, line in enumerate(lines) if os.path.basename(line.strip()) == PACKAGE]
    if len(package) != 1:
        raise CheckError(f"{flist}: expected one line naming {PACKAGE}")

    with open(os.path.join(ROOT, lines[package[0]].strip()), encoding="utf-8") as handle:
        text = handle.read()
    for name, value in (("MAX_CHANNELS", channels),
                        ("CH_W", max(1, (channels - 1).bit_length()))):
        pattern = rf"(localparam\s+int\s+{name}\s*=\s*)\d+(\s*;)"
        text, count = re.subn(pattern, rf"\g<1>{value}\g<2>", text)
        if count != 1:
            raise CheckError(f"{PACKAGE}: expected one definition of {name}, found {count}")

    package_copy = os.path.join(work, f"glj_pkg_{channels}.sv")
    with open(package_copy, "w", encoding="utf-8") as handle:
        handle.write(text)
    lines[package[0]] = package_copy
    flist_copy = os.path.join(work, f"sources_{channels}.f")
    with open(flist_copy, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return flist_copy


def elaborate(work, build, params, channels, flist, top):
    """Storage cells of one elaboration, written by chan_state.tcl."""
    name = f"{build}_{channels}"
    storage = os.path.join(work, f"{name}.il")
    log = os.path.join(work, f"{name}.log")
    for path in (storage, log):
        if os.path.exists(path):
            os.remove(path)
    if channels != CHANNELS[0]:
        flist = sized_sources(work, flist, channels)
    env = dict(os.environ, CHAN_FLIST=flist, CHAN_TOP=top, CHAN_OUT=storage,
               CHAN_PARAMS=" ".join(params + [f"NUM_CHANNELS={channels}"]))
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-c", TCL], env=env,
                                cwd=ROOT, capture_output=True, text=True,
                                timeout=1800, check=False)
    except FileNotFoundError as error:
        raise CheckError(f"yosys not found: {error}") from error
    except subprocess.TimeoutExpired as error:
        raise CheckError(f"elaboration of {name} timed out (log: {log})") from error
    if result.returncode != 0:
        tail = "\n".join((result.stderr or result.stdout).splitlines()[-10:])
        raise CheckError(f"elaboration of {name} failed (log: {log})\n{tail}")
    if not os.path.isfile(storage):
        raise CheckError(f"elaboration of {name} wrote no {storage}")
    return parse_rtlil(storage)


# ============================================================================
# RTLIL reader
# ============================================================================

SIGSPEC_TOKEN = re.compile(r"\s*(\{|\}|\\\S+|\$\S+|\d+'[01xzm-]*|\[\d+(?::\d+)?\])")


def sigspec_chunks(text, wires, where):
    """(wire, bits) pairs of a signal, constants as (None, bits)."""
    tokens = []
    position = 0
    while position < len(text):
        token = SIGSPEC_TOKEN.match(text, position)
        if not token:
            raise CheckError(f"{where}: cannot parse signal '{text}'")
        tokens.append(token.group(1))
        position = token.end()
        while position < len(text) and text[position] == " ":
            position += 1

    chunks = []
    for token in tokens:
        if token in "{}":
            continue
        if token.startswith("["):
            if not chunks or chunks[-1][0] is None:
                raise CheckError(f"{where}: bit select without a wire in '{text}'")
            bounds = [int(value) for value in token[1:-1].split(":")]
            chunks[-1] = (chunks[-1][0], abs(bounds[0] - bounds[-1]) + 1)
        elif "'" in token and token[0].isdigit():
            chunks.append((None, int(token.split("'")[0])))
        else:
            if token not in wires:
                raise CheckError(f"{where}: undeclared wire {token}")
            chunks.append((token, wires[token]))
    return chunks


def parse_rtlil(path):
    """Storage cells of a flat RTLIL file as dictionaries."""
    if not os.path.isfile(path):
        raise CheckError(f"missing storage file {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()

    wires = {}
    cells = []
    modules = 0
    cell = None
    attributes = {}
    for number, raw in enumerate(lines, 1):
        where = f"{path}:{number}"
        line = raw.strip()
        words = line.split(None, 1)
        keyword = words[0] if words else ""
        rest = words[1] if len(words) > 1 else ""

        if not line or line.startswith("#") or keyword == "autoidx":
            continue
        if keyword == "attribute":
            name, _, value = rest.partition(" ")
            attributes[name] = value.strip('"')
        elif keyword == "module":
            modules += 1
            attributes = {}
        elif keyword == "wire":
            fields = rest.split()
            width = 1
            if "width" in fields:
                width = int(fields[fields.index("width") + 1])
            wires[fields[-1]] = width
            attributes = {}
        elif keyword == "cell":
            kind, name = rest.split()
            if kind not in STORAGE_TYPES:
                raise CheckError(f"{where}: unexpected cell type {kind}")
            cell = {"type": kind, "name": name, "src": attributes.get("\\src", ""),
                    "params": {}, "q": None, "where": where}
            attributes = {}
        elif keyword == "parameter" and cell is not None:
            name, _, value = rest.partition(" ")
            cell["params"][name] = value
        elif keyword == "connect" and cell is not None:
            port, _, signal = rest.partition(" ")
            if port == "\\Q":
                cell["q"] = signal
        elif keyword == "connect":
            # Wire to wire connections of the module carry no storage.
            continue
        elif keyword == "end":
            if cell is not None:
                cells.append(cell)
                cell = None
        else:
            raise CheckError(f"{where}: unparsed line '{line}'")

    if modules != 1:
        raise CheckError(f"{path}: expected one flattened module, found {modules}")
    if cell is not None:
        raise CheckError(f"{path}: file ends inside a cell")
    if not cells:
        raise CheckError(f"{path}: no storage cell")

    for cell in cells:
        cell["chunks"] = storage_chunks(cell, wires)
    return cells


def int_param(cell, name):
    value = cell["params"].get(f"\\{name}")
    if value is None or not re.fullmatch(r"\d+", value):
        raise CheckError(f"{cell['where']}: parameter {name} missing or not a number")
    return int(value)


def storage_chunks(cell, wires):
    """(register, bits) pairs of a cell, a memory counted in full."""
    if cell["type"] == "$mem_v2":
        memid = cell["params"].get("\\MEMID", "").strip('"').replace("\\\\", "\\")
        if not memid:
            raise CheckError(f"{cell['where']}: memory without MEMID")
        return [(memid, int_param(cell, "SIZE") * int_param(cell, "WIDTH"))]
    if cell["q"] is None:
        raise CheckError(f"{cell['where']}: flop without Q")
    chunks = sigspec_chunks(cell["q"], wires, cell["where"])
    if sum(bits for _, bits in chunks) != int_param(cell, "WIDTH"):
        raise CheckError(f"{cell['where']}: Q width differs from WIDTH")
    return [(wire or cell["name"], bits) for wire, bits in chunks]


# ============================================================================
# Per-channel registers
# ============================================================================

def register_key(name):
    """Instance path and register name with array and generate indexes removed."""
    path = re.sub(r"\[\d+\]", "", name.lstrip("\\$"))
    if path.startswith("driver$"):
        path = path[len("driver$"):]
    instance, _, register = path.rpartition(".")
    return instance, register


def is_ram(cell):
    source = cell["src"].split(":")[0].split("|")[0]
    return os.path.basename(source) in RAM_FILES


def tally(cells, channels, label):
    """Bits per register outside the RAM wrappers, and the arrays seen."""
    bits = {}
    arrays = {}
    wrapper_rows = 0
    for cell in cells:
        is_array = cell["type"] == "$mem_v2"
        if is_ram(cell):
            if is_array and int_param(cell, "SIZE") == channels:
                wrapper_rows += 1
            continue
        # A constant table has no write port and becomes logic.
        if is_array and int_param(cell, "WR_PORTS") == 0:
            continue
        for name, count in cell["chunks"]:
            key = register_key(name)
            bits[key] = bits.get(key, 0) + count
            if is_array:
                arrays[key] = int_param(cell, "SIZE")
    if wrapper_rows == 0:
        raise CheckError(f"{label}: no RAM wrapper of {channels} rows, so the channel "
                         f"count did not reach the design")
    return bits, arrays


def findings(counts, label):
    """Registers that grow with the channel count, with their bits per channel.

    Over the three counts a register holds c + k N + m log2(N) bits, where m
    covers channel numbers and k the state held for every channel.
    """
    tallies = [tally(cells, channels, f"{label} at {channels}")
               for cells, channels in zip(counts, CHANNELS)]
    full, arrays = tallies[0]
    middle, _ = tallies[1]
    low, _ = tallies[2]
    step = CHANNELS[1] - CHANNELS[2]
    found = {}
    for key, count in full.items():
        per_channel = ((count - middle.get(key, 0)) - (middle.get(key, 0) - low.get(key, 0))) / step
        if per_channel >= 1 or arrays.get(key) == CHANNELS[0]:
            found[key] = {"bits": count, "array": key in arrays}
    return found, sum(1 for rows in arrays.values() if rows == CHANNELS[0])


# ============================================================================
# Main
# ============================================================================

def parse_build(text):
    name, _, params = text.partition("=")
    if not name:
        raise argparse.ArgumentTypeError(f"build '{text}' has no name")
    return name, params.split()


def format_bits(value):
    return f"{value:g}" if value == int(value) else f"{value:.2f}"


def main():
    parser = argparse.ArgumentParser(description="Per-channel flop state of glj_top "
                                     "against the reset state table")
    parser.add_argument("--build", type=parse_build, action="append", required=True,
                        help="NAME=PARAMS, parameters as NAME=VALUE separated by spaces")
    parser.add_argument("--flist", default="rtl/glj_top.f")
    parser.add_argument("--top", default="glj_top")
    parser.add_argument("--allowed", default="dv/chan_state/allowed.tsv")
    parser.add_argument("--unlisted", default="dv/chan_state/unlisted.tsv")
    parser.add_argument("--work", default="build/chan_state")
    args = parser.parse_args()

    failures = []
    rows_out = []
    allowed = []
    unlisted = []
    try:
        rows = spec_rows(SPEC)
        allowed = read_list(args.allowed, 4, rows)
        unlisted = read_list(args.unlisted, 4, rows + ["none"])
        os.makedirs(args.work, exist_ok=True)

        for build, params in args.build:
            counts = [elaborate(args.work, build, params, channels, args.flist, args.top)
                      for channels in CHANNELS]
            found, arrays = findings(counts, build)
            print(f"{build}: per-channel registers {len(found)}, writable arrays of "
                  f"{CHANNELS[0]} rows outside the RAM wrappers {arrays}")

            for (instance, register), item in sorted(found.items()):
                unit = instance.split(".")[0] or "(top)"
                below = ".".join(instance.split(".")[1:] + [register])
                entry = match(allowed, instance, register)
                if entry:
                    status, row = "ok", entry["row"]
                else:
                    entry = match(unlisted, instance, register)
                    if entry:
                        status, row = "UNLISTED", entry["row"]
                    else:
                        status, row = "FAIL", "not in the specification table"
                        kind = "array" if item["array"] else "flops"
                        failures.append(f"{build}: {instance}.{register}, {item['bits']} "
                                        f"bits ({kind}), not in {args.allowed}")
                rows_out.append([status, build, unit, below, str(item["bits"]),
                                 format_bits(item["bits"] / CHANNELS[0]), row])

        for entry in allowed + unlisted:
            if not entry["used"]:
                failures.append(f"{entry['where']}: stale entry {entry['instance']} "
                                f"{entry['register']} matches no register")
    except CheckError as error:
        failures.append(str(error))

    if rows_out:
        header = ["", "Build", "Unit", "Register", "Bits", "Bits/ch", "Specification row"]
        widths = [max(len(row[i]) for row in rows_out + [header]) for i in range(len(header))]
        for row in [header] + rows_out:
            print("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())

    for entry in unlisted:
        if entry["used"]:
            print(f"UNLISTED {entry['instance']}.{entry['register']}: {entry['note']}")
    for failure in failures:
        print(f"FAIL chan-state: {failure}")
    if failures:
        return 1
    print("PASS chan-state")
    return 0


if __name__ == "__main__":
    sys.exit(main())
