#!/usr/bin/env python3
# ============================================================================
# accuracy.py
# Runs the accuracy simulations and judges their figures
# ============================================================================

import argparse
import math
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "theory"))
import crb  # noqa: E402

SAMPLE_RATE_HZ = 7.68e6
REC_FREQ_UNIT = 2.0 ** -40
NCO_UNIT = 2.0 ** -32
PHASE_UNIT = 2.0 ** -16
FULL_SCALE_DB = 20 * math.log10(32767.0)
LEVEL_UNITS_PER_DB = 64.0

# Requirements
UC1_TRIALS = 200
UC1_CRB_RATIO = 1.15
UC1_MODEL_MARGIN = 0.05
UC2_RMS_CHIP = 1.0 / 64
UC2_RAY_CHIP = 1.0 / 128
UC4_BAND_DB = 0.25
UC4_SETTLE_S = 500e-6
UC4_MEAN_DB = 0.05
UC4_BLOCKS_LOG2 = [7, 8, 9, 10]
UC4_INTERVAL_SAMPLES = 32 * 512

# Corners
UNWRAP_CRB_MULTIPLE = 5.0
UNWRAP_PEAK_TURNS = 0.45
CORNER_PHASE_CHIP = 1.0 / 64
MODEL_PHASE_CHIP = 1.0 / 512

DOPPLER_CHANNELS = 16
RUN_SIZE = 32
RUN_TIMEOUT_S = 3600
CYCLES_PER_SAMPLE = 1.2


# ============================================================================
# Runs
# ============================================================================

class Run:
    def __init__(self, name, build, test, first=0, count=RUN_SIZE, samples=120000, extra=()):
        self.name = name
        self.build = build
        self.test = test
        self.first = first
        self.count = count
        self.cycles = int(samples * count * CYCLES_PER_SAMPLE) + 200000
        self.extra = list(extra)
        self.result = "FAIL {}: not run".format(name)


def trial_runs(prefix, build, test, trials, samples):
    return [Run(f"{prefix}_{first // RUN_SIZE}", build, test, first, min(RUN_SIZE, trials - first), samples)
            for first in range(0, trials, RUN_SIZE)]


def plan(target):
    if target == "uc1":
        return trial_runs("uc1", "default", "uc1", UC1_TRIALS, 110000)
    if target == "uc1_open":
        return trial_runs("uc1_open", "open", "uc1", UC1_TRIALS, 110000)
    if target == "uc2":
        return trial_runs("uc2", "default", "uc2", UC1_TRIALS, 110000) + [
            Run("uc2_tworay", "default", "tworay", samples=190000)]
    if target == "uc4":
        return [Run(f"uc4_l{1 << log2}", "default", "uc4", samples=150000, extra=[f"+block_log2={log2}"])
                for log2 in UC4_BLOCKS_LOG2]
    if target == "corners":
        return [Run("corner_unwrap", "open", "unwrap", samples=190000),
                Run("corner_wrap", "default", "wrap", samples=190000),
                Run("corner_doppler", "default", "doppler", count=DOPPLER_CHANNELS, samples=500000)]
    raise SystemExit(f"no accuracy target {target}")


def execute(run, sims, out_dir, seed, plusargs=()):
    log = out_dir / f"{run.name}.log"
    out = out_dir / f"{run.name}.out"
    command = [str(sims[run.build]), f"+test={run.test}", f"+testname={run.name}", f"+seed={seed}",
               f"+verilator+seed+{seed}", f"+first={run.first}", f"+count={run.count}",
               f"+cycles={run.cycles}", f"+log={log}"] + run.extra + list(plusargs)
    try:
        with open(out, "w") as handle:
            status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=RUN_TIMEOUT_S,
                                    cwd=ROOT).returncode
        lines = [line for line in out.read_text().splitlines() if re.match(r"^(PASS|FAIL) ", line)]
        if len(lines) == 1:
            run.result = lines[0]
        else:
            run.result = f"FAIL {run.name}: exit {status}, {len(lines)} result lines"
    except subprocess.TimeoutExpired:
        run.result = f"FAIL {run.name}: killed after {RUN_TIMEOUT_S} s"
    print(run.result, flush=True)
    return run


# ============================================================================
# Log parsing
# ============================================================================

def parse_fields(line):
    fields = {}
    for token in line.split()[1:]:
        key, _, value = token.partition("=")
        try:
            fields[key] = float(value) if re.search(r"[.eE]|nan|inf", value) else int(value)
        except ValueError:
            fields[key] = value
    return fields


def read_logs(out_dir, runs, kind):
    rows = []
    for run in runs:
        path = out_dir / f"{run.name}.log"
        if not path.exists():
            continue
        for line in path.read_text().splitlines():
            if line.startswith(kind + " "):
                rows.append(parse_fields(line))
    return rows


def circular(value, period):
    return (value + period / 2) % period - period / 2


def freq_error_hz(raw, carrier_hz):
    return raw * REC_FREQ_UNIT * SAMPLE_RATE_HZ - carrier_hz


def design_phase_error(row):
    return circular(row["d_phase"] * PHASE_UNIT - row["d_true"], row["period"])


def model_phase_error(row):
    return circular(row["m_phase"] - row["m_true"], row["period"])


def rms(values):
    values = np.asarray(values, dtype=float)
    return float(np.sqrt(np.mean(values ** 2))) if values.size else float("nan")


# Residual rotation over the interval: record frequency less the NCO in force
def residual_hz(row):
    nco = row["nco"] + row["m_fll"]
    return (row["m_freq"] / 256.0 - nco) * NCO_UNIT * SAMPLE_RATE_HZ


def complete(rows):
    return [row for row in rows if row["outcome"] == "done" and "d_freq" in row and "m_freq" in row]


# ============================================================================
# Judgements
# ============================================================================

class Verdict:
    def __init__(self, target):
        self.target = target
        self.lines = []
        self.failed = False

    def figure(self, name, measured, requirement, passed):
        status = "PASS" if passed else "FAIL"
        self.failed |= not passed
        self.lines.append(f"{self.target:<11s} {name:<38s} {measured:<40s} {requirement:<22s} {status}")

    def note(self, text):
        print(f"  {text}")


def judge_runs(verdict, runs):
    failed = [run for run in runs if not run.result.startswith("PASS ")]
    verdict.figure("runs clean against the model", f"{len(runs) - len(failed)} of {len(runs)}",
                   "all", not failed)
    for run in failed:
        verdict.note(run.result)


def judge_trials(verdict, rows, expected):
    done = complete(rows)
    trials = {row["trial"] for row in done}
    verdict.figure("trials measured", f"{len(trials)} of {expected}", f"{expected}", len(trials) == expected)
    for row in rows:
        if row not in done:
            verdict.note(f"trial {row['trial']} ch {row['ch']} interval {row['interval']}: "
                         f"{row['outcome']}, design record {'d_freq' in row}, model record {'m_freq' in row}")
    return done


def judge_frequency(verdict, rows):
    design = np.array([freq_error_hz(row["d_freq"], row["carrier"]) for row in rows])
    model = np.array([freq_error_hz(row["m_freq"], row["carrier"]) for row in rows])
    snr = np.array([crb.segment_snr(row["ecn0"], residual_hz(row)) for row in rows])
    bounds = np.array([crb.freq_crb_segments_hz(value, row["n"]) for value, row in zip(snr, rows)])
    bound = rms(bounds)
    design_rms = rms(design)
    model_rms = rms(model)
    ratio = design_rms / bound
    verdict.figure("frequency RMS error / CRB", f"{design_rms:.3f} Hz = {ratio:.3f} x {bound:.3f} Hz",
                   f"<= {UC1_CRB_RATIO:.2f} x CRB", ratio <= UC1_CRB_RATIO)
    verdict.figure("frequency RMS, design / model", f"{design_rms:.3f} / {model_rms:.3f} Hz = "
                   f"{design_rms / model_rms:.4f}", f"1 +- {UC1_MODEL_MARGIN:.2f}",
                   abs(design_rms / model_rms - 1) <= UC1_MODEL_MARGIN)
    worst = int(np.argmax(np.abs(design - model)))
    row = rows[worst]
    verdict.note(f"mean error {np.mean(design):+.3f} Hz (model {np.mean(model):+.3f} Hz), "
                 f"largest |design - model| {abs(design[worst] - model[worst]):.4f} Hz "
                 f"(trial {row['trial']}, ch {row['ch']}, S_ref {row['d_sref']})")
    verdict.note(f"segment SNR {10 * math.log10(np.mean(snr)):.2f} dB on average, "
                 f"largest |error| / CRB {np.max(np.abs(design) / bounds):.2f}")


def judge_code_phase(verdict, rows):
    design = np.array([design_phase_error(row) for row in rows])
    model = np.array([model_phase_error(row) for row in rows])
    design_rms = rms(design)
    verdict.figure("code phase RMS error", f"{design_rms:.5f} chip = 1/{1 / design_rms:.1f}",
                   "<= 1/64 chip", design_rms <= UC2_RMS_CHIP)
    fractions = np.array([row["delay"] % 1.0 for row in rows])
    bins = np.floor(fractions * 8).astype(int)
    bias = [np.mean(design[bins == b]) for b in range(8) if np.any(bins == b)]
    verdict.note(f"mean {np.mean(design):+.5f} chip, model RMS {rms(model):.5f} chip, "
                 f"mean per eighth of a chip of delay from {min(bias):+.5f} to {max(bias):+.5f}")


def judge_two_ray(verdict, rows):
    differences = np.array([circular(design_phase_error(row) - model_phase_error(row), row["period"])
                            for row in rows])
    worst = int(np.argmax(np.abs(differences)))
    row = rows[worst]
    verdict.figure("two-ray |design - model| code phase", f"{abs(differences[worst]):.5f} chip "
                   f"in {len(rows)} records", "<= 1/128 chip", abs(differences[worst]) <= UC2_RAY_CHIP)
    verdict.note(f"worst: trial {row['trial']} ch {row['ch']} interval {row['interval']} S_ref {row['d_sref']}, "
                 f"model {row['m_phase']:.5f}, design {row['d_phase'] * PHASE_UNIT:.5f} chip; "
                 f"two-ray RMS against the first ray {rms([model_phase_error(r) for r in rows]):.4f} chip")


# ============================================================================
# Level steps
# ============================================================================

def output_error_db(channel, gains, start, stop):
    """Output power less the setpoint, dB, per sample of [start, stop)."""
    index = np.arange(start, stop)
    level = np.full(index.size, channel["level"])
    level[(index >= channel["step_up"]) & (index < channel["step_down"])] += 30.0
    gain = np.zeros(index.size)
    for at, value in gains:
        gain[index >= at] = value
    return index, FULL_SCALE_DB + level + gain - channel["setpoint"] / LEVEL_UNITS_PER_DB


def worst_of(settles, directions, direction):
    return max(t for t, d in zip(settles, directions) if d == direction) / SAMPLE_RATE_HZ * 1e6


# Records whose code or frequency lock flag is clear after a record that had it set
def falling_locks(rec_rows):
    falling = []
    for channel in sorted({r["ch"] for r in rec_rows}):
        records = sorted((r for r in rec_rows if r["ch"] == channel), key=lambda r: r["interval"])
        for before, after in zip(records, records[1:]):
            if (before["code_lock"] and not after["code_lock"]) or (before["freq_lock"] and not after["freq_lock"]):
                falling.append(after)
    return falling


def judge_level(verdict, rows, gain_rows, rec_rows, block):
    settles = []
    directions = []
    means = []
    weights = []
    outside = []
    for channel in rows:
        gains = [(g["index"], g["db"]) for g in gain_rows if g["ch"] == channel["ch"]]
        edges = [(channel["step_up"], channel["step_down"]), (channel["step_down"], channel["end"])]
        for step, stop in edges:
            index, error = output_error_db(channel, gains, step, stop)
            inside = np.nonzero(np.abs(error) <= UC4_BAND_DB)[0]
            settles.append(index[inside[0]] - step if inside.size else stop - step)
            directions.append("up" if step == channel["step_up"] else "down")
            steady = index >= (step + stop) // 2
            means.append(float(np.mean(error[steady])))
            weights.append(int(np.sum(steady)))
            outside.append(float(np.mean(np.abs(error[steady]) > UC4_BAND_DB)))
    worst_settle = max(settles) / SAMPLE_RATE_HZ
    mean_error = float(np.average(means, weights=weights))
    name = f"L={block}"
    verdict.figure(f"{name} settling after +-30 dB, worst", f"{worst_settle * 1e6:.1f} us", "<= 500 us",
                   worst_settle <= UC4_SETTLE_S)
    verdict.figure(f"{name} mean steady error", f"{mean_error:+.4f} dB", "|error| <= 0.05 dB",
                   abs(mean_error) <= UC4_MEAN_DB)
    lost = sum(channel["lost"] for channel in rows) + sum(channel["outcome"] != "done" for channel in rows)
    first_step = {channel["ch"]: channel["step_up"] - UC4_INTERVAL_SAMPLES // 2 for channel in rows}
    falling = falling_locks(rec_rows)
    unlocked = [r for r in falling if r["sref"] >= first_step[r["ch"]]]
    if len(falling) > len(unlocked):
        verdict.note(f"{name}: {len(falling) - len(unlocked)} lock flags falling before the first step")
    verdict.figure(f"{name} loops losing lock", f"{lost} lock lost, {len(unlocked)} lock flags falling",
                   "none", lost == 0 and not unlocked)
    verdict.note(f"{name}: per-channel mean from {min(means):+.3f} to {max(means):+.3f} dB, "
                 f"{100 * np.mean(outside):.1f}% of steady samples outside 0.25 dB, "
                 f"{sum(not r['freq_lock'] for r in rec_rows)} records without frequency lock, "
                 f"settling up {worst_of(settles, directions, 'up'):.0f} us and down "
                 f"{worst_of(settles, directions, 'down'):.0f} us at worst, "
                 f"{len(rec_rows)} track records")
    for r in unlocked[:5]:
        verdict.note(f"{name}: ch {r['ch']} interval {r['interval']} S_ref {r['sref']} "
                     f"code lock {r['code_lock']} frequency lock {r['freq_lock']}")


# ============================================================================
# Targets
# ============================================================================

def evaluate(target, runs, out_dir):
    verdict = Verdict(target)
    judge_runs(verdict, runs)
    if target in ("uc1", "uc1_open"):
        rows = judge_trials(verdict, read_logs(out_dir, runs, "trial"), UC1_TRIALS)
        if rows:
            judge_frequency(verdict, rows)
    elif target == "uc2":
        single = [run for run in runs if run.test == "uc2"]
        rows = judge_trials(verdict, read_logs(out_dir, single, "trial"), UC1_TRIALS)
        if rows:
            judge_code_phase(verdict, rows)
        two_ray = complete(read_logs(out_dir, [run for run in runs if run.test == "tworay"], "trial"))
        if two_ray:
            judge_two_ray(verdict, two_ray)
        else:
            verdict.figure("two-ray |design - model| code phase", "no records", "<= 1/128 chip", False)
    elif target == "uc4":
        for run in runs:
            rows = read_logs(out_dir, [run], "agc")
            if not rows:
                verdict.figure(f"{run.name} level steps", "no log", "", False)
                continue
            judge_level(verdict, rows, read_logs(out_dir, [run], "gain"), read_logs(out_dir, [run], "rec"),
                        rows[0]["block"])
    elif target == "corners":
        judge_corners(verdict, runs, out_dir)
    return verdict


def judge_corners(verdict, runs, out_dir):
    by_test = {run.test: run for run in runs}

    # Unwrap near the tracker's limit, open loop
    rows = read_logs(out_dir, [by_test["unwrap"]], "trial")
    done = complete(rows)
    errors = np.array([freq_error_hz(row["d_freq"], row["carrier"]) for row in done])
    bounds = np.array([crb.freq_crb_segments_hz(crb.segment_snr(row["ecn0"], row["carrier"]), row["n"])
                       for row in done])
    peak = max((row["unwrap_peak"] for row in done), default=0.0)
    ok = len(done) == len(rows) and bool(done) and np.all(np.abs(errors) <= UNWRAP_CRB_MULTIPLE * bounds)
    worst = float(np.max(np.abs(errors) / bounds)) if done else float("nan")
    verdict.figure("unwrap: worst |error| / CRB", f"{worst:.2f} in {len(done)} of {len(rows)} records",
                   f"<= {UNWRAP_CRB_MULTIPLE:.0f}, no slip", ok)
    verdict.figure("unwrap: largest residual reached", f"{peak:.4f} turn", f">= {UNWRAP_PEAK_TURNS} turn",
                   peak >= UNWRAP_PEAK_TURNS)
    if done:
        rotations = [abs(row["carrier"]) * crb.SEGMENT_CHIPS / crb.CHIP_RATE_HZ for row in done]
        verdict.note(f"unwrap: rotations {min(rotations):.3f} to {max(rotations):.3f} turn per segment")

    # Truncated periods and drift, against truth and the model
    for test, label in (("wrap", "period wrap"), ("doppler", "code Doppler")):
        rows = read_logs(out_dir, [by_test[test]], "trial")
        done = complete(rows)
        errors = np.array([design_phase_error(row) for row in done])
        model_worst = max((abs(model_phase_error(row)) for row in done), default=float("nan"))
        against_model = np.array([circular(design_phase_error(row) - model_phase_error(row), row["period"])
                                  for row in done])
        worst = float(np.max(np.abs(errors))) if done else float("nan")
        ok = bool(done) and len(done) == len(rows) and worst <= CORNER_PHASE_CHIP
        verdict.figure(f"{label}: worst code phase error", f"{worst:.5f} chip (model {model_worst:.5f})",
                       "<= 1/64 chip", ok)
        verdict.note(f"{label}: {len(done)} of {len(rows)} records measured")
        if done:
            far = int(np.argmax(np.abs(errors)))
            row = done[far]
            verdict.figure(f"{label}: worst |design - model|", f"{np.max(np.abs(against_model)):.5f} chip",
                           "<= 1/512 chip", float(np.max(np.abs(against_model))) <= MODEL_PHASE_CHIP)
            verdict.note(f"{label}: RMS {rms(errors):.5f} chip, worst trial {row['trial']} ch {row['ch']} "
                         f"interval {row['interval']} period {row['period']} doppler {row['doppler']:g}")


# ============================================================================
# Results file
# ============================================================================

def record(verdict, results):
    kept = []
    if results.exists():
        kept = [line for line in results.read_text().splitlines() if not line.startswith(verdict.target + " ")]
    results.parent.mkdir(parents=True, exist_ok=True)
    results.write_text("\n".join(kept + verdict.lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Accuracy runs against the requirements")
    parser.add_argument("target", choices=["uc1", "uc1_open", "uc2", "uc4", "corners"])
    parser.add_argument("--sim-default", type=Path, required=True)
    parser.add_argument("--sim-open", type=Path, required=True)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "accuracy")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--evaluate-only", action="store_true")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="extra plusarg for every run, for example +dll_kp=2048")
    args = parser.parse_args()

    out_dir = args.out / args.target
    out_dir.mkdir(parents=True, exist_ok=True)
    runs = plan(args.target)
    sims = {"default": args.sim_default.resolve(), "open": args.sim_open.resolve()}
    if args.evaluate_only:
        for run in runs:
            out = out_dir / f"{run.name}.out"
            lines = [line for line in out.read_text().splitlines()
                     if re.match(r"^(PASS|FAIL) ", line)] if out.exists() else []
            run.result = lines[0] if len(lines) == 1 else f"FAIL {run.name}: no result"
    else:
        for name, path in sims.items():
            if any(run.build == name for run in runs) and not path.exists():
                raise SystemExit(f"FAIL {args.target}: no simulator {path}")
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            runs = list(pool.map(lambda run: execute(run, sims, out_dir, args.seed, args.plusarg), runs))

    verdict = evaluate(args.target, runs, out_dir)
    for line in verdict.lines:
        print(line)
    record(verdict, args.out / "results.txt")
    print(f"{'FAIL' if verdict.failed else 'PASS'} {args.target}")
    return 1 if verdict.failed else 0


if __name__ == "__main__":
    sys.exit(main())
