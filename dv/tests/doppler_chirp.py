#!/usr/bin/env python3
# =============================================================================
# doppler_chirp.py : intra-pulse Doppler check of a captured chirp CPI
# =============================================================================

import argparse
import sys

import numpy as np

from range_doppler import LIGHT_SPEED, check, load_capture

FIT_NRMSE_LIMIT = 0.01
SLOPE_TOLERANCE = 0.01
COUPLING_TOLERANCE = 0.20
PEAK_TOLERANCE_SAMPLES = 0.3


# =============================================================================
# Echo of one target, built from the physics alone
# =============================================================================

def target_echo(meta, target, reference, pulse, doppler):
    """Echo of one target in one pulse, in output samples from the marker.

    The target moves along the line of sight. Transmit sample m of the gate
    sees the range R(m) = R_k + v m / Fs, with R_k the range at the pulse, so
    its delay and carrier phase drift within the pulse. Without doppler the
    target stands still at R_k for the whole pulse. The delay is split into
    whole and fractional samples with linear interpolation, as the block
    does."""
    fs = meta["sample_rate_hz"]
    carrier = meta["carrier_hz"]
    samples = meta["samples"]
    velocity = target["velocity_mps"] if doppler else 0.0
    range_k = target["range_m"] + target["velocity_mps"] * meta["pri_s"] * pulse
    delay = 2.0 * range_k * fs / LIGHT_SPEED - meta["delay_offset_samples"]
    whole = int(np.floor(delay))
    fraction = delay - whole
    rate = 2.0 * velocity / LIGHT_SPEED
    turns_per_sample = 2.0 * carrier * velocity / (LIGHT_SPEED * fs)

    out = np.arange(samples)
    local = out - whole
    now = reference[np.clip(local, 0, reference.size - 1)] * ((local >= 0) & (local < reference.size))
    before = reference[np.clip(local - 1, 0, reference.size - 1)] * ((local >= 1) & (local <= reference.size))
    m = np.maximum(local, 0).astype(np.float64)
    phase = 2.0 * carrier * range_k / LIGHT_SPEED + turns_per_sample * m
    weight = fraction + rate * m
    return np.exp(-2j * np.pi * phase) * ((1.0 - weight) * now + weight * before)


def fit_scales(data, echoes):
    """Least-squares complex scale of every target over the whole CPI."""
    basis = np.stack([e.ravel() for e in echoes], axis=1)
    scales, *_ = np.linalg.lstsq(basis, data.ravel(), rcond=None)
    model = (basis @ scales).reshape(data.shape)
    return scales, model


def nrmse(reference, test):
    magnitude = np.abs(reference)
    span = magnitude.max() - magnitude.min()
    return np.sqrt(np.mean(np.abs(test - reference) ** 2)) / span if span > 0 else np.inf


# =============================================================================
# Checks of the fast target
# =============================================================================

def compressed_peak(signal, reference):
    """Sub-sample position of the matched filter peak."""
    length = 1 << int(np.ceil(np.log2(signal.size + reference.size)))
    out = np.abs(np.fft.ifft(np.fft.fft(signal, length) * np.conj(np.fft.fft(reference, length))))[:signal.size]
    k = int(np.argmax(out))
    if 0 < k < out.size - 1:
        a, b, c = out[k - 1], out[k], out[k + 1]
        return k + 0.5 * (a - c) / (a - 2.0 * b + c)
    return float(k)


def check_fast(meta, data, reference, targets, fast):
    fs = meta["sample_rate_hz"]
    carrier = meta["carrier_hz"]
    chirp_rate = meta["bandwidth_hz"] / (meta["chirp_samples"] / fs)
    target = targets[fast]
    beta = 2.0 * carrier * target["velocity_mps"] / (LIGHT_SPEED * fs)
    shift = beta * fs / chirp_rate * fs
    failures = 0

    # Echo of the fast target alone: the capture less the fitted others
    moving = [[target_echo(meta, t, reference, p, True) for p in range(meta["pulses"])] for t in targets]
    for channel in range(data.shape[2]):
        captured = data[:, :, channel]
        scales, model = fit_scales(captured, [np.array(e) for e in moving])
        error = nrmse(model, captured)
        ok = error <= FIT_NRMSE_LIMIT
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} channel {channel}: NRMSE {100 * error:.4f} % of the capture against "
              f"the moving-target echoes (limit {100 * FIT_NRMSE_LIMIT:.1f} %)")
        alone = captured - model + scales[fast] * np.array(moving[fast])

        slopes = []
        peaks = []
        for pulse in range(meta["pulses"]):
            still = scales[fast] * target_echo(meta, target, reference, pulse, False)
            inside = np.abs(still) > 0.5 * np.abs(still).max()
            index = np.nonzero(inside)[0]
            angle = np.unwrap(np.angle(alone[pulse, index] * np.conj(still[index])))
            slopes.append(-np.polyfit(index, angle, 1)[0] / (2.0 * np.pi))
            peaks.append((compressed_peak(alone[pulse], reference), compressed_peak(still, reference),
                          compressed_peak(scales[fast] * moving[fast][pulse], reference)))
        slope = float(np.mean(slopes))
        ok = abs(slope - beta) <= SLOPE_TOLERANCE * abs(beta)
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} channel {channel}: phase slope within the pulse {slope:.6e} turn per "
              f"sample, expected {beta:.6e} ({100 * (slope / beta - 1):+.3f} %)")

        # Range-Doppler coupling: the compressed peak moves by about -f_D / k.
        # A short time-bandwidth product pulls the peak towards the stationary
        # one, so the capture is held to the built echo and only loosely to
        # the formula.
        seen = float(np.mean([p[0] - p[1] for p in peaks]))
        built = float(np.mean([p[2] - p[1] for p in peaks]))
        ok = (abs(seen - built) <= PEAK_TOLERANCE_SAMPLES and
              abs(built - shift) <= COUPLING_TOLERANCE * abs(shift))
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} channel {channel}: compressed peak moved {seen:+.3f} samples from the "
              f"stationary echo, built echo {built:+.3f}, chirp coupling {shift:+.3f}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="Check intra-pulse Doppler of a captured chirp CPI")
    parser.add_argument("capture", help="capture description (JSON)")
    args = parser.parse_args()

    meta, data, reference = load_capture(args.capture)
    targets = meta["targets"]
    fast = int(meta["fast_target"])
    failures = check_fast(meta, data, reference, targets, fast)
    passed, failed = check(meta, data, reference)
    failures += failed
    print(f"{passed} targets within c/2B and one Doppler bin, {failures} checks failed")
    sys.exit(0 if failures == 0 and passed > 0 else 1)


if __name__ == "__main__":
    main()
