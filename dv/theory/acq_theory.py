#!/usr/bin/env python3
# ============================================================================
# acq_theory.py
# Acquisition threshold, losses and detection probability
# ============================================================================

# Correlator SNRs are per 256-chip dump and referred to 256 Ec/N0. Offsets
# are true code phase less the hypothesis phase, in chips.

import math
import sys
from pathlib import Path

import numpy as np
from scipy import integrate, special, stats

sys.path.insert(0, str(Path(__file__).resolve().parent))
from crb import CHIP_RATE_HZ, rc, rrc  # noqa: E402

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
CARRIER_HZ = [0.0, 500.0, 1000.0, 2000.0]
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
    sys.exit(main())
