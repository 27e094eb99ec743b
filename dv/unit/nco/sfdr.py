#!/usr/bin/env python3
"""Measure the NCO spurious-free dynamic range.

Runs the NCO channel capture for a set of frequency words and computes the
SFDR of the sine, the cosine and the complex exponential cos + j sin from a
Blackman-Harris windowed FFT of 65,536 consecutive output samples (the six
lanes interleaved in time order). A second capture sweeps 2^22 phases and
measures the error, the bias and the complex gain of the sine and cosine
against the exact 8388352 exp(j phase). The full set also bounds the error of
every phase from the model. Prints every figure, then PASS when all of them
reach the target.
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
FULL_SCALE = 256 * 32767
LANES = 6

# The oscillator resolves 2^29 phases, too many for one run, so the sweep
# steps by the golden ratio of a turn. Its 2^22 phases fall about 512 times
# into every segment of every quadrant, at well spread residuals.
SWEEP_SAMPLES = 1 << 22
SWEEP_FREQUENCY = 0x9E3779B9
SWEEP_OFFSET = 0x00000000
ERROR_LIMIT = 1.07
BIAS_LIMIT = 0.005
GAIN_LIMIT = 1e-9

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
DEFAULT_OFFSET = 0x01234567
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
    words = np.fromfile(path, dtype="<i4").astype(np.float64)
    if len(words) != 2 * SAMPLES:
        raise ValueError(f"{path} holds {len(words)} words, not {2 * SAMPLES}")
    sine, cosine = words[:SAMPLES], words[SAMPLES:]
    window = blackman_harris7(SAMPLES)
    results = {}
    results["sin"] = sfdr(np.fft.rfft(sine * window))
    results["cos"] = sfdr(np.fft.rfft(cosine * window))
    results["complex"] = sfdr(np.fft.fft((cosine + 1j * sine) * window))
    return results


def capture(args, offset, samples, frequencies, plusargs=None):
    plusargs = args.plusargs if plusargs is None else plusargs
    command = [args.sim, *plusargs, "--out", str(args.out), "--samples", str(samples),
               "--offset", f"0x{offset:08x}"]
    for frequency in frequencies:
        command += ["--freq", f"0x{frequency:08x}"]
    run = subprocess.run(command, capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    if run.returncode != 0:
        print(f"FAIL capture exited with status {run.returncode}")
    return run.returncode == 0


def sweep_figures(path):
    """Largest error by lane, mean error, bias toward the sign and complex gain error."""
    words = np.fromfile(path, dtype="<i4").astype(np.float64)
    if len(words) != 2 * SWEEP_SAMPLES:
        raise ValueError(f"{path} holds {len(words)} words, not {2 * SWEEP_SAMPLES}")
    sine, cosine = words[:SWEEP_SAMPLES], words[SWEEP_SAMPLES:]
    phase = (SWEEP_OFFSET + SWEEP_FREQUENCY * np.arange(SWEEP_SAMPLES, dtype=np.uint64)) % 2**32
    angle = 2 * np.pi * phase.astype(np.float64) / 2**32
    exact = FULL_SCALE * np.exp(1j * angle)
    largest = {}
    figures = {}
    for name, values, ideal in (("sin", sine, exact.imag), ("cos", cosine, exact.real)):
        error = values - ideal
        largest[name] = [float(np.abs(error[lane::LANES]).max()) for lane in range(LANES)]
        figures[f"{name} mean"] = float(np.mean(error))
        figures[f"{name} bias"] = float(np.mean(error * np.sign(ideal)))
    output = cosine + 1j * sine
    gain = np.vdot(exact, output) / np.vdot(exact, exact)
    return largest, figures, complex(gain - 1)


def bound(args):
    run = subprocess.run([args.sim, "--bound"], capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    if run.returncode != 0:
        print(f"FAIL bound exited with status {run.returncode}")
    return run.returncode == 0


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
    print(f"capturing {len(frequencies)} frequencies, {SAMPLES} samples each", flush=True)
    if not capture(args, DEFAULT_OFFSET, SAMPLES, frequencies):
        return 1

    # Capture the phase sweep. It writes no coverage, because it would
    # overwrite the data of the first run and takes no path that run missed.
    print(f"capturing the phase sweep, {SWEEP_SAMPLES} samples", flush=True)
    plusargs = [arg for arg in args.plusargs if not arg.startswith("+verilator+coverage+file+")]
    if not capture(args, SWEEP_OFFSET, SWEEP_SAMPLES, [SWEEP_FREQUENCY], plusargs):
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

    # Measure the error, the bias and the gain of the sweep
    largest, figures, gain = sweep_figures(args.out / f"nco_{SWEEP_FREQUENCY:08x}.bin")
    errors = 0
    for name, values in largest.items():
        print(f"phase sweep: largest {name} error by lane "
              + " ".join(f"{value:.4f}" for value in values) + " LSB", flush=True)
        if max(values) > ERROR_LIMIT:
            errors += 1
            print(f"FAIL {name} error {max(values):.4f} LSB beyond {ERROR_LIMIT} LSB")
    print("phase sweep: " + ", ".join(f"{name} {value:+.6f} LSB" for name, value in figures.items())
          + f", gain error {gain.real:+.2e} {gain.imag:+.2e}j", flush=True)
    for name, value in figures.items():
        if abs(value) > BIAS_LIMIT:
            errors += 1
            print(f"FAIL {name} {value:+.5f} LSB beyond {BIAS_LIMIT} LSB")
    if abs(gain) > GAIN_LIMIT:
        errors += 1
        print(f"FAIL gain error {abs(gain):.2e} beyond {GAIN_LIMIT:.0e}")

    # Bound every phase from the model, which the captures match bit for bit
    if args.set == "full" and not bound(args):
        errors += 1

    count = 3 * len(frequencies)
    if failures:
        print(f"FAIL sfdr: {failures} of {count} figures below {TARGET_DBC} dBc (lowest {lowest:.1f})")
    if failures or errors:
        return 1
    print(f"PASS sfdr: all {count} figures at or above {TARGET_DBC} dBc (lowest {lowest:.1f}), "
          f"bias within {BIAS_LIMIT} LSB, gain error {abs(gain):.1e}")
    return 0

if __name__ == "__main__":
    sys.exit(main())
