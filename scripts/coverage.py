#!/usr/bin/env python3
# ============================================================================
# coverage.py
# Merge test coverage and check it against the target
# ============================================================================

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET_PERCENT = 90.0
CODE_TYPES = ("line", "branch")
COVER_TYPE = "user"
TAKEN_ARMS = ("if", "elsif")
TERNARY_ARMS = ("cond_then", "cond_else")
HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
DAT_NAME = "coverage.dat"


class CoverageError(Exception):
    pass


# ============================================================================
# Input files
# ============================================================================


def read_table(path, columns):
    """Tab-separated rows, comments and blank lines skipped."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("\t") if field.strip()]
            if len(fields) != columns:
                raise CoverageError(f"{path}:{number}: expected {columns} tab-separated fields")
            rows.append((number, fields))
    return rows


def parse_key(key):
    fields = {}
    for part in key.split("\001")[1:]:
        name, separator, value = part.partition("\002")
        if not separator:
            raise CoverageError(f"unparsed coverage key {key!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise CoverageError(f"coverage key without '{name}': {key!r}")
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        raise CoverageError(f"{path}: not a Verilator coverage file")
    for number, text in enumerate(lines[1:], 2):
        match = POINT_LINE.match(text)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line {text[:80]!r}")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def line_span(fields):
    """Source lines of a point, from its S ranges or else its own line."""
    span = set()
    for item in fields.get("S", "").split(","):
        if not item:
            continue
        low, _, high = item.partition("-")
        span.update(range(int(low), int(high or low) + 1))
    return span or {int(fields["l"])}


# ============================================================================
# Exclusions and cover points
# ============================================================================


def source_lines(path, cache={}):
    if path not in cache:
        with open(path) as handle:
            cache[path] = handle.read().splitlines()
    return cache[path]


def region_lines(lines, opening):
    """Lines from each opening directive to its own `else or `endif."""
    excluded = set()
    depth = 0
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if depth == 0 and stripped.startswith(opening):
            depth = 1
            excluded.add(number)
            continue
        if depth:
            excluded.add(number)
            if re.match(r"`if(n?def)\b", stripped):
                depth += 1
            elif stripped.startswith("`endif") or (depth == 1 and re.match(r"`els", stripped)):
                depth -= 1
    return excluded


def function_lines(lines, name):
    """Lines of the named function, from its header to endfunction."""
    excluded = set()
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    inside = False
    for number, text in enumerate(lines, 1):
        if not inside and header.search(text):
            inside = True
        if inside:
            excluded.add(number)
            if re.match(r"\s*endfunction\b", text):
                inside = False
    return excluded


def pattern_lines(lines, pattern):
    expression = re.compile(pattern)
    return {number for number, text in enumerate(lines, 1) if expression.search(text)}


class Exclusions:
    KINDS = ("file", "region", "function", "line")

    def __init__(self, path):
        self.rules = []
        for number, (glob, kind, match, reason) in read_table(path, 4):
            if kind not in self.KINDS:
                raise CoverageError(f"{path}:{number}: unknown kind {kind}")
            self.rules.append({"glob": glob, "kind": kind, "match": match,
                               "reason": reason, "where": f"{path}:{number}", "used": 0})
        self.cache = {}

    def lines(self, path):
        """Excluded lines of one file, or None when the whole file is excluded."""
        if path in self.cache:
            return self.cache[path]
        excluded = set()
        for rule in self.rules:
            if not fnmatch.fnmatch(path, rule["glob"]):
                continue
            if rule["kind"] == "file":
                rule["used"] += 1
                self.cache[path] = None
                return None
            lines = source_lines(path)
            if rule["kind"] == "region":
                found = region_lines(lines, rule["match"])
            elif rule["kind"] == "function":
                found = function_lines(lines, rule["match"])
            else:
                found = pattern_lines(lines, rule["match"])
            if found:
                rule["used"] += 1
            excluded |= found
        self.cache[path] = excluded
        return excluded


def cover_point_lines(path, pattern):
    found = pattern_lines(source_lines(path), pattern)
    if len(found) != 1:
        raise CoverageError(f"cover point pattern {pattern!r} matches {len(found)} lines of {path}")
    return found.pop()


# ============================================================================
# Merge and figures
# ============================================================================


def merge(dat_files, out_dir):
    merged = os.path.join(out_dir, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + dat_files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        raise CoverageError(f"verilator_coverage merge failed: {result.stderr.strip()[:200]}")
    annotate = ["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                "--annotate-min", "1", merged]
    result = subprocess.run(annotate, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage annotate failed: {result.stderr.strip()[:200]}")
    return merged


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


class Figures:
    def __init__(self):
        self.lines = {}
        self.branches = {}
        self.arms = {}

    def add(self, other):
        self.lines.update(other.lines)
        self.branches.update(other.branches)

    def counts(self):
        return (sum(1 for hit in self.lines.values() if hit), len(self.lines),
                sum(1 for hit in self.branches.values() if hit), len(self.branches))


def collect(points, exclusions):
    """Per-file line and branch hits of the RTL, after exclusions."""
    files = defaultdict(Figures)
    covers = defaultdict(int)
    for fields, count in points:
        path = os.path.normpath(fields["f"])
        if not path.startswith("rtl/"):
            continue
        kind = fields["t"]
        if kind == COVER_TYPE:
            covers[(path, int(fields["l"]), fields.get("o", ""))] += count
            continue
        if kind not in CODE_TYPES:
            raise CoverageError(f"unexpected coverage type {kind} at {path}:{fields['l']}")
        excluded = exclusions.lines(path)
        if excluded is None or int(fields["l"]) in excluded:
            continue
        figures = files[path]
        for line in line_span(fields) - excluded:
            figures.lines[line] = figures.lines.get(line, False) or count > 0
        key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        if kind == "branch":
            figures.branches[key] = figures.branches.get(key, False) or count > 0
        if key[2] in TAKEN_ARMS + TERNARY_ARMS:
            first = min(line_span(fields))
            figures.arms[key] = (first, figures.arms.get(key, (first, False))[1] or count > 0)
    return files, covers


# ============================================================================
# Report
# ============================================================================


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def write_uncovered(path, files):
    with open(path, "w") as out:
        for name in sorted(files):
            figures = files[name]
            lines = source_lines(name)
            missed = [line for line, hit in figures.lines.items() if not hit]
            branches = [key for key, hit in figures.branches.items() if not hit]
            if not missed and not branches:
                continue
            out.write(f"{name}\n")
            for low, high in ranges(missed):
                span = f"{low}" if low == high else f"{low}-{high}"
                out.write(f"  line   {span:<10} {lines[low - 1].strip()[:70]}\n")
            for line, _, comment in sorted(branches):
                out.write(f"  branch {line:<10} {comment:<10} {lines[line - 1].strip()[:60]}\n")


def figure_row(name, figures):
    line_hit, line_total, branch_hit, branch_total = figures.counts()
    return (f"{name:<34} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
            f"  {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests-root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    report_path = os.path.join(args.out, "report.txt")
    report = []

    def say(text=""):
        print(text)
        report.append(text)

    failures = []
    try:
        # Coverage files of every test
        dat_files = []
        for test in args.tests:
            path = os.path.join(args.tests_root, test, DAT_NAME)
            if not os.path.isfile(path):
                failures.append(f"no {DAT_NAME} from test {test}, which must run with COVERAGE=1")
            else:
                read_points(path)
                dat_files.append(path)
        if not dat_files:
            raise CoverageError("no coverage files")

        merged = merge(dat_files, args.out)
        exclusions = Exclusions(os.path.join(args.config, "exclusions.tsv"))
        files, covers = collect(read_points(merged), exclusions)

        # Line numbers of the data hold only for the sources that were built
        built = min(os.path.getmtime(os.path.join(os.path.dirname(path), "build.log"))
                    for path in dat_files)
        for path in sorted(files):
            if os.path.getmtime(path) > built:
                failures.append(f"{path} changed after the tests were built")

        # Figures per file, unit and design
        say(f"{'File or unit':<34} {'lines':<21}  {'branches':<21}")
        units = defaultdict(Figures)
        total = Figures()
        for name in sorted(files):
            say(figure_row(name, files[name]))
            units[unit_of(name)].add(prefix_keys(name, files[name]))
        say()
        for unit in sorted(units):
            say(figure_row(f"unit {unit}", units[unit]))
            total.add(units[unit])
        say(figure_row("design", total))
        for rule in exclusions.rules:
            if not rule["used"]:
                failures.append(f"exclusion at {rule['where']} matches nothing")
        write_uncovered(os.path.join(args.out, "uncovered.txt"), files)

        # Accepted misses
        known = {}
        for _, (name, figure, reason) in read_table(os.path.join(args.config, "known_misses.tsv"), 3):
            known[name] = (figure, reason)
        line_hit, line_total, branch_hit, branch_total = total.counts()
        say()
        for metric, value in (("lines", percent(line_hit, line_total)),
                              ("branches", percent(branch_hit, branch_total))):
            accepted = known.get(metric)
            if value >= TARGET_PERCENT:
                note = f" (listed as a known miss, remove it)" if accepted else ""
                say(f"{metric}: {value:.1f}% meets {TARGET_PERCENT:.0f}%{note}")
            elif accepted and value >= float(accepted[0]):
                say(f"{metric}: {value:.1f}% misses {TARGET_PERCENT:.0f}% "
                    f"[known issue, accepted {accepted[0]}%: {accepted[1]}]")
            else:
                failures.append(f"{metric} {value:.1f}% below {TARGET_PERCENT:.0f}%"
                                + (f" and the accepted {accepted[0]}%" if accepted else ""))

        # Cover points of the test plan
        for _, (name, path, kind, match) in read_table(
                os.path.join(args.config, "cover_points.tsv"), 4):
            try:
                hit, where = check_cover_point(name, path, kind, match, files, covers)
            except CoverageError as error:
                failures.append(str(error))
                continue
            if hit:
                say(f"cover {name}: hit" + (" (listed as a known miss, remove it)" if name in known else ""))
            elif name in known:
                say(f"cover {name}: not hit at {where} [known issue: {known[name][1]}]")
            else:
                failures.append(f"cover point {name} not hit at {where}")
    except (CoverageError, OSError, ValueError, UnicodeDecodeError) as error:
        failures.append(str(error))

    for failure in failures[1:]:
        say(f"error: {failure}")
    say(f"FAIL coverage: {failures[0]}" if failures else "PASS coverage")
    with open(report_path, "w") as out:
        out.write("\n".join(report) + "\n")
    return 1 if failures else 0


def check_cover_point(name, path, kind, match, files, covers):
    if kind in ("line", "taken") + TERNARY_ARMS:
        line = cover_point_lines(path, match)
        figures = files.get(path, Figures())
        if kind == "line":
            hit = bool(figures.lines.get(line))
        else:
            arms = [hit for (number, _, arm), (first, hit) in figures.arms.items()
                    if number == line and (arm == kind or (
                        kind == "taken" and arm in TAKEN_ARMS and first == line))]
            if not arms:
                raise CoverageError(f"cover point {name}: no {kind} arm at {path}:{line}")
            hit = any(arms)
        where = f"{path}:{line}"
    elif kind == "cover":
        found = [count for (file, _, label), count in covers.items()
                 if file == path and label.split(".")[-1] == match]
        hit = bool(found) and max(found) > 0
        where = f"{path} {match}" + ("" if found else " (no such cover property)")
    else:
        raise CoverageError(f"cover point {name}: unknown kind {kind}")
    return hit, where


def prefix_keys(name, figures):
    """Figures keyed by file as well, for sums over several files."""
    prefixed = Figures()
    prefixed.lines = {(name, key): hit for key, hit in figures.lines.items()}
    prefixed.branches = {(name, key): hit for key, hit in figures.branches.items()}
    return prefixed


if __name__ == "__main__":
    sys.exit(main())
