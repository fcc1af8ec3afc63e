#!/usr/bin/env python3
# ============================================================================
# check_model.py
# Reference model's estimators against theory
# ============================================================================

# Reads the trial logs of the accuracy runs and compares the model's own
# records, not the design's, with the bounds of crb.py.

import argparse
import math
import sys
from pathlib import Path

import numpy as np
from scipy import special

import crb

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "accuracy"))
import accuracy  # noqa: E402

FULL_SCALE_POWER = 32767.0 ** 2
MAG_UNIT = 2048.0
HALF_SPACING = 1 / 8

# Agreement with theory
FREQ_RATIO_LOW = 0.85
FREQ_RATIO_HIGH = 1.15
MAG_MARGIN = 0.03
CODE_MARGIN = 0.15
CODE_MC_TRIALS_SEED = 11


# ============================================================================
# Prompt magnitude
# ============================================================================

def rician_mean(nu, sigma):
    """Mean of |nu + n| for complex Gaussian n of variance sigma^2 per component."""
    x = nu ** 2 / (4 * sigma ** 2)
    laguerre = (1 + 2 * x) * special.ive(0, x) + 2 * x * special.ive(1, x)
    return sigma * math.sqrt(math.pi / 2) * laguerre


def predicted_magnitude(row):
    """Mean |P| of a single-ray trial in record units."""
    ecn0 = 10 ** (row["ecn0"] / 10)
    ray_power = FULL_SCALE_POWER * 10 ** (row["level"] / 10) / (1 + 1 / ecn0)
    amplitude = math.sqrt(ray_power / 2)
    turns = accuracy.residual_hz(row) * crb.SEGMENT_CHIPS / crb.CHIP_RATE_HZ
    nu = crb.SEGMENT_CHIPS * 2 * amplitude * crb.rrc(0.0) * abs(np.sinc(turns)) / MAG_UNIT
    chip_variance = 2 * ray_power / ecn0 + 4 * amplitude ** 2 * crb.prompt_isi_power()
    sigma = math.sqrt(crb.SEGMENT_CHIPS * chip_variance / 2) / MAG_UNIT
    return rician_mean(nu, sigma)


# ============================================================================
# Checks
# ============================================================================

def load(log_root, target):
    runs = accuracy.plan(target)
    rows = accuracy.read_logs(log_root / target, runs, "trial")
    return [row for row in rows if row["outcome"] == "done" and "m_freq" in row and not row["ray"]]


def check_frequency(rows, label, report):
    errors = np.array([accuracy.freq_error_hz(row["m_freq"], row["carrier"]) for row in rows])
    snr = np.array([crb.segment_snr(row["ecn0"], accuracy.residual_hz(row)) for row in rows])
    bound = accuracy.rms([crb.freq_crb_segments_hz(value, row["n"]) for value, row in zip(snr, rows)])
    ratio = accuracy.rms(errors) / bound
    report(f"{label} model frequency RMS / CRB", f"{accuracy.rms(errors):.3f} / {bound:.3f} Hz = {ratio:.3f}",
           f"{FREQ_RATIO_LOW} to {FREQ_RATIO_HIGH}", FREQ_RATIO_LOW <= ratio <= FREQ_RATIO_HIGH)

    # The bound assumes the segment SNR, which the prompt magnitudes show
    measured = np.mean([row["m_mag"] for row in rows])
    expected = np.mean([predicted_magnitude(row) for row in rows])
    report(f"{label} model mean |P| / theory", f"{measured:.2f} / {expected:.2f} = {measured / expected:.4f}",
           f"1 +- {MAG_MARGIN}", abs(measured / expected - 1) <= MAG_MARGIN)


def check_code_phase(rows, report):
    errors = np.array([accuracy.model_phase_error(row) for row in rows])
    ecn0_db = rows[0]["ecn0"]
    segments = rows[0]["n"]
    rng = np.random.default_rng(CODE_MC_TRIALS_SEED)
    predicted = crb.coherent_std_mc(ecn0_db, segments, HALF_SPACING, rng)
    bound = crb.sample_crb_chip(ecn0_db, segments)
    measured = accuracy.rms(errors)
    report("model code phase RMS / coherent theory", f"{measured:.5f} / {predicted:.5f} chip = "
           f"{measured / predicted:.3f}", f"1 +- {CODE_MARGIN}", abs(measured / predicted - 1) <= CODE_MARGIN)
    report("model code phase RMS / sample CRB", f"{measured:.5f} / {bound:.5f} chip = {measured / bound:.3f}",
           f">= {FREQ_RATIO_LOW}", measured / bound >= FREQ_RATIO_LOW)
    print(f"  model code phase mean {np.mean(errors):+.5f} chip over {len(errors)} trials")


def main():
    parser = argparse.ArgumentParser(description="Reference model against theory")
    parser.add_argument("--logs", type=Path, default=ROOT / "build" / "accuracy")
    args = parser.parse_args()

    verdict = accuracy.Verdict("check_model")
    found = 0
    for target, label in (("uc1", "uc1"), ("uc1_open", "uc1_open")):
        rows = load(args.logs, target)
        if rows:
            found += 1
            check_frequency(rows, label, verdict.figure)
    rows = load(args.logs, "uc2")
    if rows:
        found += 1
        check_code_phase(rows, verdict.figure)
    if found == 0:
        verdict.figure("trial logs", f"none under {args.logs}", "make uc1 uc2 first", False)

    for line in verdict.lines:
        print(line)
    accuracy.record(verdict, args.logs / "results.txt")
    print(f"{'FAIL' if verdict.failed else 'PASS'} check_model")
    return 1 if verdict.failed else 0


if __name__ == "__main__":
    sys.exit(main())
