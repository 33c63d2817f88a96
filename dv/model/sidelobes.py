#!/usr/bin/env python3
# =============================================================================
# sidelobes.py : point-target figures of compressed lines
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

import float_das
from float_das import MeasureError, field, integers, load

PLAN_NAME = "sidelobes_plan.json"
BEAM_MIN, BEAM_MAX = float_das.BEAM_MIN, float_das.BEAM_MAX

# the echo pulse reaches this far beyond the code span on either side
PULSE_REACH = 16
PULSE_SPAN = 12.0

# pulser code to the value it sends
PULSER_VALUES = {1: 1, 3: -1}

# The peak is searched this close to the scatterer, because another
# scatterer's sidelobes must not be taken for it.
PEAK_SEARCH = 24


# =============================================================================
# Figures
# =============================================================================

def envelope(values):
    """Magnitude of the analytic signal."""
    count = values.size
    spectrum = np.fft.fft(values)
    gain = np.zeros(count)
    gain[0] = 1.0
    gain[1:(count + 1) // 2] = 2.0
    if count % 2 == 0:
        gain[count // 2] = 1.0
    return np.abs(np.fft.ifft(spectrum * gain))


def crossing(env, start, step, level):
    """Fractional position where env falls below level, walking from start."""
    k = start
    while 0 <= k + step < env.size and env[k + step] >= level:
        k += step
    if not 0 <= k + step < env.size:
        return float(k)
    high, low = env[k], env[k + step]
    return k + step * (high - level) / (high - low)


def main_lobe_edge(env, peak, step, limit):
    """First local minimum after the envelope has fallen below half the peak."""
    k = peak
    half = env[peak] / 2.0
    while abs(k - peak) < limit and 0 <= k + step < env.size and env[k + step] >= half:
        k += step
    while abs(k - peak) < limit and 0 <= k + step < env.size and env[k + step] < env[k]:
        k += step
    return k


def point_figures(line, depth, span):
    env = envelope(line.astype(float))
    low = max(int(math.floor(depth)) - PEAK_SEARCH, 0)
    high = min(int(math.ceil(depth)) + PEAK_SEARCH, env.size - 1)
    peak = low + int(np.argmax(env[low:high + 1]))
    if env[peak] <= 0.0:
        raise MeasureError(f"no echo near depth {depth:.2f}")

    # parabolic peak between samples
    position = float(peak)
    if 0 < peak < env.size - 1:
        left, centre, right = env[peak - 1], env[peak], env[peak + 1]
        bend = left - 2.0 * centre + right
        if bend < 0.0:
            position += 0.5 * (left - right) / bend

    width = crossing(env, peak, 1, env[peak] / 2.0) - crossing(env, peak, -1, env[peak] / 2.0)
    reach = span + PULSE_REACH
    first = main_lobe_edge(env, peak, -1, reach)
    last = main_lobe_edge(env, peak, 1, reach)
    window = np.arange(max(peak - reach, 0), min(peak + reach, env.size - 1) + 1)
    side = (window < first) | (window > last)
    main_energy = float(np.sum(env[first:last + 1] ** 2))
    side_energy = float(np.sum(env[window[side]] ** 2))
    peak_side = float(np.max(env[window[side]])) if side.any() else 0.0
    return {
        "peak": position,
        "offset": position - depth,
        "width": width,
        "psl": 20.0 * math.log10(max(peak_side, 1e-12) / env[peak]),
        "isl": 10.0 * math.log10(max(side_energy, 1e-24) / main_energy),
        "level": env[peak],
    }


def chip_values(capture):
    """Signed pulser values of the chip waveform, the first L pattern samples."""
    codes = field(capture, "pattern", "capture")
    values = [PULSER_VALUES.get(code, 0) for code in codes[:capture["chip_len"]]]
    if not any(values):
        raise MeasureError("the chip waveform sends nothing")
    return values


def ideal_line(capture, depth):
    """Compressed echo of an unstretched code of the chips as sent, the same on every ring."""
    samples = capture["samples"]
    freq = field(capture, "pulse_freq", "capture")
    width = field(capture, "pulse_width", "capture")
    k = np.arange(samples + float_das.COMP_LOOKAHEAD, dtype=float)
    taps = np.array(capture["filter"], dtype=float)
    chip = chip_values(capture)
    total = np.zeros(samples)
    for code in [capture["code_a"], capture["code_b"]][:2 if capture["paired"] else 1]:
        beam = np.zeros(k.size)
        for j, sign in enumerate(code):
            for i, value in enumerate(chip):
                offset = k - depth - j * capture["chip_len"] - i
                pulse = np.cos(2.0 * np.pi * freq * offset) * np.exp(-(offset / width) ** 2)
                beam += sign * value * np.where(np.abs(offset) <= PULSE_SPAN, pulse, 0.0)
        total += float_das.correlate(beam, taps, code, capture["chip_len"], samples)
    return total


def text(figures):
    return (f"peak {figures['peak']:7.2f} ({figures['offset']:+.2f}), "
            f"main lobe {figures['width']:5.2f} samples at -6 dB, "
            f"PSL {figures['psl']:6.1f} dB, ISL {figures['isl']:6.1f} dB")


# =============================================================================
# Measure
# =============================================================================

def measure(directory):
    plan = load(os.path.join(directory, PLAN_NAME))
    build = field(plan, "build", PLAN_NAME)
    lines = field(plan, "lines", PLAN_NAME)
    if not isinstance(lines, list) or not lines:
        raise MeasureError(f"{PLAN_NAME}: no lines")

    failed = 0
    points = 0
    for line in lines:
        name = field(line, "file", PLAN_NAME)
        code = field(line, "name", PLAN_NAME)
        try:
            capture = load(os.path.join(directory, name))
            for key in ("paired", "chips", "chip_len"):
                if field(capture, key, name) != field(line, key, PLAN_NAME):
                    raise MeasureError(f"{key} {capture[key]}, plan {line[key]}")
            if field(capture, "echo_transmit", name) != 1 or field(capture, "two_way", name) != 1:
                raise MeasureError("echoes not made from the chips that every ring sent")
            samples = field(capture, "samples", name)
            out = integers(field(capture, "out", name), (samples,), BEAM_MIN, BEAM_MAX,
                           f"{name} out")
            if np.any((out == BEAM_MIN) | (out == BEAM_MAX)):
                raise MeasureError("line reaches the 18-bit limit")
            model = float_das.compressed_line(capture, name)
            depths = field(capture, "scatterers", name)
            if depths != field(line, "scatterers", PLAN_NAME) or not depths:
                raise MeasureError(f"scatterers {depths}, plan {line['scatterers']}")
            span = (capture["chips"] - 1) * capture["chip_len"]
            rows = [(depth, point_figures(out, depth, span), point_figures(model, depth, span),
                     point_figures(ideal_line(capture, depth), depth, span))
                    for depth in depths]
        except MeasureError as problem:
            print(f"sidelobes {build} {code} {name}: error: {problem}, FAIL")
            failed += 1
            continue

        kind = "pair" if capture["paired"] else "line"
        for depth, design, reference, ideal in rows:
            values = list(design.values()) + list(reference.values()) + list(ideal.values())
            if not all(math.isfinite(value) for value in values):
                print(f"sidelobes {build} {code} depth {depth:.2f}: figures not finite, FAIL")
                failed += 1
                continue
            points += 1
            print(f"sidelobes {build} {code} {kind} {capture['chips']}x{capture['chip_len']} "
                  f"(span {span}) depth {depth:7.2f}: design {text(design)}; "
                  f"float model {text(reference)}; unstretched code {text(ideal)}")

    verdict = "FAIL" if failed else "pass"
    print(f"sidelobes {build}: {points} points measured on {len(lines)} lines, "
          f"no numeric target in the requirements, {failed} failed, {verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("capture_dir")
    args = parser.parse_args()
    try:
        return measure(args.capture_dir)
    except MeasureError as error:
        print(f"sidelobes: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
