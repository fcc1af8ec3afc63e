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
PERIOD_CHECK = os.path.join(ROOT, "scripts", "clock_period_check.sh")
CONSTRAINTS = os.path.join(ROOT, "syn", "constraints.sdc")

# ABC's delay target as the flow takes it from the constraints
# (ABC_CLOCK_PERIOD_IN_PS in the flow's variables.mk)
FLOW_PERIOD_RULE = r"s/^set\s+clk_period\s+(\S+).*|.*-period\s+(\S+).*/\1\2/p"
PERIOD_CASES = {
    "clock period of syn/constraints.sdc": (None, "2604"),
    "clock period in another variable": ("set clock_period 2604\n"
                                         "create_clock -name core_clock -period $clock_period [get_ports i_clk]\n",
                                         None),
    "no clock period": ("set_input_delay 100 [all_inputs]\n", None),
}
EXPECTED_ROW = ["unit", "1430", "3252", "44.0", "1", "928", "0", "1403", "61.30", "27.22", "0", "0", "3.43"]
TWO_VIOLATIONS = """violation type: Short
	srcs: net_a net_b
	bbox = ( 10.1, 20.2 ) - ( 10.3, 20.4 ) on Layer M2
violation type: Metal Spacing
	srcs: net_c
	bbox = ( 11.1, 21.2 ) - ( 11.3, 21.4 ) on Layer M3
"""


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


def replace(path, old, new):
    rewrite(path, lambda text: text.replace(old, new))


def append(path, text):
    rewrite(path, lambda old: old + text)


def route_violations(files, count):
    replace(files["log"], "Number of violations = 0.", f"Number of violations = {count}.")
    append(files["drc"], TWO_VIOLATIONS)


# Each broken case and a fragment of the message it must fail with
FAILING = {
    "missing metrics": (lambda f: os.remove(f["metrics"]), "missing report"),
    "missing route log": (lambda f: os.remove(f["log"]), "expected one 5_2_route.log"),
    "missing DRC report": (lambda f: os.remove(f["drc"]), "expected one 5_route_drc.rpt"),
    "missing hold section at BC": (lambda f: drop_lines(f["metrics"], "[hold BC]", 2), "missing section [hold BC]"),
    "missing hold section at WC": (lambda f: drop_lines(f["metrics"], "[hold WC]", 2), "missing section [hold WC]"),
    "missing setup section at BC": (lambda f: drop_lines(f["metrics"], "[setup BC]", 3), "missing section [setup BC]"),
    "missing route section": (lambda f: drop_lines(f["metrics"], "[route]", 2), "missing section [route]"),
    "missing key": (lambda f: drop_lines(f["metrics"], "tns_ps", 1), "lacks tns_ps"),
    "unparsed value": (lambda f: replace(f["metrics"], "wns_ps 928.412", "wns_ps n/a"), "cannot parse"),
    "unparsed unrouted count": (lambda f: replace(f["metrics"], "unrouted_nets 0", "unrouted_nets none"), "cannot parse"),
    "unknown line": (lambda f: replace(f["metrics"], "[macros]\n", "[macros]\nslack met\n"), "cannot parse"),
    "cut short": (lambda f: replace(f["metrics"], "[end]\n", ""), "cut short"),
    "no power total": (lambda f: drop_lines(f["metrics"], "Total", 1), "Total row"),
    "unparsed power line": (lambda f: replace(f["metrics"], "Pad  ", "Pad  n/a"), "cannot parse power line"),
    "estimated parasitics": (lambda f: replace(
        f["metrics"], "parasitics extracted", "parasitics estimated from placement"), "not extracted"),
    "no violation count": (lambda f: replace(f["log"], "Number of violations", "violations"), "no 'Number of violations'"),
    "DRC report disagrees": (lambda f: append(f["drc"], TWO_VIOLATIONS), "lists 2 violations, log says 0"),
    "negative setup at WC": (lambda f: replace(f["metrics"], "wns_ps 928.412\ntns_ps 0.000",
                                               "wns_ps -12.500\ntns_ps -40.000"), "setup slack -12.5 ps at WC"),
    "negative setup at BC": (lambda f: replace(f["metrics"], "wns_ps 1402.730\ntns_ps 0.000",
                                               "wns_ps -3.100\ntns_ps -3.100"), "setup slack -3.1 ps at BC"),
    "negative hold at WC": (lambda f: replace(f["metrics"], "whs_ps 61.304", "whs_ps -0.420"), "hold slack -0.42 ps at WC"),
    "negative hold at BC": (lambda f: replace(f["metrics"], "whs_ps 27.216", "whs_ps -6.370"), "hold slack -6.37 ps at BC"),
    "hold of -0.000 ps at BC": (lambda f: replace(f["metrics"], "whs_ps 27.216", "whs_ps -0.000"), "hold slack -0.0 ps at BC"),
    "DRC violations": (lambda f: route_violations(f, 2), "2 DRC violations"),
    "unrouted nets": (lambda f: replace(f["metrics"], "unrouted_nets 0", "unrouted_nets 3"), "3 unrouted nets"),
}


def run(unit_root):
    return subprocess.run([sys.executable, SCRIPT, unit_root, "unit"],
                          capture_output=True, text=True, check=False)


def flow_period(sdc):
    """The period text that the flow writes for ABC, or '' for none."""
    found = subprocess.run(["sed", "-nE", FLOW_PERIOD_RULE, sdc],
                           capture_output=True, text=True, check=True).stdout
    lines = found.splitlines()
    return lines[0].split()[0] if lines and lines[0].split() else ""


def check_periods(scratch):
    """ABC's target from the constraints, and the check that guards it."""
    failures = 0
    for index, (name, (text, expected)) in enumerate(PERIOD_CASES.items()):
        sdc = CONSTRAINTS
        if text is not None:
            sdc = os.path.join(scratch, f"period{index}.sdc")
            with open(sdc, "w", encoding="utf-8") as handle:
                handle.write(text)
        period = flow_period(sdc)
        period_file = os.path.join(scratch, f"clock_period{index}.txt")
        with open(period_file, "w", encoding="utf-8") as handle:
            handle.write(period + "\n")
        result = subprocess.run(["bash", PERIOD_CHECK, period_file],
                                capture_output=True, text=True, check=False)
        if expected is not None and (period != expected or result.returncode != 0):
            print(f"FAIL {name}: flow reads '{period}', check rc {result.returncode}")
            failures += 1
        elif expected is None and result.returncode == 0:
            print(f"FAIL {name}: flow reads '{period}' and the check passed")
            failures += 1
        else:
            print(f"ok    {name}: flow reads '{period}', check rc {result.returncode}")
    return failures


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

        for index, (name, (edit, expected)) in enumerate(FAILING.items()):
            case_root = os.path.join(scratch, f"case{index}")
            os.makedirs(case_root)
            build_unit(case_root, edit)
            result = run(case_root)
            if result.returncode == 0:
                print(f"FAIL {name}: the reader passed")
                failures += 1
            elif expected not in result.stderr:
                print(f"FAIL {name}: failed without '{expected}': {result.stderr.strip()}")
                failures += 1
            else:
                message = next(line for line in result.stderr.splitlines() if expected in line)
                print(f"ok    {name}: {message}")

        failures += check_periods(scratch)

    cases = 1 + len(FAILING) + len(PERIOD_CASES)
    print(f"pnr_report_check: {cases - failures} of {cases} cases pass")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
