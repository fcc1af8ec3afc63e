#!/usr/bin/env python3
# ============================================================================
# acquisition.py
# Runs the use case 3 trials and judges them
# ============================================================================

import argparse
import concurrent.futures
import math
import pathlib
import subprocess
import sys

from scipy import stats

TRIALS = 100
CHUNK = 50
ACQUIRED_MIN = 95
FALSE_ALARMS_MAX = 1
CLOCKS_PER_TRIAL = 200_000
CLOCKS_SPARE = 1_000_000
HIT_CHIPS = 0.5
DETECTION_MIN = ACQUIRED_MIN / TRIALS
FALSE_ALARM_MAX = FALSE_ALARMS_MAX / TRIALS
CONFIDENCE = 0.95


def parse_line(line):
    fields = {}
    for item in line.split()[1:]:
        if "=" in item:
            key, value = item.split("=", 1)
            fields[key] = value
    return fields


def run_chunk(sim, out, kind, seed, first, count, carrier):
    name = f"uc3_{kind}_{first}"
    log = out / f"{name}.log"
    command = [
        str(sim),
        f"+test={kind}",
        f"+testname={name}",
        f"+seed={seed}",
        f"+first={first}",
        f"+count={count}",
        f"+carrier_hz={carrier}",
        f"+cycles={count * CLOCKS_PER_TRIAL + CLOCKS_SPARE}",
        f"+log={log}",
    ]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    (out / f"{name}.out").write_text(result.stdout + result.stderr)
    finals = [
        line for line in result.stdout.splitlines() if line.startswith(("PASS ", "FAIL "))
    ]
    final = finals[-1] if finals else f"FAIL {name}: no result line (exit {result.returncode})"
    trials = []
    if log.exists():
        trials = [parse_line(line) for line in log.read_text().splitlines() if line.startswith("acq ")]
    return name, final, trials


def signed_error(trial):
    period = float(trial["period"])
    error = float(trial["estimate"]) - float(trial["truth"])
    return error - period * math.floor(error / period + 0.5)


# Clopper-Pearson interval of a binomial proportion
def exact_interval(successes, trials):
    tail = (1 - CONFIDENCE) / 2
    low = stats.beta.ppf(tail, successes, trials - successes + 1) if successes > 0 else 0.0
    high = stats.beta.ppf(1 - tail, successes + 1, trials - successes) if successes < trials else 1.0
    return low, high


def proportion(label, successes, trials):
    low, high = exact_interval(successes, trials)
    return (f"{label} {successes} of {trials} = {successes / trials:.4f}, "
            f"95% Clopper-Pearson {low:.4f} to {high:.4f}")


def main():
    parser = argparse.ArgumentParser(description="Use case 3 acquisition trials")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=TRIALS)
    parser.add_argument("--carrier", type=float, default=0.0)
    parser.add_argument("--name", default="uc3")
    parser.add_argument("--chunk", type=int, default=CHUNK)
    parser.add_argument("--from-logs", action="store_true",
                        help="judge the trial logs already in --out without running")
    parser.add_argument("--long", action="store_true",
                        help="judge probabilities with intervals instead of counts of 100")
    args = parser.parse_args()
    tag = args.name

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    sim = pathlib.Path(args.sim)
    if not sim.exists() and not args.from_logs:
        print(f"FAIL {tag}: no simulator at {sim}")
        return 1

    # Chunks of both kinds, interleaved so that the two finish together
    chunks = []
    for first in range(0, args.trials, args.chunk):
        for kind in ("signal", "noise"):
            chunks.append((kind, first, min(args.chunk, args.trials - first)))
    finals = []
    signal = []
    noise = []
    if args.from_logs:
        # Lines of a chunk still running may be cut short, so only whole ones count
        for kind, first, count in chunks:
            log = out / f"uc3_{kind}_{first}.log"
            lines = log.read_text().splitlines() if log.exists() else []
            trials = [parse_line(line) for line in lines
                      if line.startswith("acq ") and " distance=" in line]
            finals.append(f"{'PASS' if len(trials) == count else 'FAIL'} uc3_{kind}_{first}: "
                          f"{len(trials)} of {count} trials in the log")
            (signal if kind == "signal" else noise).extend(trials)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [
                pool.submit(run_chunk, sim, out, kind, args.seed, first, count, args.carrier)
                for kind, first, count in chunks
            ]
            for future in futures:
                name, final, trials = future.result()
                finals.append(final)
                for trial in trials:
                    (signal if trial["kind"] == "signal" else noise).append(trial)

    # Counts against the targets
    acquired = sum(1 for trial in signal if trial["outcome"] == "hit")
    alarms = sum(1 for trial in noise if trial["outcome"] == "false_alarm")
    runs_clean = all(final.startswith("PASS ") for final in finals)
    complete = len(signal) == args.trials and len(noise) == args.trials
    if args.long:
        acquired_ok = complete and acquired >= DETECTION_MIN * args.trials
        alarms_ok = complete and alarms <= FALSE_ALARM_MAX * args.trials
        acquired_target = f"target at least {DETECTION_MIN:.2f}"
        alarms_target = f"target at most {FALSE_ALARM_MAX:.2f}"
    else:
        acquired_ok = complete and acquired >= ACQUIRED_MIN
        alarms_ok = complete and alarms <= FALSE_ALARMS_MAX
        acquired_target = f"target at least {ACQUIRED_MIN}"
        alarms_target = f"target at most {FALSE_ALARMS_MAX}"

    lines = []
    carrier = f"carrier within +-{args.carrier:g} Hz" if args.carrier else "carrier 0 Hz"
    lines.append(
        f"{tag} seed {args.seed}, {carrier}: "
        f"{acquired} of {len(signal)} trials acquired in one dwell "
        f"({acquired_target}) {'PASS' if acquired_ok else 'FAIL'}"
    )
    lines.append(
        f"{tag} seed {args.seed}: {alarms} false alarms in {len(noise)} noise-only searches "
        f"({alarms_target}) {'PASS' if alarms_ok else 'FAIL'}"
    )

    # Probabilities with their intervals
    detected = [trial for trial in signal if trial["detected"] == "1"]
    if signal and noise:
        lines.append(f"{tag} seed {args.seed}: " + proportion("acquired", acquired, len(signal)))
        lines.append(f"{tag} seed {args.seed}: " + proportion("detected", len(detected), len(signal)))
        lines.append(f"{tag} seed {args.seed}: " + proportion("false alarm", alarms, len(noise)))
    if args.carrier and signal:
        edges = [0.0, args.carrier / 2, args.carrier]
        for low, high in zip(edges[:-1], edges[1:]):
            part = [trial for trial in signal if low <= abs(float(trial["carrier"])) <= high]
            hits = sum(1 for trial in part if trial["outcome"] == "hit")
            if part:
                lines.append(f"{tag} seed {args.seed}: carrier {low:g} to {high:g} Hz, " +
                             proportion("acquired", hits, len(part)))

    # Figures behind the counts
    if detected:
        errors = [signed_error(trial) for trial in detected]
        worst = max(abs(error) for error in errors)
        lines.append(
            f"{tag} seed {args.seed}: {len(detected)} detections, peak 0 error mean "
            f"{sum(errors) / len(errors):+.4f} chip, worst {worst:.4f} chip"
        )
    for label, trials in (("signal", signal), ("noise", noise)):
        if trials:
            values = sorted(float(trial["statistic"]) for trial in trials)
            lines.append(
                f"{tag} seed {args.seed}: {label} E0 x cells / noise sum, min {values[0]:.3f}, "
                f"median {values[len(values) // 2]:.3f}, max {values[-1]:.3f} (threshold 2.578)"
            )
    for trial in signal:
        if trial["outcome"] != "hit":
            lines.append(
                f"{tag} miss: seed {trial['seed']} trial {trial['trial']} ch {trial['ch']}, "
                f"carrier {trial['carrier']} Hz, "
                f"expected phase {trial['truth']} at S0 {trial['s0']}, seen detected "
                f"{trial['detected']} peak 0 at {trial['estimate']} "
                f"(statistic {trial['statistic']})"
            )
    for trial in noise:
        if trial["outcome"] == "false_alarm":
            lines.append(
                f"{tag} false alarm: seed {trial['seed']} trial {trial['trial']} ch {trial['ch']}, "
                f"statistic {trial['statistic']}"
            )
    lines.extend(f"{tag} run: {final}" for final in finals)

    print("\n".join(lines))
    with open(out / "results.txt", "a", encoding="utf-8") as results:
        results.write("\n".join(lines) + "\n")
    status = acquired_ok and alarms_ok and runs_clean
    print(f"{'PASS' if status else 'FAIL'} {tag}")
    return 0 if status else 1


if __name__ == "__main__":
    sys.exit(main())
