#!/usr/bin/env python3
# ============================================================================
# crb.py
# Accuracy bounds and channel constants for the tests
# ============================================================================

# Ec/N0 is the ratio of signal to noise power in each channelizer sample, both
# shaped by the same unit-energy RRC. Times are in chips unless named _hz.

import argparse
import math
from pathlib import Path

import numpy as np
from scipy import integrate, linalg

ROLLOFF = 0.22
CHIP_RATE_HZ = 3.84e6
SAMPLES_PER_CHIP = 2
SEGMENT_CHIPS = 256
PULSE_SPAN_CHIPS = 8
ISI_SPAN_CHIPS = 2000

UC1_ECN0_DB = -17.0
UC1_SEGMENTS = 150
UC2_TARGET_CHIP = 1.0 / 64

ECN0_GRID_DB = [-20.0, -17.0, -14.0, -10.0]
SEGMENT_GRID = [16, 32, 64, 100, 150]
HALF_SPACING_GRID = [1 / 32, 1 / 16, 1 / 8, 1 / 4, 1 / 2]
DEFAULT_HALF_SPACING = 1 / 8
AGC_BLOCKS = [64, 128, 256, 512, 1024]

DB_PER_NEPER_POWER = 10.0 / math.log(10.0)
DERIVATIVE_STEP = 1e-5
MC_TRIALS = 20000
MC_AGC_BLOCKS = 8000
MC_SEED = 7

DEFAULT_OUTPUT = Path(__file__).resolve().parents[1] / "tests" / "cases" / "theory.txt"


# ============================================================================
# Pulses
# ============================================================================

def rc_spectrum(f, beta=ROLLOFF):
    f = np.abs(np.asarray(f, dtype=float))
    inner = (1 - beta) / 2
    outer = (1 + beta) / 2
    transition = 0.5 * (1 + np.cos(np.pi / beta * (f - inner)))
    return np.where(f <= inner, 1.0, np.where(f <= outer, transition, 0.0))


def rrc(t, beta=ROLLOFF):
    """Unit-energy root-raised cosine for a one-chip period."""
    t = np.atleast_1d(np.asarray(t, dtype=float))
    out = np.empty_like(t)
    at_zero = np.abs(t) < 1e-12
    at_pole = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(at_zero | at_pole)
    tr = t[rest]
    out[rest] = (np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))) / (
        np.pi * tr * (1 - (4 * beta * tr) ** 2))
    out[at_zero] = 1 - beta + 4 * beta / np.pi
    pole = (beta / np.sqrt(2)) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta)) +
                                  (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    out[at_pole] = pole
    return out if out.size > 1 else float(out[0])


def rc(t, beta=ROLLOFF):
    """Raised cosine with unit peak, also the normalised RRC autocorrelation."""
    t = np.atleast_1d(np.asarray(t, dtype=float))
    out = np.empty_like(t)
    at_pole = np.abs(np.abs(2 * beta * t) - 1) < 1e-9
    rest = ~at_pole
    tr = t[rest]
    out[rest] = np.sinc(tr) * np.cos(np.pi * beta * tr) / (1 - (2 * beta * tr) ** 2)
    out[at_pole] = np.pi / 4 * np.sinc(1 / (2 * beta))
    return out if out.size > 1 else float(out[0])


def derivative(func, t):
    return (func(t + DERIVATIVE_STEP) - func(t - DERIVATIVE_STEP)) / (2 * DERIVATIVE_STEP)


def spectral_integral(weight):
    edge = (1 + ROLLOFF) / 2
    inner = (1 - ROLLOFF) / 2
    value, _ = integrate.quad(weight, -edge, edge, points=[-inner, inner], limit=200)
    return value


# ============================================================================
# Channel constants
# ============================================================================

def channel_constants():
    """Figures that tie samples, chips and Ec/N0 together."""
    pulse_area = spectral_integral(lambda f: math.sqrt(rc_spectrum(f)))
    pulse_energy = spectral_integral(lambda f: rc_spectrum(f))
    double_filtered = spectral_integral(lambda f: rc_spectrum(f) ** 2)
    gabor = spectral_integral(lambda f: f * f * rc_spectrum(f))

    peak = rrc(0.0)
    if abs(peak - pulse_area) > 1e-9 or abs(pulse_energy - 1) > 1e-9:
        raise SystemExit("RRC normalisation check failed")

    lags = np.arange(1, ISI_SPAN_CHIPS + 1)
    isi_power = 2 * np.sum(rrc(lags) ** 2)

    span = np.linspace(-PULSE_SPAN_CHIPS, PULSE_SPAN_CHIPS, 2 * PULSE_SPAN_CHIPS * 4096 + 1)
    truncated_energy = integrate.trapezoid(rrc(span) ** 2, span)

    return {
        "pulse_peak": peak,
        "prompt_gain_db": 20 * math.log10(peak),
        "prompt_sir_db": 10 * math.log10(peak ** 2 / isi_power),
        "mf_gain_db": -10 * math.log10(double_filtered),
        "gabor_bandwidth_sq": gabor,
        "noise_corr_lag1": rc(0.5),
        "noise_corr_lag2": rc(1.0),
        "truncated_energy_loss_db": -10 * math.log10(truncated_energy),
    }


# ============================================================================
# Frequency bound
# ============================================================================

def freq_crb_hz(ecn0_db, segments, gain_db=0.0):
    """Tone-frequency CRB for one complex sample per segment."""
    segment_snr = SEGMENT_CHIPS * 10 ** ((ecn0_db + gain_db) / 10)
    omega_var = 6.0 / (segment_snr * segments * (segments ** 2 - 1))
    segment_s = SEGMENT_CHIPS / CHIP_RATE_HZ
    return math.sqrt(omega_var) / (2 * math.pi * segment_s)


def prompt_isi_power():
    """Power of the neighbouring chips at a chip centre, relative to one chip."""
    lags = np.arange(1, ISI_SPAN_CHIPS + 1)
    return 2 * float(np.sum(rrc(lags) ** 2))


def segment_snr(ecn0_db, residual_hz=0.0):
    """SNR of one segment's prompt sum, with the loss of a residual rotation.

    Each chip contributes its prompt sample, of power p(0)^2 Ec/N0 against
    noise that is white at chip spacing, plus the neighbouring chips' pulse
    tails, which the code decorrelates like noise.
    """
    ecn0 = 10 ** (ecn0_db / 10)
    peak = rrc(0.0)
    turns = residual_hz * SEGMENT_CHIPS / CHIP_RATE_HZ
    loss = np.sinc(turns) ** 2
    return SEGMENT_CHIPS * peak ** 2 * ecn0 * loss / (1 + prompt_isi_power() * ecn0)


def freq_crb_segments_hz(snr, segments):
    """Tone-frequency CRB for one complex sample per segment at a given SNR."""
    omega_var = 6.0 / (np.asarray(snr, dtype=float) * segments * (segments ** 2 - 1))
    segment_s = SEGMENT_CHIPS / CHIP_RATE_HZ
    return np.sqrt(omega_var) / (2 * math.pi * segment_s)


# ============================================================================
# Code phase
# ============================================================================

def code_crb_chip(ecn0_db, segments, constants):
    """Matched-filter delay CRB over the interval, white noise at N0."""
    chips = segments * SEGMENT_CHIPS
    ecn0 = 10 ** (ecn0_db / 10)
    return 1 / math.sqrt(8 * math.pi ** 2 * constants["gabor_bandwidth_sq"] * ecn0 * chips)


def sample_crb_chip(ecn0_db, segments):
    """Delay CRB for the samples themselves, with the noise coloured by the RRC.

    Signal and noise share the RRC spectrum, so whitening leaves a flat band of
    width 1 + roll-off and the information density is 8 pi^2 f^2 Ec/N0.
    """
    chips = segments * SEGMENT_CHIPS
    ecn0 = 10 ** (ecn0_db / 10)
    edge = (1 + ROLLOFF) / 2
    second_moment = 2 * edge ** 3 / 3
    return 1 / math.sqrt(8 * math.pi ** 2 * second_moment * ecn0 * chips)


def coherent_slope(pulse, half_spacing):
    """d/dtau of Re{(L-E)P*}/|P|^2 at zero error, tau = local minus true."""
    return 2 * derivative(pulse, half_spacing) / pulse(0.0)


def noncoherent_slope(pulse, half_spacing):
    """d/dtau of (|L|-|E|)/(|L|+|E|) at zero error."""
    return derivative(pulse, half_spacing) / pulse(half_spacing)


def coherent_std_linear(ecn0_db, segments, half_spacing):
    """High-SNR code-phase deviation of the interval coherent residual."""
    chips = segments * SEGMENT_CHIPS
    ecn0 = 10 ** (ecn0_db / 10)
    slope = derivative(rrc, half_spacing)
    variance = (1 - rc(2 * half_spacing)) / (4 * chips * ecn0 * slope ** 2)
    return math.sqrt(variance)


def coherent_std_mc(ecn0_db, segments, half_spacing, rng):
    """Segment-level Monte Carlo of sum Re{(L-E)P*} / sum |P|^2 at zero error."""
    offsets = np.array([-half_spacing, 0.0, half_spacing])
    covariance = rc(offsets[:, None] - offsets[None, :])
    factor = linalg.cholesky(covariance, lower=True)

    # unit noise per sample, so each correlator noise has variance 2 M
    ecn0 = 10 ** (ecn0_db / 10)
    amplitude = math.sqrt(ecn0 / 2)
    signal = 2 * SEGMENT_CHIPS * amplitude * rrc(offsets)
    noise_scale = math.sqrt(2 * SEGMENT_CHIPS)

    shape = (MC_TRIALS, segments, 3)
    white = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / math.sqrt(2)
    noise = noise_scale * white @ factor.T
    early = signal[0] + noise[..., 0]
    prompt = signal[1] + noise[..., 1]
    late = signal[2] + noise[..., 2]

    # Noise in sum |P|^2 lowers the slope, so scale by the slope seen on average
    prompt_power = signal[1] ** 2
    slope = coherent_slope(rrc, half_spacing) * prompt_power / (prompt_power + noise_scale ** 2)
    numerator = np.sum(np.real((late - early) * np.conj(prompt)), axis=1)
    denominator = np.sum(np.abs(prompt) ** 2, axis=1)
    estimate = numerator / denominator / slope
    return float(np.sqrt(np.mean(estimate ** 2)))


# ============================================================================
# AGC block power
# ============================================================================

def block_eigenvalues(length):
    lags = np.arange(length) / SAMPLES_PER_CHIP
    covariance = linalg.toeplitz(rc(lags))
    return np.clip(linalg.eigvalsh(covariance) / length, 0, None)


def log_mean_bias_db(length):
    """Exact E[10 log10(block mean power)] minus the true power, in dB."""
    eig = block_eigenvalues(length)

    def integrand(t):
        return (math.exp(-t) - math.exp(-np.sum(np.log1p(t * eig)))) / t

    # E[ln X] = int_0^inf (exp(-t) - E exp(-tX)) / t dt
    value, _ = integrate.quad(integrand, 0, np.inf, limit=400)
    return DB_PER_NEPER_POWER * value


def independent_samples(length):
    eig = block_eigenvalues(length)
    return 1.0 / np.sum(eig ** 2)


def log_mean_mc(length, rng):
    taps = rrc(np.arange(-2 * PULSE_SPAN_CHIPS, 2 * PULSE_SPAN_CHIPS + 1) / SAMPLES_PER_CHIP)
    taps = taps / np.sqrt(np.sum(taps ** 2))
    total = MC_AGC_BLOCKS * length + taps.size
    white = (rng.standard_normal(total) + 1j * rng.standard_normal(total)) / math.sqrt(2)
    noise = np.convolve(white, taps, mode="valid")[:MC_AGC_BLOCKS * length]
    power = np.mean(np.abs(noise.reshape(MC_AGC_BLOCKS, length)) ** 2, axis=1)
    level_db = 10 * np.log10(power)
    return float(np.mean(level_db)), float(np.std(level_db)), float(np.std(level_db) / math.sqrt(MC_AGC_BLOCKS))


# ============================================================================
# Report
# ============================================================================

def ecn0_key(ecn0_db):
    return ("m" if ecn0_db < 0 else "p") + f"{abs(ecn0_db):g}"


def spacing_key(half_spacing):
    return f"d{round(1 / half_spacing)}"


def main():
    parser = argparse.ArgumentParser(description="Accuracy bounds for the channel model")
    parser.add_argument("-o", "--output", type=Path, default=DEFAULT_OUTPUT)
    args = parser.parse_args()
    rng = np.random.default_rng(MC_SEED)
    values = []

    def put(name, value):
        values.append((name, value))

    # Channel constants
    constants = channel_constants()
    print("Channel constants (RRC roll-off 0.22)")
    for name, value in constants.items():
        print(f"  {name:<28s} {value:10.5f}")
        put(name, value)
    put("rrc_rolloff", ROLLOFF)

    # Frequency
    print("\nFrequency CRB in Hz, segment SNR = 256 Ec/N0, 256-chip segments at 3.84 Mcps")
    print("  Ec/N0 dB " + "".join(f"{n:>9d}" for n in SEGMENT_GRID))
    for ecn0_db in ECN0_GRID_DB:
        row = [freq_crb_hz(ecn0_db, n) for n in SEGMENT_GRID]
        print(f"  {ecn0_db:8.1f} " + "".join(f"{v:9.4f}" for v in row))
        for n, v in zip(SEGMENT_GRID, row):
            put(f"freq_crb_hz_{ecn0_key(ecn0_db)}_n{n}", v)
    prompt_crb = freq_crb_hz(UC1_ECN0_DB, UC1_SEGMENTS, constants["prompt_gain_db"])
    put("freq_crb_prompt_hz_m17_n150", prompt_crb)
    print(f"  with the prompt sample gain of {constants['prompt_gain_db']:.3f} dB at -17 dB, "
          f"150 segments: {prompt_crb:.4f} Hz")

    # Code phase
    print(f"\nCode phase at Ec/N0 {UC1_ECN0_DB:g} dB over {UC1_SEGMENTS} segments, in chips")
    code_crb = code_crb_chip(UC1_ECN0_DB, UC1_SEGMENTS, constants)
    put("code_crb_chip_m17_n150", code_crb)
    sample_crb = sample_crb_chip(UC1_ECN0_DB, UC1_SEGMENTS)
    put("code_crb_sample_chip_m17_n150", sample_crb)
    print(f"  matched-filter CRB            {code_crb:.5f}")
    print(f"  CRB of the coloured samples   {sample_crb:.5f}")
    print(f"  target                        {UC2_TARGET_CHIP:.5f}")
    print("  coherent residual sum Re{(L-E)P*} / sum |P|^2, RRC chips as delivered")
    print("  half-spacing  linear std   Monte Carlo std")
    for half_spacing in HALF_SPACING_GRID:
        linear = coherent_std_linear(UC1_ECN0_DB, UC1_SEGMENTS, half_spacing)
        simulated = coherent_std_mc(UC1_ECN0_DB, UC1_SEGMENTS, half_spacing, rng)
        print(f"  1/{round(1 / half_spacing):<10d} {linear:10.5f} {simulated:14.5f}")
        put(f"code_coh_std_chip_m17_n150_{spacing_key(half_spacing)}", simulated)

    # Discriminator slopes
    print(f"\nDiscriminator slopes per chip of timing error, half-spacing 1/{round(1 / DEFAULT_HALF_SPACING)}")
    print("  (error = local minus true, E at centre - d, L at centre + d)")
    for label, pulse in (("rc", rc), ("rrc", rrc)):
        coherent = coherent_slope(pulse, DEFAULT_HALF_SPACING)
        noncoherent = noncoherent_slope(pulse, DEFAULT_HALF_SPACING)
        print(f"  {label.upper():<4s} Re{{(L-E)P*}}/|P|^2 {coherent:9.5f}   "
              f"(|L|-|E|)/(|L|+|E|) {noncoherent:9.5f}")
        put(f"disc_coh_slope_{label}_d8", coherent)
        put(f"disc_ncoh_slope_{label}_d8", noncoherent)

    # AGC
    print("\nAGC log-of-mean bias for RRC-shaped noise at two samples per chip")
    print("  block   independent   bias dB   MC bias dB   MC error dB   block std dB")
    for length in AGC_BLOCKS:
        bias = log_mean_bias_db(length)
        effective = independent_samples(length)
        mc_mean, mc_std, mc_error = log_mean_mc(length, rng)
        print(f"  {length:5d} {effective:12.1f} {bias:10.4f} {mc_mean:12.4f} {mc_error:13.4f} {mc_std:14.4f}")
        put(f"agc_bias_db_l{length}", bias)
        put(f"agc_std_db_l{length}", mc_std)

    lines = ["# Generated by dv/theory/crb.py. Do not edit."]
    width = max(len(name) for name, _ in values)
    lines += [f"{name:<{width}s} {value:.9g}" for name, value in values]
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text("\n".join(lines) + "\n")
    print(f"\nwrote {args.output}")


if __name__ == "__main__":
    main()
