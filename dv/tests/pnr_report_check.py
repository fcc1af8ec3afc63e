#!/usr/bin/env python3
# ============================================================================
# pnr_report_check.py
# Self-test of the layout report reader
# ============================================================================

import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases", "pnr_report")
SCRIPT = os.path.join(ROOT, "scripts", "pnr_report.py")
EXPECTED_ROW = ["unit", "1430", "3252", "44.0", "1", "-12", "-40", "27", "2", "3.43"]


def build_unit(root, edit=None):
    """A unit folder laid out as the flow writes it, then edited."""
    unit = os.path.join(root, "unit")
    logs = os.path.join(unit, "logs", "asap7", "glj_example", "base")
    reports = os.path.join(unit, "reports", "asap7", "glj_example", "base")
    os.makedirs(logs)
    os.makedirs(reports)
    shutil.copy(os.path.join(CASES, "metrics.txt"), unit)
    shutil.copy(os.path.join(CASES, "5_2_route.log"), logs)
    shutil.copy(os.path.join(CASES, "5_route_drc.rpt"), reports)
    files = {
        "metrics": os.path.join(unit, "metrics.txt"),
        "log": os.path.join(logs, "5_2_route.log"),
        "drc": os.path.join(reports, "5_route_drc.rpt"),
    }
    if edit:
        edit(files)
    return unit


def rewrite(path, change):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    new_text = change(text)
    if new_text == text:
        raise AssertionError(f"edit of {path} changed nothing")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(new_text)


def drop_lines(path, start, count):
    def change(text):
        lines = text.splitlines(keepends=True)
        index = next(i for i, line in enumerate(lines) if line.startswith(start))
        return "".join(lines[:index] + lines[index + count:])
    rewrite(path, change)


FAILING = {
    "missing metrics": lambda f: os.remove(f["metrics"]),
    "missing route log": lambda f: os.remove(f["log"]),
    "missing DRC report": lambda f: os.remove(f["drc"]),
    "missing hold section": lambda f: drop_lines(f["metrics"], "[hold BC]", 2),
    "missing key": lambda f: drop_lines(f["metrics"], "tns_ps", 1),
    "unparsed value": lambda f: rewrite(f["metrics"], lambda t: t.replace("wns_ps -12.5", "wns_ps n/a")),
    "unknown line": lambda f: rewrite(f["metrics"], lambda t: t.replace("[macros]\n", "[macros]\nslack met\n")),
    "cut short": lambda f: rewrite(f["metrics"], lambda t: t.replace("[end]\n", "")),
    "no power total": lambda f: drop_lines(f["metrics"], "Total", 1),
    "unparsed power line": lambda f: rewrite(f["metrics"], lambda t: t.replace("Pad  ", "Pad  n/a")),
    "estimated parasitics": lambda f: rewrite(
        f["metrics"], lambda t: t.replace("parasitics extracted", "parasitics estimated from placement")),
    "no violation count": lambda f: rewrite(f["log"], lambda t: t.replace("Number of violations", "violations")),
    "DRC report disagrees": lambda f: drop_lines(f["drc"], "violation type: Short", 3),
}


def run(unit_root):
    return subprocess.run([sys.executable, SCRIPT, unit_root, "unit"],
                          capture_output=True, text=True, check=False)


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as scratch:
        good_root = os.path.join(scratch, "good")
        os.makedirs(good_root)
        build_unit(good_root)
        result = run(good_root)
        rows = [line.split() for line in result.stdout.splitlines()]
        if result.returncode != 0 or len(rows) != 2 or rows[1] != EXPECTED_ROW:
            print(f"FAIL good report: rc {result.returncode}, rows {rows}, stderr {result.stderr.strip()}")
            failures += 1
        else:
            print("ok    good report")

        for index, (name, edit) in enumerate(FAILING.items()):
            case_root = os.path.join(scratch, f"case{index}")
            os.makedirs(case_root)
            build_unit(case_root, edit)
            result = run(case_root)
            if result.returncode == 0:
                print(f"FAIL {name}: the reader passed")
                failures += 1
            else:
                print(f"ok    {name}: {result.stderr.strip().splitlines()[0]}")

    print(f"pnr_report_check: {1 + len(FAILING) - failures} of {1 + len(FAILING)} cases pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
