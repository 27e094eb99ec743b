#!/usr/bin/env python3
"""Measure the NCO spurious-free dynamic range.

Runs the NCO channel capture for a set of frequency words and computes the
SFDR of the sine, the cosine and the complex exponential cos + j sin from a
Blackman-Harris windowed FFT of 65,536 consecutive output samples (the six
lanes interleaved in time order). Prints every figure, then PASS when all of
them reach the target.
"""

import argparse
import math
import pathlib
import subprocess
import sys

import numpy as np

TARGET_DBC = 85.0
SAMPLES = 65536
MAIN_LOBE_BINS = 8

# Many low bits set, irrational-looking ratios, near Nyquist, rational and low
FULL_SET = [
    0x0ABCDFFF,
    0x01FFFFFF,
    0x3FFFFFFF,
    int(2**32 * (math.sqrt(5) - 1) / 2 / 7) | 1,
    int(2**32 / math.pi / 4) | 1,
    int(2**32 / math.e / 3),
    0x7F3FFFFF,
    0x7FFFF001,
    0x2AAAAAAB,
    0x12345679,
    0x00100001,
    0x55555555,
]
QUICK_SET = [FULL_SET[0], FULL_SET[3], FULL_SET[4], FULL_SET[6], FULL_SET[10]]


def blackman_harris7(length):
    coefficients = [
        0.27105140069342,
        0.43329793923448,
        0.21812299954311,
        0.06592544638803,
        0.01081174209837,
        0.00077658482522,
        0.00001388721735,
    ]
    x = 2 * np.pi * np.arange(length) / length
    return sum(((-1) ** k) * a * np.cos(k * x) for k, a in enumerate(coefficients))


def sfdr(spectrum):
    """Carrier power over the largest bin outside the carrier's main lobe, in dB."""
    power = np.abs(spectrum) ** 2
    carrier = int(np.argmax(power))
    spurs = power.copy()
    length = len(power)
    for offset in range(-MAIN_LOBE_BINS, MAIN_LOBE_BINS + 1):
        index = carrier + offset
        if 0 <= index < length:
            spurs[index] = 0.0
    spur = int(np.argmax(spurs))
    return 10 * math.log10(power[carrier] / max(spurs[spur], 1e-30)), carrier, spur


def measure(path):
    words = np.fromfile(path, dtype="<i2").astype(np.float64)
    sine, cosine = words[:SAMPLES], words[SAMPLES:]
    window = blackman_harris7(SAMPLES)
    results = {}
    results["sin"] = sfdr(np.fft.rfft(sine * window))
    results["cos"] = sfdr(np.fft.rfft(cosine * window))
    results["complex"] = sfdr(np.fft.fft((cosine + 1j * sine) * window))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True, help="NCO channel capture program")
    parser.add_argument("--out", required=True, type=pathlib.Path, help="capture folder")
    parser.add_argument("--set", choices=["quick", "full"], default="full")
    parser.add_argument("plusargs", nargs="*", help="simulator plusargs")
    args = parser.parse_args()

    frequencies = QUICK_SET if args.set == "quick" else FULL_SET
    args.out.mkdir(parents=True, exist_ok=True)

    # Capture every frequency in one simulation
    command = [args.sim, *args.plusargs, "--out", str(args.out), "--samples", str(SAMPLES)]
    for frequency in frequencies:
        command += ["--freq", f"0x{frequency:08x}"]
    print(f"capturing {len(frequencies)} frequencies, {SAMPLES} samples each", flush=True)
    run = subprocess.run(command, capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    if run.returncode != 0:
        print(f"FAIL capture exited with status {run.returncode}")
        return 1

    # Measure and compare with the target
    lowest = math.inf
    failures = 0
    for frequency in frequencies:
        results = measure(args.out / f"nco_{frequency:08x}.bin")
        figures = []
        for name, (value, carrier, spur) in results.items():
            lowest = min(lowest, value)
            if value < TARGET_DBC:
                failures += 1
            figures.append(f"{name} {value:6.1f} dBc (spur bin {spur})")
        print(f"frequency 0x{frequency:08x} ({frequency / 2**32:.6f} fs): " + ", ".join(figures),
              flush=True)

    count = 3 * len(frequencies)
    if failures:
        print(f"FAIL sfdr: {failures} of {count} figures below {TARGET_DBC} dBc (lowest {lowest:.1f})")
        return 1
    print(f"PASS sfdr: all {count} figures at or above {TARGET_DBC} dBc (lowest {lowest:.1f})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
