#!/usr/bin/env python3
# ============================================================================
# acq_theory.py
# Acquisition threshold, losses and detection probability
# ============================================================================

# Correlator SNRs are per 256-chip dump and referred to 256 Ec/N0. Offsets
# are true code phase less the hypothesis phase, in chips.

import argparse
import concurrent.futures
import math
import sys
from pathlib import Path

import numpy as np
from scipy import integrate, special, stats

sys.path.insert(0, str(Path(__file__).resolve().parent))
from crb import CHIP_RATE_HZ, PULSE_SPAN_CHIPS, SAMPLES_PER_CHIP, rc, rrc  # noqa: E402

# Search
WINDOW_CHIPS = 1024
BATCH_CELLS = 256
COHERENT_CHIPS = 256
DWELLS = 16
STRADDLE_SCALE = 19 / 64
THRESHOLD_REGISTER = 0x2940
THRESHOLD_FRACTION_BITS = 12
FALSE_ALARM_PER_SEARCH = 0.01

# Capture quantiser
AGC_SETPOINT = 4818
SETPOINT_UNITS_PER_DB = 64
QUANT_LOW = -8
QUANT_HIGH = 7
SHIFT_MAX = 15

# Use case 3 conditions
ECN0_DB = -20.0
LEVEL_DBFS = -15.0
FULL_SCALE = 32767.0
CARRIER_HZ = [0.0, 500.0, 1000.0, 1500.0, 2000.0]
SIMPSON_WEIGHTS = [1, 4, 2, 4, 1]
TRIALS = 100
ACQUIRED_MIN = 95
HIT_CHIPS = 0.5
QUARTER_CHIP = 0.25

HERMITE_ORDER = 40
MC_SEED = 3
MC_SEARCHES = 2000
MC_CHUNK = 50
MC_LAGS = 64
OFFSET_STEPS = 41
NOISE_LAGS = 12

# Sample-level Monte Carlo
CAPTURE_SAMPLES = 8192
DWELL_SAMPLES = 512
CORRELATION_FFT = 4096
SAMPLE_RATE_HZ = CHIP_RATE_HZ * SAMPLES_PER_CHIP
INPUT_FULL_SCALE = 32767
SINE_FRACTION_BITS = 17
NCO_SPAN_HZ = 1.0e6
SAMPLE_CHUNK = 25
SAMPLE_SEED = 11
NOISE_SEED_OFFSET = 1_000_000


def db(ratio):
    return 10 * math.log10(ratio)


# ============================================================================
# Threshold and false alarms
# ============================================================================

def cell_count(window):
    batches = math.ceil(2 * window / BATCH_CELLS)
    return 2 * window + 2 * window - batches


def threshold_figures():
    cells = cell_count(WINDOW_CHIPS)
    quantile = stats.gamma.isf(FALSE_ALARM_PER_SEARCH / cells, DWELLS, scale=1 / DWELLS)
    register = int(round(quantile * 2 ** THRESHOLD_FRACTION_BITS))
    threshold = THRESHOLD_REGISTER / 2 ** THRESHOLD_FRACTION_BITS
    per_cell = stats.gamma.sf(threshold, DWELLS, scale=1 / DWELLS)
    per_search = -math.expm1(cells * math.log1p(-per_cell))
    return cells, quantile, register, threshold, per_cell, per_search


# ============================================================================
# Correlator noise and signal
# ============================================================================

def sample_correlation(lag):
    """Noise correlation of samples lag apart (half-chips)."""
    return float(rc(lag / 2))


def correlator_correlation(lag, sample_corr=sample_correlation):
    """Noise correlation of correlators lag half-chips apart.

    Each chip covers two samples, so the replica of one correlator matches
    the replica of the other on lag u with weight 1 at u = 0 and 1/2 at
    u = +-1.
    """
    def weighted(m):
        return sample_corr(m) + 0.5 * (sample_corr(m + 1) + sample_corr(m - 1))
    return weighted(lag) / weighted(0)


def chip_gain(offset):
    """Mean correlator output per chip over the pilot amplitude."""
    return rrc(offset) + rrc(offset + 0.5)


def ordinary_snr(offset, ecn0):
    """Dump SNR of one correlator, white samples of unit SNR ecn0."""
    variance = 2 * (1 + sample_correlation(1))
    return ecn0 * COHERENT_CHIPS * chip_gain(offset) ** 2 / variance


def straddle_snr(offset, ecn0):
    """Dump SNR of a correlator and the next one, half a chip later."""
    variance = 2 * (1 + sample_correlation(1)) * 2 * (1 + correlator_correlation(1))
    mean = chip_gain(offset) + chip_gain(offset - 0.5)
    return ecn0 * COHERENT_CHIPS * mean ** 2 / variance


def straddle_noise_mean():
    """Mean noise energy of a scaled straddle cell over an ordinary cell."""
    return STRADDLE_SCALE * 2 * (1 + correlator_correlation(1))


# ============================================================================
# Quantisation
# ============================================================================

def capture_shift(setpoint):
    log2_sigma = setpoint / (SETPOINT_UNITS_PER_DB * 20 * math.log10(2)) - 0.5
    return min(SHIFT_MAX, max(0, math.floor(log2_sigma) - 1))


def quantiser_thresholds(sigma_steps):
    """Decision points of the 4-bit quantiser in units of sigma."""
    return (np.arange(QUANT_LOW, QUANT_HIGH) + 0.5) / sigma_steps


def quantiser_hermite(sigma_steps):
    """Hermite coefficients E[q(sigma z) He_n(z)] of the 4-bit quantiser.

    The quantiser is QUANT_LOW plus one step per decision point passed, and
    E[1(z >= t) He_n(z)] = He_(n-1)(t) phi(t).
    """
    points = quantiser_thresholds(sigma_steps)
    density = stats.norm.pdf(points)
    coefficients = [QUANT_LOW + np.sum(stats.norm.sf(points))]
    for n in range(1, HERMITE_ORDER):
        coefficients.append(np.sum(special.eval_hermitenorm(n - 1, points) * density))
    return np.array(coefficients)


def quantiser_variance(sigma_steps):
    points = quantiser_thresholds(sigma_steps)
    levels = np.arange(QUANT_LOW, QUANT_HIGH + 1)
    edges = np.concatenate(([-np.inf], points, [np.inf]))
    chances = np.diff(stats.norm.cdf(edges))
    mean = np.sum(levels * chances)
    return np.sum(levels ** 2 * chances) - mean ** 2


def quantised_correlation(coefficients, rho):
    """Autocovariance of quantised Gaussian samples with correlation rho."""
    n = np.arange(1, HERMITE_ORDER)
    return float(np.sum(coefficients[1:] ** 2 * rho ** n / special.factorial(n)))


def quantisation_loss(sigma_steps):
    coefficients = quantiser_hermite(sigma_steps)
    variance = quantiser_variance(sigma_steps)
    neighbour = quantised_correlation(coefficients, sample_correlation(1))
    gain = coefficients[1] ** 2 * (1 + sample_correlation(1)) / (variance + neighbour)
    return gain, coefficients[0]


# ============================================================================
# Detection
# ============================================================================

def cell_set(offset, ecn0):
    """SNR and noise mean of the cells around the true phase, within half a chip.

    Ordinary cells lie half a chip apart and straddles halfway between them.
    The best alignment of an ordinary cell is a quarter chip ahead of its
    hypothesis, so positions are taken at that point.
    """
    cells = []
    for hypothesis in (-1, 0, 1):
        local = offset - 0.5 * hypothesis
        cells.append((ordinary_snr(local, ecn0), 1.0, abs(local + 0.25)))
        cells.append((straddle_snr(local, ecn0), straddle_noise_mean(), abs(local)))
    return [(snr, mean) for snr, mean, distance in cells if distance < 0.5]


def cell_detection(snr, noise_mean, threshold, floor):
    """P(cell energy >= threshold x floor), 16 dumps noncoherent."""
    scale = noise_mean / (2 * DWELLS)
    return stats.ncx2.sf(threshold * floor / scale, 2 * DWELLS, 2 * DWELLS * snr)


def best_cell_acquisition(snr, noise_mean, threshold, floor, rivals):
    """Detection of one cell that is also larger than every noise cell."""
    scale = noise_mean / (2 * DWELLS)

    def density(energy):
        signal = stats.ncx2.pdf(energy / scale, 2 * DWELLS, 2 * DWELLS * snr) / scale
        noise = stats.gamma.cdf(energy / floor, DWELLS, scale=1 / DWELLS) ** rivals
        return signal * noise

    low = threshold * floor
    high = low + 40 * (1 + snr) * noise_mean
    value, _ = integrate.quad(density, low, high, limit=200)
    return value


def detection_figures(ecn0, loss, threshold, cells):
    offsets = np.linspace(-0.25, 0.25, OFFSET_STEPS)
    best = []
    union = []
    acquired = []
    floor = 1 + (cells - 2 * WINDOW_CHIPS) / cells * (straddle_noise_mean() - 1)
    for offset in offsets:
        candidates = [(snr * loss, mean) for snr, mean in cell_set(offset, ecn0)]
        chances = [cell_detection(snr, mean, threshold, floor) for snr, mean in candidates]
        top = int(np.argmax(chances))
        best.append(chances[top])
        union.append(1 - np.prod([1 - chance for chance in chances]))
        acquired.append(best_cell_acquisition(*candidates[top], threshold, floor,
                                              cells - len(candidates)))
    return np.mean(best), np.mean(union), np.mean(acquired)


# ============================================================================
# Monte Carlo of whole searches
# ============================================================================

def correlator_noise_shape(length):
    """Square root of the correlator noise spectrum along the hypotheses."""
    rho = np.zeros(length)
    for lag in range(MC_LAGS):
        rho[lag] = rho[-lag] = correlator_correlation(lag)
    return np.sqrt(np.clip(np.fft.fft(rho).real, 0.0, None))


def search_monte_carlo(rng, searches, pilot_snr):
    """Searches of one window with the pilot at a random offset, or noise alone.

    pilot_snr is 256 Ec/N0 with the losses, zero for noise alone. Correlators
    have unit noise variance. Returns per search the decision, the position of
    peak 0 less the true phase (chips) and E0 x cells / noise sum. Positions
    are the hypothesis phases, a quarter chip more for a straddle.
    """
    hypotheses = 2 * WINDOW_CHIPS
    length = 2 * hypotheses
    shape = correlator_noise_shape(length)
    threshold = THRESHOLD_REGISTER / 2 ** THRESHOLD_FRACTION_BITS
    batch_last = (np.arange(hypotheses - 1) % BATCH_CELLS) == BATCH_CELLS - 1
    straddle_used = ~batch_last
    detected = []
    errors = []
    statistic = []
    for first in range(0, searches, MC_CHUNK):
        count = min(MC_CHUNK, searches - first)
        white = (rng.standard_normal((count, DWELLS, length)) +
                 1j * rng.standard_normal((count, DWELLS, length))) / math.sqrt(2)
        noise = np.fft.ifft(np.fft.fft(white, axis=-1) * shape, axis=-1)[..., :hypotheses]

        # Pilot in the middle of the window, random offset and phase
        truth = hypotheses / 4 + rng.uniform(0.0, 0.5, count)
        phase = np.exp(2j * np.pi * rng.uniform(0.0, 1.0, count))
        offsets = truth[:, None] - 0.5 * np.arange(hypotheses)[None, :]
        near = np.abs(offsets) < 4
        gain = np.where(near, chip_gain(np.clip(offsets, -4, 4).ravel()).reshape(offsets.shape), 0.0)
        scale = math.sqrt(pilot_snr / (2 * (1 + sample_correlation(1))))
        correlators = noise + (scale * gain * phase[:, None])[:, None, :]

        ordinary = np.sum(np.abs(correlators) ** 2, axis=1)
        pairs = correlators[..., :-1] + correlators[..., 1:]
        straddle = STRADDLE_SCALE * np.sum(np.abs(pairs) ** 2, axis=1)[:, straddle_used]
        positions = np.concatenate((0.5 * np.arange(hypotheses),
                                    0.5 * np.arange(hypotheses - 1)[straddle_used] + 0.25))
        energies = np.concatenate((ordinary, straddle), axis=1)
        cells = energies.shape[1]
        peak = np.argmax(energies, axis=1)
        top = energies[np.arange(count), peak]
        ratio = top * cells / np.sum(energies, axis=1)
        detected.append(ratio >= threshold)
        errors.append(positions[peak] - truth)
        statistic.append(ratio)
    return np.concatenate(detected), np.concatenate(errors), np.concatenate(statistic)


# ============================================================================
# Monte Carlo of the samples
# ============================================================================

# Every fixed-point effect of the design, and the carrier offset, can be
# switched off one at a time. All configurations of a chunk see the same
# code, noise and pilot draws, so their differences are paired.
EFFECTS = ("carrier", "input", "derotation", "capture", "straddle_floor", "straddle_weight",
           "threshold")


def sample_configs(shift):
    design = {effect: True for effect in EFFECTS}
    ideal = {effect: False for effect in EFFECTS}
    ideal["carrier"] = True
    configs = [("design", dict(design, shift=shift)), ("ideal", dict(ideal, shift=shift))]
    for effect in EFFECTS:
        configs.append((f"design without {effect}", dict(design, shift=shift, **{effect: False})))
    for effect in EFFECTS[1:]:
        configs.append((f"ideal with {effect}", dict(ideal, shift=shift, **{effect: True})))
    for other in (shift - 1, shift + 1):
        configs.append((f"design with shift {other}", dict(design, shift=other)))
    configs.append(("design with step 2/3", dict(design, shift=shift, step=2 / 3)))
    return configs


def exact_threshold():
    return stats.gamma.isf(FALSE_ALARM_PER_SEARCH / cell_count(WINDOW_CHIPS), DWELLS,
                           scale=1 / DWELLS)


def ideal_straddle_scale():
    return 1 / (2 * (1 + correlator_correlation(1)))


def noise_taps():
    half = SAMPLES_PER_CHIP * PULSE_SPAN_CHIPS
    taps = rrc((np.arange(2 * half + 1) - half) / SAMPLES_PER_CHIP)
    return taps / math.sqrt(np.sum(taps ** 2))


def draw_chunk(seed, count, carrier_hz, signal_on):
    """Codes, pilots and noise of count searches, before any fixed-point step."""
    rng = np.random.default_rng(seed)
    chips = WINDOW_CHIPS + CAPTURE_SAMPLES // SAMPLES_PER_CHIP + 4 * PULSE_SPAN_CHIPS
    base = 2 * PULSE_SPAN_CHIPS
    code = ((1 - 2 * rng.integers(0, 2, (count, chips))) +
            1j * (1 - 2 * rng.integers(0, 2, (count, chips))))
    truth = rng.uniform(0.0, WINDOW_CHIPS - HIT_CHIPS, count)
    carrier = rng.uniform(-carrier_hz, carrier_hz, count)
    carrier_phase = rng.uniform(0.0, 2 * math.pi, count)
    nco_hz = rng.uniform(-NCO_SPAN_HZ, NCO_SPAN_HZ, count)
    nco_phase = rng.uniform(0.0, 1.0, count)

    # Pilot on the chips around each sample's code phase
    samples = np.arange(CAPTURE_SAMPLES)
    phase = truth[:, None] + samples[None, :] / SAMPLES_PER_CHIP
    pilot = np.zeros((count, CAPTURE_SAMPLES), dtype=complex)
    if signal_on:
        first = np.floor(phase).astype(int)
        for step in range(-PULSE_SPAN_CHIPS + 1, PULSE_SPAN_CHIPS + 1):
            index = first + step
            weight = rrc((phase - index).ravel()).reshape(phase.shape)
            pilot += weight * np.take_along_axis(code, index + base, axis=1)

    # White noise through the RRC, unit power per complex sample
    taps = noise_taps()
    extra = len(taps) - 1
    white = (rng.standard_normal((count, CAPTURE_SAMPLES + extra)) +
             1j * rng.standard_normal((count, CAPTURE_SAMPLES + extra))) / math.sqrt(2)
    size = CAPTURE_SAMPLES + 2 * extra
    noise = np.fft.ifft(np.fft.fft(white, size, axis=1) * np.fft.fft(taps, size),
                        axis=1)[:, extra:extra + CAPTURE_SAMPLES]

    # Replica half-chips of every dwell
    length = 2 * WINDOW_CHIPS + DWELL_SAMPLES
    replica = np.empty((count, DWELLS, length), dtype=complex)
    for dwell in range(DWELLS):
        half_chips = dwell * DWELL_SAMPLES + np.arange(length)
        replica[:, dwell, :] = code[:, half_chips // SAMPLES_PER_CHIP + base]
    replica_fft = np.fft.fft(replica, CORRELATION_FFT, axis=2)
    return {
        "truth": truth, "carrier": carrier, "carrier_phase": carrier_phase,
        "nco_hz": nco_hz, "nco_phase": nco_phase, "pilot": pilot, "noise": noise,
        "replica_fft": replica_fft,
    }


def round_half_away(values):
    return np.where(values >= 0, np.floor(values + 0.5), -np.floor(0.5 - values))


def channel_samples(draw, config):
    """Samples at glj_acq's input, scaled to input units."""
    total = INPUT_FULL_SCALE ** 2 * 10 ** (LEVEL_DBFS / 10)
    ecn0 = 10 ** (ECN0_DB / 10)
    first_ray = total / (1 + 1 / ecn0)
    samples = np.arange(CAPTURE_SAMPLES)
    pilot = draw["pilot"] * math.sqrt(first_ray / 2)
    if config["carrier"]:
        cycles = draw["carrier"][:, None] * samples[None, :] / SAMPLE_RATE_HZ
        pilot = pilot * np.exp(1j * (2 * math.pi * cycles + draw["carrier_phase"][:, None]))
    x = pilot + draw["noise"] * math.sqrt(first_ray / ecn0)

    # The channel ahead of an NCO at another frequency, then the derotation
    if config["derotation"]:
        turns = (draw["nco_phase"][:, None] +
                 draw["nco_hz"][:, None] * samples[None, :] / SAMPLE_RATE_HZ) % 1.0
        x = x * np.exp(2j * math.pi * turns)
    if config["input"]:
        x = (np.clip(round_half_away(x.real), -INPUT_FULL_SCALE, INPUT_FULL_SCALE) +
             1j * np.clip(round_half_away(x.imag), -INPUT_FULL_SCALE, INPUT_FULL_SCALE))
    if config["derotation"]:
        unit = 2 ** SINE_FRACTION_BITS
        cosine = np.round(unit * np.cos(2 * math.pi * turns))
        sine = np.round(unit * np.sin(2 * math.pi * turns))
        if config["input"]:
            real = np.floor((x.real * cosine + x.imag * sine + unit / 2) / unit)
            imag = np.floor((x.imag * cosine - x.real * sine + unit / 2) / unit)
        else:
            real = (x.real * cosine + x.imag * sine) / unit
            imag = (x.imag * cosine - x.real * sine) / unit
        x = real + 1j * imag
    return x


def capture(x, config):
    step = 2 ** config["shift"] * config.get("step", 1.0)
    if not config["capture"]:
        return x / step
    return (np.clip(np.floor(x.real / step + 0.5), QUANT_LOW, QUANT_HIGH) +
            1j * np.clip(np.floor(x.imag / step + 0.5), QUANT_LOW, QUANT_HIGH))


def search(draw, config, threshold_value, signal_on):
    """Correlators, energies, peak 0 and decision of every search of a chunk."""
    x = capture(channel_samples(draw, config), config)
    count = x.shape[0]
    hypotheses = 2 * WINDOW_CHIPS
    dwells = x.reshape(count, DWELLS, DWELL_SAMPLES)
    spectrum = np.fft.fft(dwells, CORRELATION_FFT, axis=2)
    correlators = np.conj(np.fft.ifft(draw["replica_fft"] * np.conj(spectrum), axis=2))
    correlators = correlators[..., :hypotheses]
    if config["capture"]:
        correlators = np.round(correlators.real) + 1j * np.round(correlators.imag)

    ordinary = np.sum(np.abs(correlators) ** 2, axis=1)
    pairs = np.abs(correlators[..., :-1] + correlators[..., 1:]) ** 2
    if config["straddle_weight"]:
        pairs = pairs * STRADDLE_SCALE
    else:
        pairs = pairs * ideal_straddle_scale()
    if config["straddle_floor"]:
        pairs = np.floor(pairs)
    straddle = np.sum(pairs, axis=1)

    # Interleave ordinary h and straddle h, h + 1, so a tie keeps the earlier
    batch_last = (np.arange(hypotheses) % BATCH_CELLS) == BATCH_CELLS - 1
    straddle = np.concatenate((straddle, np.zeros((count, 1))), axis=1)
    energies = np.stack((ordinary, straddle), axis=2).reshape(count, 2 * hypotheses)
    used = np.stack((np.ones(hypotheses, dtype=bool), ~batch_last), axis=1).reshape(-1)
    positions = (np.arange(2 * hypotheses) - 1) / 4
    energies = energies[:, used]
    positions = positions[used]
    cells = energies.shape[1]

    noise_sum = np.sum(energies, axis=1)
    peak = np.argmax(energies, axis=1)
    top = energies[np.arange(count), peak]
    statistic = top * cells / noise_sum
    detected = (top > 0) & (statistic >= threshold_value)
    error = positions[peak] - draw["truth"]
    acquired = detected & (np.abs(error) < HIT_CHIPS)

    # Best cell within half a chip of the truth over the mean cell
    near = np.abs(positions[None, :] - draw["truth"][:, None]) < HIT_CHIPS
    best = np.max(np.where(near, energies, 0.0), axis=1) * cells / noise_sum
    return {"detected": detected, "acquired": acquired, "statistic": statistic,
            "best": best if signal_on else np.zeros(count)}


def run_chunk(task):
    seed, count, carrier_hz, signal_on, configs = task
    draw = draw_chunk(seed, count, carrier_hz, signal_on)
    results = {}
    for name, config in configs:
        threshold_value = (THRESHOLD_REGISTER / 2 ** THRESHOLD_FRACTION_BITS
                           if config["threshold"] else exact_threshold())
        results[name] = search(draw, config, threshold_value, signal_on)
    return results


def sample_monte_carlo(searches, jobs, carrier_hz, seed, configs, signal_on):
    tasks = []
    for first in range(0, searches, SAMPLE_CHUNK):
        offset = 0 if signal_on else NOISE_SEED_OFFSET
        tasks.append((seed * 7_919 + offset + first, min(SAMPLE_CHUNK, searches - first),
                      carrier_hz, signal_on, configs))
    merged = {name: {} for name, _ in configs}
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for results in pool.map(run_chunk, tasks):
            for name, fields in results.items():
                for key, values in fields.items():
                    merged[name].setdefault(key, []).append(values)
    return {name: {key: np.concatenate(values) for key, values in fields.items()}
            for name, fields in merged.items()}


def wilson(successes, trials, z=1.959964):
    """Wilson score interval of a proportion at 95 %."""
    share = successes / trials
    centre = (share + z * z / (2 * trials)) / (1 + z * z / trials)
    half = z * math.sqrt(share * (1 - share) / trials + z * z / (4 * trials ** 2)) / (1 + z * z / trials)
    return centre - half, centre + half


def sample_report(searches, jobs, carrier_hz, seed, compare, save, saved, only):
    shift = capture_shift(AGC_SETPOINT)
    configs = [(name, config) for name, config in sample_configs(shift)
               if not only or name in only or name == "ideal"]
    if saved:
        with np.load(saved) as archive:
            signal = {name: {"statistic": archive[f"signal {name}"]} for name in ("design",)}
            noise = {name: {"statistic": archive[f"noise {name}"]} for name in ("design",)}
        print(f"Design run of {saved}")
        status = compare_design(compare, signal["design"], noise["design"])
        print("PASS acq_mc" if status == 0 else "FAIL acq_mc")
        return status
    signal = sample_monte_carlo(searches, jobs, carrier_hz, seed, configs, True)
    noise = sample_monte_carlo(searches, jobs, carrier_hz, seed, configs, False)
    print(f"Sample-level Monte Carlo, {searches} signal and {searches} noise-only searches, "
          f"carrier uniform within +-{carrier_hz:g} Hz, seed {seed}")
    print(f"  straddle scale 19/64 = {STRADDLE_SCALE:.5f}, noise-equal {ideal_straddle_scale():.5f};"
          f" threshold 0x{THRESHOLD_REGISTER:04X} = {THRESHOLD_REGISTER / 2 ** 12:.6f},"
          f" exact {exact_threshold():.6f}")
    print("  Intervals are Wilson score intervals at 95 %. Differences are paired against the"
          " ideal run (same draws): searches gained minus lost, and the best-cell SNR in dB.")
    ideal = signal["ideal"]
    ideal_snr = np.mean(ideal["best"]) - 1
    header = (f"  {'configuration':34s} {'acquired':>8s} {'95% interval':>17s} {'detected':>8s}"
              f" {'false alarm':>11s} {'95% interval':>17s} {'vs ideal':>8s} {'SNR dB':>7s}")
    print(header)
    for name, _ in configs:
        found = signal[name]["acquired"]
        alarms = noise[name]["detected"]
        low, high = wilson(int(np.sum(found)), searches)
        alarm_low, alarm_high = wilson(int(np.sum(alarms)), searches)
        paired = int(np.sum(found & ~ideal["acquired"])) - int(np.sum(~found & ideal["acquired"]))
        snr = db((np.mean(signal[name]["best"]) - 1) / ideal_snr)
        print(f"  {name:34s} {np.mean(found):8.4f} {low:8.4f}-{high:8.4f}"
              f" {np.mean(signal[name]['detected']):8.4f} {np.mean(alarms):11.4f}"
              f" {alarm_low:8.4f}-{alarm_high:8.4f} {paired:+8d} {snr:+7.3f}")
    if save:
        Path(save).parent.mkdir(parents=True, exist_ok=True)
        np.savez(save, **{f"signal {name}": signal[name]["statistic"] for name, _ in configs},
                 **{f"noise {name}": noise[name]["statistic"] for name, _ in configs})
    status = 0
    if compare:
        status = compare_design(compare, signal["design"], noise["design"])
    print("PASS acq_mc" if status == 0 else "FAIL acq_mc")
    return status


def logged_trials(directories):
    trials = []
    for directory in directories:
        for log in sorted(Path(directory).glob("uc3_*.log")):
            for line in log.read_text().splitlines():
                if line.startswith("acq ") and " distance=" in line:
                    trials.append(dict(item.split("=", 1) for item in line.split()[1:]
                                       if "=" in item))
    return trials


def compare_design(directories, signal, noise):
    """Statistic E0 x cells / noise sum of the RTL trials against the design run."""
    trials = logged_trials(directories)
    measured = {kind: np.array([float(trial["statistic"]) for trial in trials
                                if trial["kind"] == kind]) for kind in ("signal", "noise")}
    if len(measured["signal"]) == 0 or len(measured["noise"]) == 0:
        print(f"FAIL acq_mc: no trials logged in {' '.join(directories)}")
        return 1
    print(f"RTL trials of {' '.join(directories)} against the design configuration")
    for kind, predicted in (("signal", signal["statistic"]), ("noise", noise["statistic"])):
        values = measured[kind]
        error = math.hypot(np.std(values) / math.sqrt(len(values)),
                           np.std(predicted) / math.sqrt(len(predicted)))
        test = stats.ks_2samp(values, predicted)
        print(f"  {kind:6s} statistic mean, RTL {np.mean(values):.4f} over {len(values)},"
              f" Monte Carlo {np.mean(predicted):.4f} over {len(predicted)},"
              f" difference {np.mean(values) - np.mean(predicted):+.4f} +- {1.96 * error:.4f},"
              f" Kolmogorov-Smirnov p {test.pvalue:.3f}")
    excess = (np.mean(measured["signal"]) - 1) / (np.mean(signal["statistic"]) - 1)
    print(f"  signal statistic less one, RTL over Monte Carlo {excess:.4f} ({db(excess):+.3f} dB)")
    return 0


# ============================================================================
# Report
# ============================================================================

def main():
    status = 0
    cells, quantile, register, threshold, per_cell, per_search = threshold_figures()
    print("Threshold")
    print(f"  cells of a {WINDOW_CHIPS}-chip window        {cells}")
    print(f"  gamma(16, 1/16) quantile at 0.01/{cells}  {quantile:.5f}")
    print(f"  quantile in Q4.12                       0x{register:04X}")
    print(f"  ACQ_THRESHOLD reset value               0x{THRESHOLD_REGISTER:04X} ({threshold:.5f})")
    print(f"  false alarm per cell                    {per_cell:.3e}")
    print(f"  false alarm per search, cells independent  {per_search:.4f}")
    print(f"  expected false alarms in {TRIALS} searches    {TRIALS * per_search:.2f}")
    if register != THRESHOLD_REGISTER:
        print(f"FAIL acq_theory: threshold 0x{THRESHOLD_REGISTER:04X}, formula gives 0x{register:04X}")
        status = 1

    # Loss budget, all against 256 Ec/N0 per dump
    ecn0 = 10 ** (ECN0_DB / 10)
    reference = COHERENT_CHIPS * ecn0
    offsets = np.linspace(-0.25, 0.25, OFFSET_STEPS)
    best_ordinary = np.array([max(ordinary_snr(e, ecn0), ordinary_snr(e - 0.5, ecn0),
                                  ordinary_snr(e + 0.5, ecn0)) for e in offsets])
    best_any = np.array([max(snr for snr, _ in cell_set(e, ecn0)) for e in offsets])
    peak = ordinary_snr(-0.25, ecn0)
    shift = capture_shift(AGC_SETPOINT)
    sigma = FULL_SCALE * math.sqrt(10 ** (LEVEL_DBFS / 10) / 2)
    quant_gain, quant_mean = quantisation_loss(sigma / 2 ** shift)
    print("Loss budget (dB against 256 Ec/N0 per dump)")
    print(f"  sample correlation at half a chip       {sample_correlation(1):.4f}")
    print(f"  correlator correlation at half a chip   {correlator_correlation(1):.4f}")
    print(f"  straddle noise mean after 19/64         {straddle_noise_mean():.4f}")
    print(f"  ordinary cell at best alignment         {db(peak / reference):+.2f}")
    print(f"  ordinary cells only, mean over offset   {db(np.mean(best_ordinary) / reference):+.2f}")
    print(f"  ordinary cells only, worst offset       {db(np.min(best_ordinary) / reference):+.2f}")
    print(f"  with straddle cells, mean over offset   {db(np.mean(best_any) / reference):+.2f}")
    print(f"  with straddle cells, worst offset       {db(np.min(best_any) / reference):+.2f}")
    print(f"  4-bit capture, shift {shift}, sigma {sigma / 2 ** shift:.2f} steps   {db(quant_gain):+.2f}"
          f" (mean level {quant_mean:+.4f} step)")
    dump_seconds = COHERENT_CHIPS / CHIP_RATE_HZ
    carrier_loss = {hz: np.sinc(hz * dump_seconds) ** 2 for hz in CARRIER_HZ}
    for hz, loss in carrier_loss.items():
        print(f"  carrier {hz:6.0f} Hz over a 256-chip dump  {db(loss):+.2f}")

    # Detection at -20 dB
    print(f"Detection at Ec/N0 {ECN0_DB:.0f} dB, {DWELLS} dumps noncoherent, 32 degrees of freedom")
    figures = {}
    for hz in CARRIER_HZ:
        loss = quant_gain * carrier_loss[hz]
        figures[hz] = detection_figures(ecn0, loss, threshold, cells)
        best, union, acquired = figures[hz]
        print(f"  carrier {hz:6.0f} Hz: best cell {best:.4f}, any cell if independent {union:.4f}, "
              f"best cell above every noise cell {acquired:.4f}, "
              f"expected {TRIALS * acquired:.1f} of {TRIALS}")
    weights = np.array(SIMPSON_WEIGHTS) / sum(SIMPSON_WEIGHTS)
    spread = float(np.dot(weights, [figures[hz][2] for hz in CARRIER_HZ]))
    spread_loss = float(np.dot(weights, [carrier_loss[hz] for hz in CARRIER_HZ]))
    print(f"  carrier uniform within +-{CARRIER_HZ[-1]:.0f} Hz: mean carrier loss {db(spread_loss):+.2f} dB,"
          f" best cell above every noise cell {spread:.4f}, expected {TRIALS * spread:.1f} of {TRIALS}")

    # Whole searches, correlated cells and the window's own noise floor
    rng = np.random.default_rng(MC_SEED)
    alarms, _, _ = search_monte_carlo(rng, MC_SEARCHES, 0.0)
    found, offset, _ = search_monte_carlo(rng, MC_SEARCHES, reference * quant_gain)
    centred = found & (np.abs(offset - QUARTER_CHIP) < HIT_CHIPS)
    as_reported = found & (np.abs(offset) < HIT_CHIPS)
    print(f"Monte Carlo of {MC_SEARCHES} searches each, correlator level")
    print(f"  false alarm per search                  {np.mean(alarms):.4f}")
    print(f"  detection at 0 Hz                       {np.mean(found):.4f}")
    print(f"  acquired, positions a quarter chip back {np.mean(centred):.4f}")
    print(f"  acquired, positions at the hypothesis   {np.mean(as_reported):.4f}"
          f" (peak 0 error mean {np.mean(offset[found]):+.3f} chip)")

    # Counts of one run
    print(f"Prediction for {TRIALS} trials and {TRIALS} noise-only searches")
    chances = [("analytic, best cell", figures[CARRIER_HZ[0]][2]),
               (f"analytic, best cell, carrier within +-{CARRIER_HZ[-1]:.0f} Hz", spread),
               ("Monte Carlo, positions as reported", np.mean(as_reported))]
    for label, chance in chances:
        low = stats.binom.ppf(0.025, TRIALS, chance)
        high = stats.binom.ppf(0.975, TRIALS, chance)
        short = stats.binom.cdf(ACQUIRED_MIN - 1, TRIALS, chance)
        print(f"  acquired, {label}: mean {TRIALS * chance:.1f}, 95% range {low:.0f} to {high:.0f},"
              f" P(below {ACQUIRED_MIN}) {short:.3f}")
    for label, chance in (("independent cells", per_search), ("Monte Carlo", np.mean(alarms))):
        print(f"  false alarms, {label}: mean {TRIALS * chance:.2f},"
              f" P(more than 1) {stats.binom.sf(1, TRIALS, chance):.3f}")

    if status == 0:
        print("PASS acq_theory")
    return status


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Acquisition theory and Monte Carlo")
    parser.add_argument("--monte-carlo", type=int, default=0,
                        help="searches of the sample-level Monte Carlo instead of the theory")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--carrier", type=float, default=2000.0)
    parser.add_argument("--seed", type=int, default=SAMPLE_SEED)
    parser.add_argument("--compare", nargs="*", default=[],
                        help="directories of uc3 trial logs to set against the design run")
    parser.add_argument("--only", nargs="*", default=[],
                        help="configurations to run, the ideal one always")
    parser.add_argument("--save", help="file for the statistics of every configuration")
    parser.add_argument("--saved", help="compare against the statistics of an earlier --save")
    options = parser.parse_args()
    if options.monte_carlo or options.saved:
        sys.exit(sample_report(options.monte_carlo, options.jobs, options.carrier, options.seed,
                               options.compare, options.save, options.saved, options.only))
    sys.exit(main())
