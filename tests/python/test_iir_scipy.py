#!/usr/bin/env python3
"""Cross-check of the C datapath model's IIR sections against scipy.signal.lfilter.

Builds the model's self-test and stimulus driver with cc, runs the self-test, then runs the
driver over step, pulse and noise stimuli for several coefficient pairs and compares each
section's fixed-point output with the exact recursion y[n] = y[n-1] + k (u[n] - y[n-1]) on
the same section input (the model's baseline-corrected difference d). The bound is the
one the specification states under "Bound against a floating-point filter": 8/k1 integer
units for section 1 and 8/k1 + 8/k2 for section 2 fed by section 1, plus 1e-9.
"""

import argparse
import os
import shutil
import subprocess
import sys

import numpy as np
from scipy.signal import lfilter

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FRAC_SCALE = 4096.0  # Q15.12
CODE_MAX = 16383
DOUBLE_ROUNDING = 1e-9
SAMPLES = 20000
BASELINE = 2000

# Channel configuration word: holdoff 32, guard 64, shift 6, positive, enabled; and the
# same with negative polarity and a slow, wide-guard baseline.
CFG_DEFAULT = (32 << 24) | (64 << 8) | (6 << 4) | 0x1
CFG_NEGATIVE_SLOW = (8 << 24) | (16383 << 8) | (12 << 4) | 0x3

# (k1, k2) coefficient codes: small, large, mixed and the reset default.
COEF_PAIRS = [
    (64, 64),
    (64, 0xFFFF),
    (0xFFFF, 64),
    (0xFFFF, 0xFFFF),
    (0x4000, 0x4000),
    (1, 3),
    (257, 4099),
    (0x8000, 100),
]


def build(build_dir):
    """Compiles the self-test and the driver; returns their paths."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise SystemExit("FAIL: cc not found on PATH; the C model cannot be built")
    sources = [os.path.join(REPO, "model", "cedar_dp_model.c")]
    flags = ["-std=c99", "-O2", "-Wall", "-Wextra", "-Werror"]
    binaries = {}
    for name in ("cedar_dp_selftest", "cedar_dp_run"):
        out = os.path.join(build_dir, name)
        main = os.path.join(REPO, "model", "tools", name + ".c")
        subprocess.run([compiler] + flags + ["-o", out, main] + sources, check=True)
        binaries[name] = out
    return binaries


def stimulus_steps(rng):
    """DC offset steps of both signs and many sizes, including to the rails."""
    codes = np.full(SAMPLES, BASELINE, dtype=np.int64)
    position = 200
    while position < SAMPLES:
        length = int(rng.integers(50, 3000))
        level = int(rng.choice([BASELINE + int(rng.integers(-2000, 14000)), 0, CODE_MAX]))
        codes[position:position + length] = level
        position += length + int(rng.integers(0, 500))
    return np.clip(codes, 0, CODE_MAX)


def stimulus_pulses(rng):
    """Pulses of both polarities, double-exponential shape, random amplitude and spacing."""
    codes = np.full(SAMPLES, float(BASELINE))
    position = 100
    time = np.arange(400, dtype=float)
    while position < SAMPLES - 400:
        amplitude = float(rng.uniform(4.0, 14000.0)) * (1 if rng.random() < 0.6 else -0.14)
        rise = float(rng.uniform(1.0, 6.0))
        fall = float(rng.uniform(rise + 1.0, 60.0))
        shape = np.exp(-time / fall) - np.exp(-time / rise)
        shape /= shape.max()
        codes[position:position + 400] += amplitude * shape
        position += int(rng.integers(20, 600))
    return np.clip(np.rint(codes), 0, CODE_MAX).astype(np.int64)


def stimulus_noise(rng):
    """Gaussian noise on a wandering baseline."""
    wander = np.cumsum(rng.normal(0.0, 2.0, SAMPLES))
    codes = BASELINE + 3000 + wander + rng.normal(0.0, 40.0, SAMPLES)
    return np.clip(np.rint(codes), 0, CODE_MAX).astype(np.int64)


def stimulus_full_range(rng):
    """Uniform codes over the whole range, with runs of the over-range codes 0 and 16383."""
    codes = rng.integers(0, CODE_MAX + 1, SAMPLES)
    for _ in range(40):
        start = int(rng.integers(0, SAMPLES - 100))
        codes[start:start + int(rng.integers(1, 100))] = int(rng.choice([0, CODE_MAX]))
    return codes.astype(np.int64)


STIMULI = [
    ("steps", stimulus_steps, CFG_DEFAULT, 101),
    ("pulses", stimulus_pulses, CFG_DEFAULT, 202),
    ("pulses_negative_cfg", stimulus_pulses, CFG_NEGATIVE_SLOW, 303),
    ("noise", stimulus_noise, CFG_DEFAULT, 404),
    ("full_range", stimulus_full_range, CFG_NEGATIVE_SLOW, 505),
]


def run_case(driver, build_dir, name, codes, cfg_word, k1, k2):
    """Writes the stimulus, runs the model, returns (d, y1, y2) as arrays."""
    path = os.path.join(build_dir, "stim_%s_k%d_%d.txt" % (name, k1, k2))
    with open(path, "w", encoding="ascii") as handle:
        handle.write("# channel code ts running k1 k2 thr cfg_word\n")
        for index, code in enumerate(codes):
            handle.write("0 %d %d 1 %d %d 100 0x%08x\n" % (code, index, k1, k2, cfg_word))
    result = subprocess.run([driver, path], check=True, capture_output=True, text=True)
    rows = [line.split() for line in result.stdout.splitlines()]
    if len(rows) != len(codes):
        raise RuntimeError("driver returned %d lines for %d samples" % (len(rows), len(codes)))
    d = np.array([int(row[0]) for row in rows], dtype=float)
    y1 = np.array([int(row[1]) for row in rows], dtype=float) / FRAC_SCALE
    y2 = np.array([int(row[2]) for row in rows], dtype=float) / FRAC_SCALE
    return d, y1, y2


def section(k_code, u):
    k = k_code / 65536.0
    return lfilter([k], [1.0, k - 1.0], u)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(REPO, "build", "py", "test_iir_scipy"))
    args = parser.parse_args()
    os.makedirs(args.build_dir, exist_ok=True)

    binaries = build(args.build_dir)
    selftest = subprocess.run([binaries["cedar_dp_selftest"]], capture_output=True, text=True)
    print(selftest.stdout.strip())
    if selftest.returncode != 0:
        print("FAIL: model self-test")
        return 1

    failed = 0
    worst_ratio = 0.0
    worst_text = ""
    for name, generator, cfg_word, seed in STIMULI:
        codes = generator(np.random.default_rng(seed))
        for k1, k2 in COEF_PAIRS:
            d, y1, y2 = run_case(binaries["cedar_dp_run"], args.build_dir, name, codes, cfg_word,
                                 k1, k2)
            ref1 = section(k1, d)
            ref2 = section(k2, ref1)
            ref2_alone = section(k2, y1)  # section 2 on section 1's fixed-point output
            checks = [
                ("y1", np.max(np.abs(y1 - ref1)), 8.0 / k1 + DOUBLE_ROUNDING),
                ("y2", np.max(np.abs(y2 - ref2)), 8.0 / k1 + 8.0 / k2 + DOUBLE_ROUNDING),
                ("y2 on y1", np.max(np.abs(y2 - ref2_alone)), 8.0 / k2 + DOUBLE_ROUNDING),
            ]
            for label, error, bound in checks:
                verdict = "ok" if error <= bound else "FAIL"
                text = "%-20s k1=0x%04x k2=0x%04x %-8s worst |err| %.3e bound %.3e %s" % (
                    name, k1, k2, label, error, bound, verdict)
                print(text)
                if error > bound:
                    failed += 1
                if error / bound > worst_ratio:
                    worst_ratio = error / bound
                    worst_text = text
            if np.max(np.abs(d)) == 0:
                print("FAIL: %s drives no signal into the filter" % name)
                failed += 1

    print("worst error against its bound: %.6f of the bound (%s)" % (worst_ratio, worst_text))
    if failed:
        print("FAIL: %d checks beyond the bound" % failed)
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
