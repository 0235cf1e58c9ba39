#!/usr/bin/env python3
# =============================================================================
# range_doppler.py : range and Doppler check of a captured CPI
# =============================================================================

import argparse
import json
import sys
from pathlib import Path

import numpy as np

LIGHT_SPEED = 299792458.0
SEARCH_CELLS = 3
DETECTION_DB = 12.0


# =============================================================================
# Capture files
# =============================================================================

def read_iq(path, shape):
    raw = np.fromfile(path, dtype="<i2").astype(np.float64)
    if raw.size != 2 * int(np.prod(shape)):
        sys.exit(f"{path}: {raw.size // 2} complex samples, expected shape {shape}")
    return (raw[0::2] + 1j * raw[1::2]).reshape(shape)


def write_iq(path, data):
    clipped = np.clip(np.round(data), -32768, 32767)
    interleaved = np.empty(2 * data.size, dtype="<i2")
    interleaved[0::2] = clipped.real.ravel()
    interleaved[1::2] = clipped.imag.ravel()
    interleaved.tofile(path)


def load_capture(meta_path):
    meta = json.loads(Path(meta_path).read_text())
    folder = Path(meta_path).parent
    shape = (meta["pulses"], meta["samples"], meta.get("channels", 1))
    data = read_iq(folder / meta["data"], shape)
    reference = read_iq(folder / meta["reference"], (meta["reference_samples"],))
    return meta, data, reference


# =============================================================================
# Processing
# =============================================================================

def range_doppler(data, reference):
    """Matched filter along fast time, then a windowed FFT across pulses."""
    pulses, samples = data.shape
    length = 1 << int(np.ceil(np.log2(samples + reference.size)))
    matched = np.conj(np.fft.fft(reference, length))
    compressed = np.fft.ifft(np.fft.fft(data, length, axis=1) * matched, axis=1)[:, :samples]
    window = np.hanning(pulses)[:, None] if pulses > 1 else np.ones((1, 1))
    return np.fft.fftshift(np.fft.fft(compressed * window, axis=0), axes=0)


def expected_targets(meta):
    """Range at the CPI centre and radial velocity of every target.

    A target given as a range and a radial velocity moves along the line of
    sight. A target given as a position and a velocity in the plane is
    tracked from the platform, pulse by pulse, and its radial velocity is the
    mean rate of range over the CPI."""
    pri = meta["pri_s"]
    pulses = meta["pulses"]
    platform = meta.get("platform")
    expected = []
    for target in meta["targets"]:
        if "position_m" not in target:
            centre = target["range_m"] + target["velocity_mps"] * pri * (pulses - 1) / 2.0
            expected.append((centre, target["velocity_mps"]))
            continue
        time = np.array([0.0, (pulses - 1) / 2.0, pulses - 1.0]) * pri
        relative = np.asarray(target["position_m"]) - np.asarray(platform["position_m"])
        velocity = np.asarray(target["velocity_mps"]) - np.asarray(platform["velocity_mps"])
        ranges = np.hypot(relative[0] + velocity[0] * time, relative[1] + velocity[1] * time)
        radial = (ranges[2] - ranges[0]) / time[2] if pulses > 1 else 0.0
        expected.append((ranges[1], radial))
    return expected


def isolated(expected, index, range_cell, doppler_cell):
    own_range, own_velocity = expected[index]
    for other_index, (other_range, other_velocity) in enumerate(expected):
        if other_index == index:
            continue
        near_range = abs(other_range - own_range) < 4 * range_cell
        near_doppler = abs(other_velocity - own_velocity) < 4 * doppler_cell
        if near_range and near_doppler:
            return False
    return True


def check(meta, data, reference):
    fs = meta["sample_rate_hz"]
    wavelength = LIGHT_SPEED / meta["carrier_hz"]
    pri = meta["pri_s"]
    pulses = meta["pulses"]
    range_cell = LIGHT_SPEED / (2.0 * meta["bandwidth_hz"])
    metres_per_sample = LIGHT_SPEED / (2.0 * fs)
    first_range = meta["delay_offset_samples"] * metres_per_sample
    velocity_cell = wavelength / (2.0 * pri * pulses)
    expected = expected_targets(meta)

    passed = failed = 0
    for channel in range(data.shape[2]):
        image = np.abs(range_doppler(data[:, :, channel], reference))
        floor = np.median(image) + 1e-12
        for index, (centre, radial) in enumerate(expected):
            name = f"target {index} channel {channel}"
            if not isolated(expected, index, range_cell, velocity_cell):
                print(f"FAIL {name}: not isolated in range and Doppler, so it cannot be checked")
                failed += 1
                continue

            # Expected cell: echo range over the CPI centre, Doppler -2v/lambda
            range_index = (centre - first_range) / metres_per_sample
            doppler = -2.0 * radial / wavelength
            doppler_bin = doppler * pri * pulses
            doppler_index = (np.round(doppler_bin) + pulses // 2) % pulses

            span = int(np.ceil(SEARCH_CELLS * range_cell / metres_per_sample))
            low = max(0, int(range_index) - span)
            high = min(image.shape[1], int(range_index) + span + 1)
            rows = [(int(doppler_index) + k) % pulses for k in range(-SEARCH_CELLS, SEARCH_CELLS + 1)]
            if low >= high:
                print(f"FAIL {name}: expected range {centre:.2f} m outside the capture")
                failed += 1
                continue
            region = image[rows][:, low:high]
            row, column = np.unravel_index(np.argmax(region), region.shape)
            found_range = first_range + (low + column) * metres_per_sample
            found_bin = (rows[row] - pulses // 2 + pulses / 2.0) % pulses - pulses / 2.0
            bin_error = (found_bin - doppler_bin + pulses / 2.0) % pulses - pulses / 2.0
            level = 20.0 * np.log10(region[row, column] / floor)

            ok = abs(found_range - centre) <= range_cell and abs(bin_error) <= 1.0 and level >= DETECTION_DB
            print(f"{'PASS' if ok else 'FAIL'} {name}: range {found_range:.2f} m (expected {centre:.2f}, "
                  f"cell {range_cell:.2f}), Doppler bin {found_bin:+.0f} (expected {doppler_bin:+.2f}), "
                  f"peak {level:.1f} dB over the median")
            passed += ok
            failed += not ok
    return passed, failed


# =============================================================================
# Synthetic capture of point targets, for checking the processing alone
# =============================================================================

def synthesize(meta_path, pulses, samples, seed):
    rng = np.random.default_rng(seed)
    fs = 1.536e9
    bandwidth = 300e6
    width = 512
    t = (np.arange(width) - width / 2) / fs
    chirp = 8000.0 * np.exp(1j * np.pi * bandwidth / (width / fs) * t * t)
    carrier = 9.6e9
    pri = 40e-6
    offset = 4 * 400
    metres_per_sample = LIGHT_SPEED / (2.0 * fs)
    targets = []
    data = np.zeros((pulses, samples, 1), dtype=complex)
    for _ in range(3):
        target = {"range_m": (offset + rng.uniform(200, samples - width - 200)) * metres_per_sample,
                  "velocity_mps": rng.uniform(-30, 30)}
        targets.append(target)
        for p in range(pulses):
            r = target["range_m"] + target["velocity_mps"] * pri * p
            delay = r / metres_per_sample - offset
            whole = int(np.floor(delay))
            frac = delay - whole
            amplitude = 0.2 * np.exp(-2j * np.pi * 2.0 * r * carrier / LIGHT_SPEED)
            echo = np.zeros(samples, dtype=complex)
            echo[whole:whole + width] += (1 - frac) * chirp
            echo[whole + 1:whole + 1 + width] += frac * chirp
            data[p, :, 0] += amplitude * echo
    data += rng.normal(0, 3, data.shape) + 1j * rng.normal(0, 3, data.shape)
    folder = Path(meta_path).parent
    folder.mkdir(parents=True, exist_ok=True)
    write_iq(folder / "capture.bin", data)
    write_iq(folder / "reference.bin", chirp)
    meta = {"sample_rate_hz": fs, "carrier_hz": carrier, "bandwidth_hz": bandwidth, "pri_s": pri,
            "pulses": pulses, "samples": samples, "channels": 1, "delay_offset_samples": offset,
            "data": "capture.bin", "reference": "reference.bin", "reference_samples": width,
            "targets": targets}
    Path(meta_path).write_text(json.dumps(meta, indent=1) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Range-compress and Doppler-process a captured CPI")
    parser.add_argument("capture", help="capture description (JSON)")
    parser.add_argument("--synthesize", action="store_true",
                        help="write a synthetic capture of three point targets to the given path first")
    parser.add_argument("--pulses", type=int, default=64)
    parser.add_argument("--samples", type=int, default=4096)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    if args.synthesize:
        synthesize(args.capture, args.pulses, args.samples, args.seed)
    meta, data, reference = load_capture(args.capture)
    passed, failed = check(meta, data, reference)
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 and passed > 0 else 1)


if __name__ == "__main__":
    main()
