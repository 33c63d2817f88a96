#!/usr/bin/env python3
# =============================================================================
# harmonic.py : harmonic-imaging figures of a point target
# =============================================================================
"""Harmonic-imaging figures of the point-target lines of the harmonic test.

Levels are envelope peaks within a few samples of the target depth. The
cancellation of an inverted line compares its peak with the float line of its
shot A alone, which the float model beamforms from the captured acquisitions.
The beam width is the full width at half the on-axis peak of one shot, taken
from the lateral profile.
"""

import argparse
import math
import os
import sys

import numpy as np

import float_das
import harmonic_bank
from float_das import MeasureError, field, integers, load

PLAN_NAME = "harmonic_plan.json"
FULL_SCALE = float(float_das.BEAM_MAX)
PEAK_SEARCH = 24

# Residual fundamental that section 4.16 allows at a shift of 1/17 of the beam
SHIFT_BOUND = 1.0 / 17.0
SHIFT_BOUND_DB = -20.0

KINDS = ("plain", "linear", "harmonic", "profile", "motion", "motion_harmonic", "flank",
         "flank_motion")


# =============================================================================
# Lines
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


def peak(values, depth):
    """Envelope peak near the depth, its level and its interpolated position."""
    env = envelope(np.asarray(values, dtype=float))
    low = max(int(math.floor(depth)) - PEAK_SEARCH, 0)
    high = min(int(math.ceil(depth)) + PEAK_SEARCH, env.size - 1)
    at = low + int(np.argmax(env[low:high + 1]))
    position = float(at)
    if 0 < at < env.size - 1:
        left, centre, right = env[at - 1], env[at], env[at + 1]
        bend = left - 2.0 * centre + right
        if bend < 0.0:
            position += 0.5 * (left - right) / bend
    return float(env[at]), position


def decibels(ratio):
    return 20.0 * math.log10(max(ratio, 1e-12))


class Line:
    """One captured line, its design output and its float model."""

    def __init__(self, directory, entry, header):
        self.name = field(entry, "file", PLAN_NAME)
        self.kind = field(entry, "kind", PLAN_NAME)
        if self.kind not in KINDS:
            raise MeasureError(f"{self.name}: unknown kind {self.kind}")
        self.inverted = field(entry, "inverted", PLAN_NAME)
        self.lateral = float(field(entry, "lateral", PLAN_NAME))
        self.motion = float(field(entry, "motion", PLAN_NAME))
        self.harmonic = float(field(entry, "harmonic", PLAN_NAME))
        capture = load(os.path.join(directory, self.name))
        self.capture = capture
        samples = header["samples"]
        for key in ("build", "rings", "spc", "samples"):
            if field(capture, key, self.name) != header[key]:
                raise MeasureError(f"{self.name}: {key} {capture[key]}, plan {header[key]}")
        if field(capture, "inverted", self.name) != self.inverted or capture["coded"]:
            raise MeasureError(f"{self.name}: inverted {capture['inverted']} coded "
                               f"{capture['coded']}, plan inverted {self.inverted}")
        if field(capture, "echo_transmit", self.name) != 1 or \
                field(capture, "two_way", self.name) != 1:
            raise MeasureError(f"{self.name}: echoes not made from the pulses that every ring sent")
        scatterers = (field(capture, "scatterers", self.name),
                      field(capture, "laterals", self.name),
                      field(capture, "harmonics", self.name))
        if len(scatterers[0]) != 1 or abs(scatterers[0][0] - header["depth"]) > 1e-4 or \
                abs(scatterers[1][0] - self.lateral) > 1e-4 or \
                abs(scatterers[2][0] - self.harmonic) > 1e-4 or \
                abs(field(capture, "shot_motion", self.name) - self.motion) > 1e-4:
            raise MeasureError(f"{self.name}: scatterer or motion differs from the plan")
        float_das.check_bank(capture, header["bank"], self.name)
        self.out = integers(field(capture, "out", self.name), (samples,), float_das.BEAM_MIN,
                            float_das.BEAM_MAX, f"{self.name} out")
        if self.inverted:
            self.model, self.shot_a, self.negated = float_das.inverted_line(capture, self.name)
        else:
            acquired = float_das.shot_acquisitions(capture, self.name)[0]
            acq = float_das.acquisitions(capture, self.name, acquired, samples)
            self.model = float_das.delay_and_sum(capture, acq.astype(float), samples, self.name)
            self.shot_a = self.model
            self.negated = False
        self.error = float_das.level(self.out - self.model)
        self.level, self.position = peak(self.out, header["depth"])
        self.single, _ = peak(self.shot_a, header["depth"])

    def cancellation(self):
        """Peak of the summed line against the peak of shot A alone, in dB."""
        return decibels(self.level / self.single)


def read(directory):
    plan = load(os.path.join(directory, PLAN_NAME))
    header = {key: field(plan, key, PLAN_NAME)
              for key in ("build", "rings", "spc", "samples", "seed", "depth", "amplitude",
                          "bank")}
    entries = field(plan, "lines", PLAN_NAME)
    if not isinstance(entries, list) or not entries:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    return header, [Line(directory, entry, header) for entry in entries]


def only(lines, kind):
    found = [line for line in lines if line.kind == kind]
    if len(found) != 1:
        raise MeasureError(f"{len(found)} {kind} lines, expected 1")
    return found[0]


def beam_width(lines):
    """Full width at half the on-axis peak of one shot, from the lateral profile."""
    profile = sorted([(0.0, only(lines, "plain").level)] +
                     [(line.lateral, line.level) for line in lines if line.kind == "profile"])
    if len(profile) < 3:
        raise MeasureError(f"{len(profile)} profile points, too few for a beam width")
    half = profile[0][1] / 2.0
    for (x0, y0), (x1, y1) in zip(profile, profile[1:]):
        if y1 < half <= y0:
            return 2.0 * (x0 + (x1 - x0) * (y0 - half) / (y0 - y1)), profile
    raise MeasureError(f"the profile never falls to half its peak within {profile[-1][0]} samples")


def fraction_text(shift, width):
    return f"{shift:.3f} samples = W/{width / shift:.1f}" if shift > 0 else "still"


# =============================================================================
# Figures
# =============================================================================

def report(directory):
    header, lines = read(directory)
    build = header["build"]
    depth = header["depth"]
    prefix = f"harmonic {build}:"
    figures = []

    def say(text, value):
        if not math.isfinite(value):
            raise MeasureError(f"figure not finite: {text}")
        figures.append(value)
        print(f"{prefix} {text}")

    def bound_crossing(where, points):
        """Shift at which the residual reaches the bound, between measured points."""
        crossing = None
        for (f0, c0), (f1, c1) in zip(points, points[1:]):
            if crossing is None and c0 <= SHIFT_BOUND_DB < c1:
                if f0 > 0:
                    t = (SHIFT_BOUND_DB - c0) / (c1 - c0)
                    crossing = math.exp(math.log(f0) + t * (math.log(f1) - math.log(f0)))
                else:
                    crossing = f1 * (SHIFT_BOUND_DB - c0) / (c1 - c0)
        if crossing is None:
            print(f"{prefix} {where}, residual of {SHIFT_BOUND_DB:.0f} dB not crossed between "
                  f"still and W/{1 / points[-1][0]:.1f}")
        else:
            say(f"{where}, residual reaches {SHIFT_BOUND_DB:.0f} dB at a shift of "
                f"W/{1 / crossing:.1f} (interpolated), section 4.16 gives about W/17", crossing)

    # harmonic-band bank as loaded
    coef = integers(lines[0].capture["coef"], (harmonic_bank.PHASES, harmonic_bank.TAPS),
                    harmonic_bank.COEF_MIN, harmonic_bank.COEF_MAX, "coef")
    inside, bank_lines = harmonic_bank.report_lines(coef, "as loaded")
    for text in bank_lines:
        print(f"{prefix} {text}")
    figures.append(inside["worst"])

    width, profile = beam_width(lines)
    say(f"beam width W {width:.3f} samples at depth {depth:.2f}, -6 dB of one shot over "
        f"{len(profile)} lateral offsets up to {profile[-1][0]:.1f} samples", width)

    plain = only(lines, "plain")
    say(f"one shot of the target peaks at {decibels(plain.level / FULL_SCALE):.1f} dBFS "
        f"({plain.level:.0f} LSB) at {plain.position:.2f}", plain.level)

    still = only(lines, "linear")
    say(f"still linear target, fundamental cancellation {still.cancellation():.1f} dB "
        f"(residual peak {still.level:.2f} LSB, shot A {still.single:.0f} LSB)",
        still.cancellation())

    harmonic = only(lines, "harmonic")
    offset = harmonic.position - depth
    say(f"still harmonic target (b {harmonic.harmonic:.0f} LSB against a "
        f"{header['amplitude']:.0f} LSB), harmonic peak {decibels(harmonic.level / FULL_SCALE):.1f}"
        f" dBFS at {harmonic.position:.2f} ({offset:+.2f} samples), "
        f"{decibels(harmonic.level / plain.level):.1f} dB against one shot's fundamental", offset)

    motions = sorted((line for line in lines if line.kind == "motion"), key=lambda line: line.motion)
    if not motions:
        raise MeasureError("no motion lines")
    points = [(0.0, still.cancellation())]
    for line in motions:
        fraction = line.motion / width
        value = line.cancellation()
        points.append((fraction, value))
        bound = ""
        if abs(fraction - SHIFT_BOUND) < 1e-3:
            held = value <= SHIFT_BOUND_DB
            bound = (f", section 4.16 expects below {SHIFT_BOUND_DB:.0f} dB at W/17, "
                     f"{'below' if held else 'above'}")
        say(f"motion {fraction_text(line.motion, width)} between shots, fundamental "
            f"cancellation {value:.1f} dB{bound}", value)

    bound_crossing("on the axis", points)

    moved = only(lines, "motion_harmonic")
    residual = [line for line in motions if abs(line.motion - moved.motion) < 1e-6]
    text = (f"harmonic target with motion {fraction_text(moved.motion, width)}, harmonic peak "
            f"{decibels(moved.level / FULL_SCALE):.1f} dBFS at {moved.position:.2f}, "
            f"{decibels(moved.level / harmonic.level):+.1f} dB against still")
    if residual:
        text += (f", residual fundamental {decibels(residual[0].level / moved.level):.1f} dB "
                 f"against it")
    say(text, moved.level)

    flank = only(lines, "flank")
    say(f"flank target at lateral {flank.lateral:.3f} (W/2), still, fundamental cancellation "
        f"{flank.cancellation():.1f} dB (shot A {decibels(flank.single / plain.single):.1f} dB "
        f"against the axis)", flank.cancellation())
    flanks = sorted((line for line in lines if line.kind == "flank_motion"),
                    key=lambda line: line.motion)
    if not flanks:
        raise MeasureError("no flank lines with motion")
    points = [(0.0, flank.cancellation())]
    for line in flanks:
        points.append((line.motion / width, line.cancellation()))
        say(f"flank target at lateral {line.lateral:.3f} (W/2), motion "
            f"{fraction_text(line.motion, width)}, fundamental cancellation "
            f"{line.cancellation():.1f} dB", line.cancellation())
    bound_crossing("on the flank", points)

    # every line against the float model of its captured acquisitions
    worst = max(line.error for line in lines)
    failed = sum(line.error >= float_das.TARGET_DBFS for line in lines)
    for line in lines:
        if line.error >= float_das.TARGET_DBFS:
            print(f"{prefix} {line.name} ({line.kind}): {line.error:.1f} dBFS RMS error against "
                  f"the float model, FAIL")
    verdict = "FAIL" if failed else "pass"
    print(f"{prefix} {len(figures)} figures, float model error worst {worst:.1f} dBFS RMS over "
          f"{len(lines)} lines, target < {float_das.TARGET_DBFS:.0f} dBFS, {failed} failed, "
          f"{verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("width", "report"))
    parser.add_argument("capture_dir")
    args = parser.parse_args()
    try:
        if args.action == "width":
            _, lines = read(args.capture_dir)
            width, _ = beam_width(lines)
            print(f"{width:.6f}")
            return 0
        return report(args.capture_dir)
    except MeasureError as error:
        print(f"harmonic: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
