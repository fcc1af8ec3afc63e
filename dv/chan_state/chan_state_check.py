#!/usr/bin/env python3
# ============================================================================
# chan_state_check.py
# Self-test of the channel state check
# ============================================================================

import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

import chan_state  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases", "chan_state")
SCRIPT = os.path.join(ROOT, "scripts", "chan_state.py")
ALLOWED = os.path.join(ROOT, "dv", "chan_state", "allowed.tsv")
UNLISTED = os.path.join(ROOT, "dv", "chan_state", "unlisted.tsv")
FLIST = "rtl/glj_top.f"
HEAD = "rtl/head/glj_head.sv"
PACKAGE = "rtl/pkg/glj_pkg.sv"
WORK = os.path.join(ROOT, "build", "chan_state", "check")


# ============================================================================
# Case inputs
# ============================================================================

def copy_with_change(source, target, change):
    with open(os.path.join(ROOT, source), encoding="utf-8") as handle:
        text = handle.read()
    new_text = change(text)
    if new_text == text:
        raise AssertionError(f"edit of {source} changed nothing")
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(new_text)


def swap_source(work, original, copy):
    """Top file list with one source replaced by its copy."""
    with open(os.path.join(ROOT, FLIST), encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if lines.count(original) != 1:
        raise AssertionError(f"{FLIST} does not name {original} once")
    lines[lines.index(original)] = copy
    flist = os.path.join(work, "sources.f")
    with open(flist, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return flist


def head_with(snippet):
    """glj_head with a case snippet placed before its endmodule."""
    def make(work):
        with open(os.path.join(CASES, snippet), encoding="utf-8") as handle:
            text = handle.read()
        copy = os.path.join(work, "glj_head.sv")

        def insert(source):
            position = source.rindex("endmodule")
            return source[:position] + text + "\n" + source[position:]
        copy_with_change(HEAD, copy, insert)
        return {"flist": swap_source(work, HEAD, copy)}
    return make


def allowed_with(extra_line):
    def make(work):
        allowed = os.path.join(work, "allowed.tsv")
        copy_with_change(ALLOWED, allowed, lambda text: text + extra_line + "\n")
        return {"allowed": allowed}
    return make


def head_broken(work):
    copy = os.path.join(work, "glj_head.sv")
    copy_with_change(HEAD, copy, lambda text: text.replace("logic                   sample_valid;",
                                                           "logic                   sample_valid"))
    return {"flist": swap_source(work, HEAD, copy)}


def package_unsized(work):
    copy = os.path.join(work, "glj_pkg.sv")
    copy_with_change(PACKAGE, copy, lambda text: text.replace("MAX_CHANNELS = 32;",
                                                              "MAX_CHANNELS = 16 * 2;"))
    return {"flist": swap_source(work, PACKAGE, copy)}


def allowed_without_first(work):
    allowed = os.path.join(work, "allowed.tsv")

    def drop(text):
        lines = text.splitlines(keepends=True)
        first = next(i for i, line in enumerate(lines) if not line.startswith("#"))
        return "".join(lines[:first] + lines[first + 1:])
    copy_with_change(ALLOWED, allowed, drop)
    return {"allowed": allowed}


def no_yosys(work):
    return {"path": work}


def silent_yosys(work):
    """A yosys that succeeds without writing its output."""
    tool = os.path.join(work, "yosys")
    with open(tool, "w", encoding="utf-8") as handle:
        handle.write("#!/bin/sh\nexit 0\n")
    os.chmod(tool, 0o755)
    return {"path": work + os.pathsep + os.environ.get("PATH", "")}


# Each failing case with the one failure line it must give
FAILING = {
    "extra reset flop array": (head_with("extra_flops.svh"),
                               "default: u_head.extra_count_r, 128 bits (array)"),
    "extra flags sized by the package": (head_with("extra_flags.svh"),
                                         "default: u_head.extra_seen_r, 32 bits (flops)"),
    "extra array without reset": (head_with("extra_array.svh"),
                                  "default: u_head.extra_table, 384 bits (array)"),
    "entry dropped from the allowlist": (allowed_without_first,
                                         "default: u_head.index_r, 1024 bits (flops)"),
    "stale allowlist entry": (allowed_with("u_head\textra_count_r\tglj_head\tSpare counter"),
                              "stale entry u_head extra_count_r"),
    "allowlist row outside the table": (allowed_with("u_track\tcount_r\tglj_track\tCounter"),
                                        "'glj_track' is no row of the specification table"),
    "unparsed allowlist line": (allowed_with("u_head\tcount_r"),
                                "expected 4 tab-separated fields"),
    "elaboration error": (head_broken, "elaboration of default_32 failed"),
    "package sizes not found": (package_unsized,
                                "glj_pkg.sv: expected one definition of MAX_CHANNELS, found 0"),
    "no yosys": (no_yosys, "yosys not found"),
    "yosys writes nothing": (silent_yosys, "elaboration of default_32 wrote no"),
}


# ============================================================================
# Runs
# ============================================================================

def run(work, flist=FLIST, allowed=ALLOWED, path=None):
    env = dict(os.environ)
    if path:
        env["PATH"] = path
    return subprocess.run(
        [sys.executable, SCRIPT, "--build", "default=", "--flist", flist,
         "--allowed", allowed, "--unlisted", UNLISTED, "--work", work],
        cwd=ROOT, env=env, capture_output=True, text=True, check=False)


def case_work(name):
    work = os.path.join(WORK, name.replace(" ", "_"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    return work


def reader_cases(storage):
    """Storage file faults given to the RTLIL reader directly."""
    with open(storage, encoding="utf-8") as handle:
        text = handle.read()
    cut = text.index("  cell $dff")
    edits = {
        "unparsed storage line": (text.replace("\n  cell $dff", "\n  process $p\n  cell $dff", 1),
                                  "unparsed line 'process $p'"),
        "storage cut inside a cell": (text[:text.index("connect \\Q", cut)],
                                      "file ends inside a cell"),
        "storage without cells": (text[:cut] + "end\n", "no storage cell"),
        "unknown storage cell": (text.replace("  cell $dff", "  cell $dffsr2", 1),
                                 "unexpected cell type $dffsr2"),
    }
    results = []
    for name, (edited, expected) in edits.items():
        path = os.path.join(case_work(name), "storage.il")
        with open(path, "w", encoding="utf-8") as handle:
            handle.write(edited)
        try:
            chan_state.parse_rtlil(path)
            results.append((name, False, "accepted"))
        except chan_state.CheckError as error:
            results.append((name, expected in str(error), str(error).splitlines()[0]))
    try:
        chan_state.parse_rtlil(os.path.join(WORK, "missing.il"))
        results.append(("missing storage file", False, "accepted"))
    except chan_state.CheckError as error:
        results.append(("missing storage file", "missing storage file" in str(error), str(error)))
    return results


def main():
    failed = 0
    passed = 0

    work = case_work("good")
    result = run(work)
    good = result.returncode == 0 and "PASS chan-state" in result.stdout
    print(f"{'ok  ' if good else 'FAIL'}  good design passes")
    if not good:
        print(result.stdout + result.stderr)
    passed += good
    failed += not good

    for name, (make, expected) in FAILING.items():
        case = case_work(name)
        options = make(case)
        result = run(case, flist=options.get("flist", FLIST),
                     allowed=options.get("allowed", ALLOWED), path=options.get("path"))
        lines = [line for line in result.stdout.splitlines() if line.startswith("FAIL chan-state:")]
        caught = result.returncode != 0 and len(lines) == 1 and expected in lines[0]
        print(f"{'ok  ' if caught else 'FAIL'}  {name}: "
              f"{lines[0] if lines else 'exit ' + str(result.returncode)}")
        if not caught:
            print(result.stdout + result.stderr)
        passed += caught
        failed += not caught

    storage = os.path.join(work, "default_32.il")
    if os.path.isfile(storage):
        for name, caught, message in reader_cases(storage):
            print(f"{'ok  ' if caught else 'FAIL'}  {name}: {message}")
            passed += caught
            failed += not caught
    else:
        print(f"FAIL  reader cases: no {storage} from the good run")
        failed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
