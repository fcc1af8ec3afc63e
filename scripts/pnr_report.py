#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Per-unit layout figures from the flow reports
# ============================================================================

"""Per-unit layout figures from the OpenROAD flow's reports.

Usage: pnr_report.py PNR_ROOT UNIT [UNIT ...]

Reads, for each unit, PNR_ROOT/UNIT/metrics.txt (written by
scripts/pnr_metrics.tcl after detailed route) and the flow's detailed-route
log, and prints one row per unit. It exits non-zero on a missing report, a
missing section or a line it cannot parse, and on a unit that misses the
sign-off criteria: negative setup or hold slack at WC or BC, a DRC violation
after detailed route or an unrouted net. No figure is ever defaulted.
"""

import glob
import math
import os
import re
import sys

SECTIONS = {
    "area": ["die_um2", "core_um2", "cell_um2", "macro_um2", "utilisation_pct", "cells"],
    "macros": ["count"],
    "setup WC": ["wns_ps", "tns_ps"],
    "setup BC": ["wns_ps", "tns_ps"],
    "hold WC": ["whs_ps"],
    "hold BC": ["whs_ps"],
    "route": ["unrouted_nets"],
}
NUMBER = r"[-+]?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?"
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.?\s*$")


class ReportError(Exception):
    pass


def parse_metrics(path):
    """Sections of metrics.txt as {section: {key: value}} plus power."""
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    header = {}
    sections = {}
    power = None
    current = None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        if not line.strip():
            continue
        match = re.fullmatch(r"\[(.+)\]", line)
        if match:
            current = match.group(1)
            if current in sections or (current == "power WC" and power is not None):
                raise ReportError(f"{where}: section [{current}] twice")
            if current == "power WC":
                power = {}
            elif current != "end":
                if current not in SECTIONS:
                    raise ReportError(f"{where}: unknown section [{current}]")
                sections[current] = {}
            continue
        if current is None:
            match = re.fullmatch(r"(design|parasitics) (.+)", line)
            if not match:
                raise ReportError(f"{where}: cannot parse '{line}'")
            header[match.group(1)] = match.group(2)
        elif current == "end":
            raise ReportError(f"{where}: text after [end]")
        elif current == "power WC":
            parse_power_line(line, power, where)
        else:
            match = re.fullmatch(rf"(\w+) ({NUMBER})", line)
            if not match or match.group(1) not in SECTIONS[current]:
                raise ReportError(f"{where}: cannot parse '{line}'")
            sections[current][match.group(1)] = float(match.group(2))
    if current != "end":
        raise ReportError(f"{path}: no [end] line, report cut short")
    for name, keys in SECTIONS.items():
        if name not in sections:
            raise ReportError(f"{path}: missing section [{name}]")
        for key in keys:
            if key not in sections[name]:
                raise ReportError(f"{path}: section [{name}] lacks {key}")
    if power is None or "Total" not in power:
        raise ReportError(f"{path}: missing section [power WC] or its Total row")
    if header.get("parasitics") != "extracted":
        raise ReportError(f"{path}: parasitics not extracted from the routing")
    return sections, power


def parse_power_line(line, power, where):
    """One line of OpenSTA's report_power table."""
    stripped = line.strip()
    if re.fullmatch(r"-+", stripped):
        return
    if stripped.startswith("Group") or stripped.startswith("Power (Watts)"):
        return
    if re.fullmatch(r"Power\s+Power\s+Power\s+Power(\s+\(Watts\))?", stripped):
        return
    match = re.fullmatch(rf"(\w[\w ]*?)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})(\s+{NUMBER}%)?", stripped)
    if match:
        power[match.group(1)] = float(match.group(5))
        return
    if re.fullmatch(rf"(\s*{NUMBER}%)+", stripped):
        return
    raise ReportError(f"{where}: cannot parse power line '{line}'")


def route_violations(unit_dir):
    """DRC violations left after the last detailed-route iteration."""
    logs = glob.glob(os.path.join(unit_dir, "logs", "asap7", "*", "base", "5_2_route.log"))
    if len(logs) != 1:
        raise ReportError(f"{unit_dir}: expected one 5_2_route.log, found {len(logs)}")
    count = None
    with open(logs[0], encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = VIOLATIONS.search(line)
            if match:
                count = int(match.group(1))
    if count is None:
        raise ReportError(f"{logs[0]}: no 'Number of violations' line")
    reports = glob.glob(os.path.join(unit_dir, "reports", "asap7", "*", "base", "5_route_drc.rpt"))
    if len(reports) != 1:
        raise ReportError(f"{unit_dir}: expected one 5_route_drc.rpt, found {len(reports)}")
    with open(reports[0], encoding="utf-8", errors="replace") as handle:
        listed = sum(1 for line in handle if line.startswith("violation type:"))
    if listed != count:
        raise ReportError(f"{reports[0]}: lists {listed} violations, log says {count}")
    return count


def negative(value):
    """True for a negative slack, including one printed as -0.000."""
    return math.copysign(1.0, value) < 0


def sign_off_misses(sections, drc):
    """The sign-off criteria that a parsed unit misses."""
    misses = []
    for corner in ("WC", "BC"):
        slack = sections[f"setup {corner}"]["wns_ps"]
        if negative(slack):
            misses.append(f"setup slack {slack} ps at {corner}")
        slack = sections[f"hold {corner}"]["whs_ps"]
        if negative(slack):
            misses.append(f"hold slack {slack} ps at {corner}")
    if drc:
        misses.append(f"{drc} DRC violations")
    unrouted = sections["route"]["unrouted_nets"]
    if unrouted:
        misses.append(f"{unrouted:.0f} unrouted nets")
    return misses


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    root, units = argv[1], argv[2:]
    rows = []
    failed = False
    missed = False
    for unit in units:
        unit_dir = os.path.join(root, unit)
        try:
            sections, power = parse_metrics(os.path.join(unit_dir, "metrics.txt"))
            drc = route_violations(unit_dir)
        except (ReportError, OSError) as error:
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            failed = True
            continue
        misses = sign_off_misses(sections, drc)
        if misses:
            print(f"pnr_report: {unit}: misses sign-off, {', '.join(misses)}", file=sys.stderr)
            missed = True
        area = sections["area"]
        rows.append((
            unit,
            f"{area['cell_um2'] + area['macro_um2']:.0f}",
            f"{area['core_um2']:.0f}",
            f"{area['utilisation_pct']:.1f}",
            f"{sections['macros']['count']:.0f}",
            f"{sections['setup WC']['wns_ps']:.0f}",
            f"{sections['setup WC']['tns_ps']:.0f}",
            f"{sections['setup BC']['wns_ps']:.0f}",
            f"{sections['hold WC']['whs_ps']:.2f}",
            f"{sections['hold BC']['whs_ps']:.2f}",
            f"{drc}",
            f"{sections['route']['unrouted_nets']:.0f}",
            f"{power['Total'] * 1e3:.2f}",
        ))
    header = ("Unit", "Area um2", "Core um2", "Util %", "Macros", "WNS WC ps",
              "TNS WC ps", "WNS BC ps", "WHS WC ps", "WHS BC ps", "DRC",
              "Unrouted", "Power mW")
    widths = [max(len(str(row[col])) for row in rows + [header]) for col in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) if col else str(value).ljust(width)
                        for col, (value, width) in enumerate(zip(row, widths))))
    if failed:
        print("pnr_report: FAIL, a report above could not be read", file=sys.stderr)
    if missed:
        print("pnr_report: FAIL, a unit above misses the sign-off criteria", file=sys.stderr)
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
