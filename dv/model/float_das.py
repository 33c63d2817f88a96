#!/usr/bin/env python3
# =============================================================================
# float_das.py : floating-point delay-and-sum model for the accuracy target
# =============================================================================
"""Compares captured RF lines with a float delay-and-sum of the same input.

The model uses the programmed geometry, the same focus law, clamp rule,
coefficient bank and apodization ramps as the block, in float arithmetic with
no rounding or saturation. The error is reported relative to the RMS of a
full-scale sine at the 18-bit output (2^17 / sqrt(2)).
"""

import argparse
import glob
import json
import math
import sys

import numpy as np

TARGET_DBFS = -66.0
FULL_SCALE = 2.0**17
WIN_LOW = 224
WIN_HIGH = 256


def ramp(k, start, length, inc):
    weight = np.where(k < start, 0, (k - start) * inc)
    return np.where(k >= start + length, 32768, weight).astype(float)


def beamform(capture):
    samples = capture["samples"]
    first = capture["acq_first"]
    coef = np.array(capture["coef"], dtype=float)
    k = np.arange(samples)
    beam = np.zeros(samples)
    for ring in range(capture["rings"]):
        acq = np.array(capture["acq"][ring], dtype=float)
        q = capture["rho_sq"][ring] + (8.0 * k - capture["sag"][ring]) ** 2
        delay = 8 * k + np.rint(np.sqrt(q)).astype(np.int64)
        index = delay >> 4
        phase = delay & 15
        index = np.maximum(np.minimum(index, k + WIN_HIGH - 4), k - WIN_LOW + 3)
        taps = index[:, None] + np.arange(8)[None, :] - 3 - first
        focused = (coef[phase] * acq[taps]).sum(axis=1) / 2.0**11
        weight = ramp(k, capture["join"][ring], capture["ramp"][ring], capture["ramp_inc"][ring])
        beam += focused * weight / 2.0**16
    return beam


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("capture_dir")
    args = parser.parse_args()
    files = sorted(glob.glob(f"{args.capture_dir}/*.json"))
    if not files:
        print(f"accuracy: no capture in {args.capture_dir}")
        return 1
    failed = 0
    for name in files:
        with open(name, encoding="ascii") as handle:
            capture = json.load(handle)
        error = np.array(capture["out"], dtype=float) - beamform(capture)
        rms = math.sqrt(np.mean(error**2))
        dbfs = 20 * math.log10(max(rms, 1e-12) / (FULL_SCALE / math.sqrt(2)))
        verdict = "pass" if dbfs < TARGET_DBFS else "FAIL"
        failed += verdict == "FAIL"
        print(f"accuracy {capture['build']} tone {capture['tone_freq']:.3f} fs: "
              f"{dbfs:7.1f} dBFS RMS error, target < {TARGET_DBFS:.0f} dBFS, {verdict}")
    print(f"accuracy: {len(files) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
