#!/usr/bin/env python3
# =============================================================================
# cw_fmcw.py : FMCW range and Doppler check of a CW capture
# =============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

LIGHT_SPEED = 299792458.0
DETECTION_DB = 12.0
RANGE_PAD = 8
DOPPLER_PAD = 8


# =============================================================================
# Capture files
# =============================================================================

def read_iq(path, count):
    raw = np.fromfile(path, dtype="<i2").astype(np.float64)
    if raw.size != 2 * count:
        sys.exit(f"{path}: {raw.size // 2} complex samples, expected {count}")
    return raw[0::2] + 1j * raw[1::2]


def load_capture(meta_path):
    """Capture and transmit reference as (chirps, samples, channels)."""
    meta = json.loads(Path(meta_path).read_text())
    folder = Path(meta_path).parent
    chirps = meta["chirps"]
    lanes = meta["lanes"]
    if meta["build"] == "W":
        shape = (chirps, meta["chirp_samples"], 1)
    else:
        shape = (chirps, meta["chirp_samples"], lanes)
    count = int(np.prod(shape))
    data = read_iq(folder / meta["data"], count).reshape(shape)
    reference = read_iq(folder / meta["reference"], count).reshape(shape)
    return meta, data, reference


# =============================================================================
# Expected targets
# =============================================================================

def expected_targets(meta):
    """Delay in samples after the latency, and Doppler in Hz, of every target
    at the middle of the frame, from its range and radial velocity alone."""
    rate = meta["sample_rate_hz"]
    wavelength = LIGHT_SPEED / meta["carrier_hz"]
    middle = (meta["first_chirp_update"] + 0.5 * meta["chirps"]) * meta["chirp_s"]
    targets = []
    for t in meta["targets"]:
        range_m = t["range_m"] + t["velocity_mps"] * middle
        delay = 2.0 * range_m * rate / LIGHT_SPEED - meta["latency_samples"]
        doppler = -2.0 * t["velocity_mps"] / wavelength
        targets.append((delay, doppler, range_m, t["velocity_mps"]))
    return targets


# =============================================================================
# Dechirp, range and Doppler
# =============================================================================

def beat_spectra(data, reference, skip):
    """Dechirp every chirp and channel past skip samples, windowed and padded."""
    beat = data[:, skip:, :] * np.conj(reference[:, skip:, :])
    samples = beat.shape[1]
    window = np.hanning(samples)[None, :, None]
    length = RANGE_PAD * (1 << int(np.ceil(np.log2(samples))))
    return np.fft.fft(beat * window, length, axis=1), samples


def check(meta_path):
    meta, data, reference = load_capture(meta_path)
    rate = meta["sample_rate_hz"]
    sweep = meta["sweep_hz"]
    period = meta["chirp_samples"]
    slope = sweep / rate / period
    resolution_samples = rate / sweep
    resolution_m = LIGHT_SPEED / (2.0 * sweep)
    targets = expected_targets(meta)
    skip = int(np.ceil(max(t[0] for t in targets))) + 16
    if skip >= period // 2:
        sys.exit(f"targets reach {skip} samples of a {period}-sample chirp")

    spectra, samples = beat_spectra(data, reference, skip)
    length = spectra.shape[1]
    power = np.sum(np.abs(spectra) ** 2, axis=(0, 2))
    floor = np.median(power)
    chirps = data.shape[0]
    doppler_bin = 1.0 / (chirps * meta["chirp_s"])
    failures = 0

    for index, (delay, doppler, range_m, velocity) in enumerate(targets):
        # Beat tone of a delay, moved by the Doppler shift within the chirp
        tone = -slope * delay + doppler / rate
        centre = int(round(tone * length)) % length
        reach = int(np.ceil(2.0 * resolution_samples * slope * length))
        cells = [(centre + k) % length for k in range(-reach, reach + 1)]
        peak = max(cells, key=lambda c: power[c])
        frequency = (peak if peak < length // 2 else peak - length) / length
        found_delay = (doppler / rate - frequency) / slope
        found_range = range_m + (found_delay - delay) * LIGHT_SPEED / (2.0 * rate)
        snr = 10.0 * np.log10(power[peak] / floor) if floor > 0 else float("inf")

        # Doppler across the chirps of the frame at the peak cell
        slow = np.sum(spectra[:, peak, :], axis=1)
        window = np.hanning(chirps)
        dpad = DOPPLER_PAD * chirps
        profile = np.abs(np.fft.fft(slow * window, dpad))
        cell = int(np.argmax(profile))
        found_doppler = (cell if cell < dpad // 2 else cell - dpad) / dpad / meta["chirp_s"]
        wrap = 1.0 / meta["chirp_s"]
        miss = (found_doppler - doppler + 0.5 * wrap) % wrap - 0.5 * wrap

        ok_range = abs(found_range - range_m) <= resolution_m
        ok_doppler = abs(miss) <= doppler_bin
        ok_snr = snr >= DETECTION_DB
        status = "ok" if ok_range and ok_doppler and ok_snr else "FAIL"
        print(f"target {index}: range {range_m:.3f} m found {found_range:.3f} m (limit {resolution_m:.3f} m), "
              f"Doppler {doppler:.1f} Hz found {found_doppler:.1f} Hz (bin {doppler_bin:.1f} Hz), "
              f"peak {snr:.1f} dB over the floor: {status}")
        failures += status != "ok"

    print(f"{len(targets)} targets, {failures} outside range c/2B or one Doppler bin")
    return failures == 0


def main():
    parser = argparse.ArgumentParser(description="FMCW range and Doppler check of a CW capture")
    parser.add_argument("meta", help="capture description written by the testbench")
    args = parser.parse_args()
    sys.exit(0 if check(args.meta) else 1)


if __name__ == "__main__":
    main()
