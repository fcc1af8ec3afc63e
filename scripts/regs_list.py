#!/usr/bin/env python3
# ============================================================================
# regs_list.py
# Check lists for the register header test
# ============================================================================

import argparse
import re
import sys
import traceback
from pathlib import Path

PACKAGE = "glj_reg_pkg"
HEADER_PREFIX = "GLJ_"

# Bus and address decode parameters have no software counterpart. The test
# checks them through GLJ_CH_REG instead.
NOT_IN_HEADER = {
    "APB_ADDR_W",
    "APB_DATA_W",
    "APB_STRB_W",
    "APB_PROT_W",
    "APB_STRB_FULL",
    "REG_WORD_LSB",
    "CH_BANK_SEL_BIT",
    "CH_BANK_CH_LSB",
    "CH_BANK_OFFSET_W",
}

# Value fields shared by several registers, grouped as in the package
SHARED_FIELDS = {
    "DLL_KP": "GAIN_VALUE",
    "DLL_KI": "GAIN_VALUE",
    "FLL_KP_PULLIN": "GAIN_VALUE",
    "FLL_KI_PULLIN": "GAIN_VALUE",
    "FLL_KP_TRACK": "GAIN_VALUE",
    "FLL_KI_TRACK": "GAIN_VALUE",
    "DISC_GAIN": "GAIN_VALUE",
    "LOCK_THRESHOLD": "GAIN_VALUE",
    "CH_POLY_I": "CH_CODE_WORD",
    "CH_POLY_Q": "CH_CODE_WORD",
    "CH_SEED_I": "CH_CODE_WORD",
    "CH_SEED_Q": "CH_CODE_WORD",
    "CH_PERIOD": "CH_CODE_WORD",
    "CH_START_CHIP": "CH_CODE_WORD",
}

# Named fields whose header name does not follow from register and field
NAMED_FIELDS = {
    ("INTERVAL_N", "N"): "INTERVAL_N_VALUE",
}

# Fields of rows that describe several fields in prose, by register and bits
PROSE_FIELDS = {
    ("CH_AGC_GAIN", 15, 0): "CH_AGC_GAIN_VALUE",
    ("CH_AGC_GAIN", 16, 16): "CH_AGC_GAIN_J_SAT",
}

RESET_WITHOUT_VALUE = {"", "build"}


class Output:
    def __init__(self):
        self.lines = []
        self.errors = []

    def call(self, function, *arguments):
        self.lines.append(f"    {function}({', '.join(arguments)});")

    def error(self, message):
        self.errors.append(message)


def sv_string(text):
    return '"' + text.replace("\\", "\\\\").replace('"', '\\"') + '"'


def sv_value(value):
    return f"64'h{value:X}"


def strip_sv_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


# ============================================================================
# Package
# ============================================================================


def package_names(text, out):
    body = strip_sv_comments(text)
    names = []

    statements = re.findall(r"\blocalparam\b([^=;]*)=[^;]*;", body)
    for declaration in statements:
        identifiers = re.findall(r"[A-Za-z_][A-Za-z0-9_]*", declaration)
        if not identifiers:
            out.error(f"localparam without a name: {declaration.strip()}")
            continue
        names.append(identifiers[-1])

    # A declaration the pattern above missed must not go unchecked.
    if len(statements) != len(re.findall(r"\blocalparam\b", body)):
        out.error("a localparam of the package could not be read")
    if re.search(r"\bparameter\b", body):
        out.error("the package declares a parameter, expected localparams only")

    enums = re.findall(r"\btypedef\s+enum\b[^{]*\{([^}]*)\}", body)
    if len(enums) != len(re.findall(r"\benum\b", body)):
        out.error("an enum of the package could not be read")
    for members in enums:
        for member in members.split(","):
            match = re.match(r"\s*([A-Za-z_][A-Za-z0-9_]*)", member)
            if match:
                names.append(match.group(1))
            elif member.strip():
                out.error(f"enum member not read: {member.strip()}")

    return names


def header_name(package_name):
    if package_name.endswith("_W"):
        return HEADER_PREFIX + package_name[:-2] + "_WIDTH"
    return HEADER_PREFIX + package_name


# ============================================================================
# Header
# ============================================================================


def header_constants(text, out):
    constants = []
    for line in text.splitlines():
        match = re.match(r"\s*#\s*define\s+([A-Za-z_][A-Za-z0-9_]*)(\(?)(.*)", line)
        if not match:
            continue
        name, function_like, body = match.groups()
        if not name.startswith(HEADER_PREFIX):
            out.error(f"header macro {name} lacks the {HEADER_PREFIX} prefix")
        elif function_like or not body.strip():
            continue
        elif body.rstrip().endswith("\\"):
            out.error(f"header constant {name} spans several lines")
        elif name in constants:
            out.error(f"header macro {name} defined twice")
        else:
            constants.append(name)
    return constants


def header_fields(constants):
    names = set(constants)
    fields = []
    for name in constants:
        if name.endswith("_LSB"):
            base = name[: -len("_LSB")]
            if base + "_WIDTH" in names and base + "_MASK" in names:
                fields.append(base)
    return fields


# ============================================================================
# Interface document
# ============================================================================


def list_tables(lines):
    # (caption, rows) per list-table, each row a list of cell texts
    tables = []
    index = 0
    while index < len(lines):
        match = re.match(r"(\s*)\.\. list-table::\s*(.*)", lines[index])
        index += 1
        if not match:
            continue
        indent = len(match.group(1))
        caption = match.group(2).strip()
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.strip() and len(line) - len(line.lstrip()) <= indent:
                break
            index += 1
            row_start = re.match(r"\s*\*\s+-(?:\s(.*)|$)", line)
            cell_start = re.match(r"\s*-(?:\s(.*)|$)", line)
            if row_start:
                rows.append([(row_start.group(1) or "").strip()])
            elif cell_start and rows:
                rows[-1].append((cell_start.group(1) or "").strip())
            elif line.strip() and rows and not line.strip().startswith(":"):
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
        tables.append((caption, rows))
    return tables


def parse_number(text):
    text = text.replace(",", "").replace("_", "").strip()
    if re.fullmatch(r"0[xX][0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"[0-9]+", text):
        return int(text)
    return None


def field_candidates(register, field):
    if (register, field) in NAMED_FIELDS:
        return [NAMED_FIELDS[(register, field)]]
    register_words = register.split("_")
    field_words = field.split("_")
    shared = 0
    while (
        shared < min(len(register_words), len(field_words) - 1)
        and register_words[shared] == field_words[shared]
    ):
        shared += 1
    candidates = [f"{register}_{field}"]
    if shared:
        candidates.append(register + "_" + "_".join(field_words[shared:]))
    candidates.append(field)
    return candidates


def value_candidates(register):
    candidates = []
    if register in SHARED_FIELDS:
        candidates.append(SHARED_FIELDS[register])
    candidates += [f"{register}_VALUE", register]
    return candidates


def check_fields(register, text, header, out):
    header_set = set(header)
    ranges = re.findall(r"(?:\b([A-Z][A-Z0-9_]*)\s+)?\[(\d+)(?::(\d+))?\]", text)
    unnamed = [item for item in ranges if not item[0]]

    # Rows that describe two or more fields in prose are checked through
    # PROSE_FIELDS when it lists every field, else left to the package
    # comparison.
    prose = len(unnamed) > 1
    if prose and not all(
        (register, int(high), int(low) if low else int(high)) in PROSE_FIELDS
        for _, high, low in unnamed
    ):
        return
    for name, high, low in ranges:
        high = int(high)
        low = int(low) if low else high
        if prose and not name:
            candidates = [PROSE_FIELDS[(register, high, low)]]
        else:
            candidates = field_candidates(register, name) if name else value_candidates(register)
        found = [
            candidate
            for candidate in candidates
            if HEADER_PREFIX + candidate + "_LSB" in header_set
            or HEADER_PREFIX + candidate + "_BIT" in header_set
        ]
        bits = f"[{high}]" if high == low else f"[{high}:{low}]"
        field = name or (candidates[0][len(register) + 1 :] if prose else "value")
        label = f"{register} {field} {bits}"
        if not found:
            out.error(f"interface field {label} has no header field")
            continue
        out.call(
            "doc_field",
            sv_string(label),
            sv_string(HEADER_PREFIX + found[0]),
            str(low),
            str(high - low + 1),
        )


def document_checks(text, header, out):
    header_set = set(header)
    register_rows = 0
    state_rows = 0

    lines = text.splitlines()
    for caption, rows in list_tables(lines):
        if not rows:
            continue
        columns = [cell.lower() for cell in rows[0]]

        if {"offset", "name", "reset"} <= set(columns):
            offset_column = columns.index("offset")
            name_column = columns.index("name")
            reset_column = columns.index("reset")
            fields_column = columns.index("fields") if "fields" in columns else None
            for row in rows[1:]:
                if len(row) != len(columns):
                    out.error(f"{caption}: row {row} has {len(row)} cells")
                    continue
                register = row[name_column]
                offset = parse_number(row[offset_column])
                if not re.fullmatch(r"[A-Z][A-Z0-9_]*", register) or offset is None:
                    out.error(f"{caption}: unreadable row {row}")
                    continue
                register_rows += 1
                out.call(
                    "doc_offset",
                    sv_string(register),
                    sv_string(f"{HEADER_PREFIX}REG_{register}"),
                    sv_value(offset),
                )

                reset_text = row[reset_column]
                reset = parse_number(reset_text)
                if reset is None:
                    if reset_text.strip().lower() not in RESET_WITHOUT_VALUE:
                        out.error(f"{caption}: unreadable reset '{reset_text}' of {register}")
                else:
                    reset_name = ""
                    for suffix in ("_RESET", "_VALUE"):
                        if HEADER_PREFIX + register + suffix in header_set:
                            reset_name = HEADER_PREFIX + register + suffix
                            break
                    out.call("doc_reset", sv_string(register), sv_string(reset_name),
                             sv_value(reset))

                if fields_column is not None:
                    check_fields(register, row[fields_column], header, out)

        elif columns[:2] == ["state", "code"]:
            for row in rows[1:]:
                code = parse_number(row[1]) if len(row) > 1 else None
                if code is None:
                    out.error(f"{caption}: unreadable row {row}")
                    continue
                state_rows += 1
                name = re.sub(r"[^A-Z0-9]", "", row[0].upper())
                out.call(
                    "doc_state",
                    sv_string(row[0]),
                    sv_string(f"{HEADER_PREFIX}STATE_{name}"),
                    sv_value(code),
                )

    # Bank base and stride are given in prose, as "0x800 + 0x40 · ch".
    bank = re.search(
        r"bank starts at\s+(0x[0-9A-Fa-f]+)\s*\+\s*(0x[0-9A-Fa-f]+)\s*\S\s*ch\b",
        " ".join(lines),
    )
    if bank:
        out.call("doc_bank", sv_value(int(bank.group(1), 16)), sv_value(int(bank.group(2), 16)))

    if register_rows == 0:
        out.error("no register table found in the interface document")
    if state_rows == 0:
        out.error("no channel state table found in the interface document")
    if not bank:
        out.error("channel bank base and stride not found in the interface document")


# ============================================================================
# Output
# ============================================================================


def banner(name, description, comment):
    rule = comment + " " + "=" * 76
    return [rule, f"{comment} {name}", f"{comment} {description}", rule, ""]


def write_outputs(out_dir, out, constants, fields):
    out_dir.mkdir(parents=True, exist_ok=True)

    svh = banner("glj_regs_list.svh", "Generated by scripts/regs_list.py, do not edit", "//")
    svh += out.lines
    svh += [f"    generation_error({sv_string(message)});" for message in out.errors]
    (out_dir / "glj_regs_list.svh").write_text("\n".join(svh) + "\n")

    constant_lines = banner("glj_regs_constants.inc", "Generated by scripts/regs_list.py", "//")
    constant_lines += [f"GLJ_REGS_CONSTANT({name})" for name in constants]
    (out_dir / "glj_regs_constants.inc").write_text("\n".join(constant_lines) + "\n")

    field_lines = banner("glj_regs_fields.inc", "Generated by scripts/regs_list.py", "//")
    field_lines += [f"GLJ_REGS_FIELD({name})" for name in fields]
    (out_dir / "glj_regs_fields.inc").write_text("\n".join(field_lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--package", required=True, type=Path)
    parser.add_argument("--header", required=True, type=Path)
    parser.add_argument("--doc", required=True, type=Path)
    parser.add_argument("--out-dir", required=True, type=Path)
    args = parser.parse_args()

    out = Output()
    constants = []
    fields = []

    # Every failure ends up in the list, so the test reports it as FAIL.
    try:
        constants = header_constants(args.header.read_text(), out)
        fields = header_fields(constants)
        for name in package_names(args.package.read_text(), out):
            if name in NOT_IN_HEADER:
                continue
            out.call(
                "package_entry",
                sv_string(name),
                sv_string(header_name(name)),
                f"64'({PACKAGE}::{name})",
            )
        document_checks(args.doc.read_text(), constants, out)
    except Exception:
        out.error("regs_list.py: " + traceback.format_exc().strip().splitlines()[-1])

    write_outputs(args.out_dir, out, constants, fields)
    for message in out.errors:
        print(f"regs_list.py: {message}", file=sys.stderr)


if __name__ == "__main__":
    main()
