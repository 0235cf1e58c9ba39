#!/usr/bin/env python3
# =============================================================================
# doppler_echo.py : independent echo of one fast target
# =============================================================================

import argparse
import json
import pathlib
import sys

import numpy as np

# Largest difference from the double-precision model, relative to the peak
MATCH_LIMIT = 1e-7

# Smallest difference from an echo with the integer delay of the pulse start
# frozen, relative to the peak, so the check can tell the two apart
FROZEN_LEAST = 1e-3


def load(meta_path):
    meta = json.loads(pathlib.Path(meta_path).read_text())
    folder = pathlib.Path(meta_path).parent

    def complex_file(name):
        words = np.fromfile(folder / name, dtype="<f8")
        return words[0::2] + 1j * words[1::2]

    return meta, complex_file(meta["input"]), complex_file(meta["echo"])


# =============================================================================
# Echo from the target's motion
# =============================================================================

def motion(meta):
    """Range, range rate and the delay and phase rates per sample."""
    dx = meta["target_x_m"] - meta["platform_x_m"]
    dy = meta["target_y_m"] - meta["platform_y_m"]
    vx = meta["target_vx_mps"] - meta["platform_vx_mps"]
    vy = meta["target_vy_mps"] - meta["platform_vy_mps"]
    distance = np.hypot(dx, dy)
    slant = distance + meta["extra_m"]
    rate = (dx * vx + dy * vy) / distance
    samples_per_metre = meta["k_delay"] * 2.0 ** -36
    turns_per_metre = meta["k_phase"] * 2.0 ** -32
    per_sample = rate / meta["sample_rate_hz"]
    return {
        "delay": slant * samples_per_metre - meta["offset_samples"],
        "phase": slant * turns_per_metre,
        "alpha": per_sample * samples_per_metre,
        "beta": per_sample * turns_per_metre,
    }


def echo(meta, x, m):
    """Output sample n plays transmit instant t with n = t + P(t) and
    P(t) = P0 + alpha t, so t = (n - P0) / (1 + alpha). The input is read
    between its samples by linear interpolation, with zeros outside the
    pulse, and the carrier phase follows the range at t."""
    n = np.arange(meta["length"], dtype=np.float64)
    t = (n - m["delay"]) / (1.0 + m["alpha"])
    index = np.arange(-4, x.size + 4, dtype=np.float64)
    padded = np.concatenate([np.zeros(4), x, np.zeros(4)])
    played = np.interp(t, index, padded.real) + 1j * np.interp(t, index, padded.imag)
    turns = m["phase"] + m["beta"] * t
    return meta["magnitude"] * np.exp(-2j * np.pi * np.mod(turns, 1.0)) * played, t


def frozen_echo(meta, x, m):
    """The same echo with the integer delay of the pulse start kept and the
    fraction extrapolated, only to show that the check tells them apart."""
    n = np.arange(meta["length"])
    whole = int(np.floor(m["delay"]))
    fraction = m["delay"] - whole
    local = n - whole
    now = np.where((local >= 0) & (local < x.size), x[np.clip(local, 0, x.size - 1)], 0)
    before = np.where((local >= 1) & (local <= x.size), x[np.clip(local - 1, 0, x.size - 1)], 0)
    t = np.maximum(local, 0).astype(np.float64)
    weight = fraction + m["alpha"] * t
    turns = m["phase"] + m["beta"] * t
    return meta["magnitude"] * np.exp(-2j * np.pi * np.mod(turns, 1.0)) * ((1 - weight) * now + weight * before)


# =============================================================================
# Check
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Compare the double-precision echo of one target with NumPy.")
    parser.add_argument("meta", help="description written by the test")
    args = parser.parse_args()
    meta, x, model = load(args.meta)
    m = motion(meta)
    expected, t = echo(meta, x, m)
    if model.size != expected.size:
        print(f"FAIL doppler_echo: {model.size} model samples, {expected.size} expected")
        return 1

    peak = np.abs(expected).max()
    difference = np.abs(model - expected).max() / peak
    frozen = np.abs(frozen_echo(meta, x, m) - expected).max() / peak
    inside = (t >= 0) & (t < x.size)
    delays = np.floor(m["delay"] + m["alpha"] * t[inside])
    steps = int(np.count_nonzero(np.diff(delays)))
    print(f"doppler_echo: delay {m['delay']:.6f} samples, drift {m['alpha'] * x.size:+.6f} samples over "
          f"{x.size} samples, {steps} integer steps within the pulse")
    print(f"doppler_echo: largest difference {difference:.3e} of the peak (limit {MATCH_LIMIT:.0e}), "
          f"frozen integer delay {frozen:.3e} (at least {FROZEN_LEAST:.0e})")

    failures = []
    if steps == 0:
        failures.append("the fraction crosses no integer within the pulse")
    if not difference <= MATCH_LIMIT:
        failures.append("the double-precision model differs from the NumPy echo")
    if not frozen >= FROZEN_LEAST:
        failures.append("the check cannot tell a frozen integer delay apart")
    for f in failures:
        print(f"FAIL doppler_echo: {f}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
