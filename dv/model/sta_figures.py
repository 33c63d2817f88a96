#!/usr/bin/env python3
# =============================================================================
# sta_figures.py : point-target figures of STA and zoned lines
# =============================================================================
"""Lateral width, peak sidelobe and motion loss of the STA test's lines.

Every line holds the same point targets at several depths, each offset
laterally by its own distance. The level of a target is the envelope peak
near its depth, and a lateral profile collects that level over the lines of
one mode. The width is the full width at half the on-axis level, and the
peak sidelobe is the highest level past the first minimum below half that
level. The motion loss compares the on-axis level of an STA line whose
targets drift across the beam during the line with that of the still line.
"""

import argparse
import math
import os
import sys

import float_das
from float_das import MeasureError, field, integers, load
from harmonic import decibels, peak

PLAN_NAME = "sta_plan.json"
FULL_SCALE = float(float_das.BEAM_MAX)
CLOCK_HZ = 64e6

MODES = {"sta": "STA", "single": "single zone", "zones": "four zones"}
KINDS = tuple(MODES) + ("motion",)
LOSS_LEVELS_DB = (1.0, 3.0)


# =============================================================================
# Lines
# =============================================================================

class Line:
    """One captured line: its targets, their levels and, with acquisitions, its float error."""

    def __init__(self, directory, entry, header):
        self.name = field(entry, "file", PLAN_NAME)
        self.kind = field(entry, "kind", PLAN_NAME)
        if self.kind not in KINDS:
            raise MeasureError(f"{self.name}: unknown kind {self.kind}")
        capture = load(os.path.join(directory, self.name))
        for key in ("build", "rings", "spc", "samples"):
            if field(capture, key, self.name) != header[key]:
                raise MeasureError(f"{self.name}: {key} {capture[key]}, plan {header[key]}")
        if field(capture, "echo_transmit", self.name) != 1 or \
                field(capture, "two_way", self.name) != 1:
            raise MeasureError(f"{self.name}: echoes not made from the pulses that every ring sent")
        sta = self.kind in ("sta", "motion")
        if field(capture, "sta", self.name) != int(sta):
            raise MeasureError(f"{self.name}: STA flag {capture['sta']} in a {self.kind} line")
        depths = field(capture, "scatterers", self.name)
        if len(depths) != len(header["depths"]) or \
                any(abs(a - b) > 1e-4 for a, b in zip(depths, header["depths"])):
            raise MeasureError(f"{self.name}: targets at {depths}, plan {header['depths']}")
        self.laterals = [float(value) for value in field(capture, "laterals", self.name)]
        self.speeds = [float(value) for value in field(capture, "lateral_speeds", self.name)]
        if len(self.laterals) != len(depths) or len(self.speeds) != len(depths):
            raise MeasureError(f"{self.name}: lateral offsets or speeds missing")
        if self.kind != "motion" and any(self.speeds):
            raise MeasureError(f"{self.name}: targets move in a still line")
        shots = field(capture, "shots", self.name)
        self.t0 = [int(field(shot, "t0_cycle", self.name)) for shot in shots]
        self.out = integers(field(capture, "out", self.name), (header["samples"],),
                            float_das.BEAM_MIN, float_das.BEAM_MAX, f"{self.name} out")
        self.levels = [peak(self.out, depth)[0] for depth in header["depths"]]
        self.error = None
        if field(entry, "acquisitions", PLAN_NAME):
            self.error = float_das.level(self.out - self.model(capture, header["samples"]))

    def model(self, capture, samples):
        if self.kind in ("sta", "motion"):
            return float_das.sta_line(capture, self.name)
        if len(capture["shots"]) != 1:
            raise MeasureError(f"{self.name}: {len(capture['shots'])} firings, the float model "
                               "takes a single-zone line")
        acq = float_das.acquisitions(capture, self.name, capture["shots"][0]["acq"], samples)
        return float_das.delay_and_sum(capture, acq.astype(float), samples, self.name)

    def shift(self, target):
        """Lateral shift of a target between the first and the last firing."""
        return self.speeds[target] * (self.t0[-1] - self.t0[0])


def read(directory):
    plan = load(os.path.join(directory, PLAN_NAME))
    header = {key: field(plan, key, PLAN_NAME)
              for key in ("build", "rings", "spc", "samples", "seed", "depths", "sta_mask")}
    entries = field(plan, "lines", PLAN_NAME)
    if not isinstance(entries, list) or not entries:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    return header, [Line(directory, entry, header) for entry in entries]


# =============================================================================
# Profiles
# =============================================================================

def profile(lines, kind, target):
    """Level of one target over its lateral offset, on the axis first."""
    points = sorted((abs(line.laterals[target]), line.levels[target])
                    for line in lines if line.kind == kind)
    if len(points) < 4 or points[0][0] != 0.0:
        raise MeasureError(f"{MODES[kind]} profile of target {target}: {len(points)} points, "
                           "none on the axis or too few")
    return points


def width(points):
    """Full width at half the on-axis level."""
    half = points[0][1] / 2.0
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y1 < half <= y0:
            return 2.0 * (x0 + (x1 - x0) * (y0 - half) / (y0 - y1))
    raise MeasureError(f"the profile never falls to half its peak within {points[-1][0]:.1f} "
                       "samples")


def sidelobe(points):
    """Highest level past the first minimum below -6 dB against the axis, and its offset."""
    levels = [level for _, level in points]
    for i in range(1, len(levels) - 1):
        if levels[i] <= levels[i + 1] and levels[i] < levels[0] / 2.0:
            best = max(range(i + 1, len(levels)), key=lambda j: levels[j])
            return decibels(levels[best] / levels[0]), points[best][0]
    return None


def crossing(points, level_db):
    """Shift fraction at which the loss reaches the level, between measured points."""
    for (f0, l0), (f1, l1) in zip(points, points[1:]):
        if l0 < level_db <= l1:
            if f0 <= 0.0:
                return f1 * (level_db - l0) / (l1 - l0)
            t = (level_db - l0) / (l1 - l0)
            return math.exp(math.log(f0) + t * (math.log(f1) - math.log(f0)))
    return None


# =============================================================================
# Figures
# =============================================================================

def sta_widths(lines, header):
    return [width(profile(lines, "sta", target)) for target in range(len(header["depths"]))]


def report(directory):
    header, lines = read(directory)
    prefix = f"sta {header['build']}:"
    figures = []

    def say(text, value):
        if not math.isfinite(value):
            raise MeasureError(f"figure not finite: {text}")
        figures.append(value)
        print(f"{prefix} {text}")

    # width and peak sidelobe of each mode at each depth
    widths = {}
    for target, depth in enumerate(header["depths"]):
        for kind, mode in MODES.items():
            points = profile(lines, kind, target)
            widths[kind, target] = width(points)
            lobe = sidelobe(points)
            if lobe is None:
                text = (f"no sidelobe within {points[-1][0]:.1f} samples, edge "
                        f"{decibels(points[-1][1] / points[0][1]):.1f} dB")
            else:
                text = f"peak sidelobe {lobe[0]:.1f} dB at lateral {lobe[1]:.1f}"
            say(f"depth {depth:7.2f} {mode}: -6 dB width {widths[kind, target]:.2f} samples, "
                f"{text}, on-axis peak {decibels(points[0][1] / FULL_SCALE):.1f} dBFS over "
                f"{len(points)} offsets", widths[kind, target])

    # motion loss of the STA peak at each depth
    still = [line for line in lines if line.kind == "sta" and not any(line.laterals)]
    moving = [line for line in lines if line.kind == "motion"]
    if len(still) != 1 or not moving:
        raise MeasureError(f"{len(still)} still on-axis STA lines and {len(moving)} motion lines, "
                           "expected 1 and some")
    firings = len(still[0].t0)
    spacing = {b - a for a, b in zip(still[0].t0, still[0].t0[1:])}
    if firings < 2 or len(spacing) != 1 or any(len(line.t0) != firings for line in moving):
        raise MeasureError(f"STA lines of {firings} firings spaced {sorted(spacing)} cycles")
    firing_time = spacing.pop()
    bounds = {level: [] for level in LOSS_LEVELS_DB}
    for target, depth in enumerate(header["depths"]):
        points = [(0.0, 0.0)]
        for line in sorted(moving, key=lambda line: line.shift(target)):
            if abs(line.laterals[target] + line.shift(target) / 2.0) > 0.01 * line.shift(target):
                raise MeasureError(f"{line.name}: target {target} not centred on the axis, the "
                                   "firings are not spaced as planned")
            fraction = line.shift(target) / widths["sta", target]
            loss = -decibels(line.levels[target] / still[0].levels[target])
            points.append((fraction, loss))
            say(f"depth {depth:7.2f} STA motion {line.shift(target):.3f} samples = "
                f"W/{1.0 / fraction:.1f} between the first and last firing: peak loss "
                f"{loss:.2f} dB", loss)
        for level in LOSS_LEVELS_DB:
            found = crossing(points, level)
            if found is None:
                print(f"{prefix} depth {depth:7.2f} STA motion: peak loss of {level:.0f} dB not "
                      f"reached up to a shift of W/{1.0 / points[-1][0]:.2f}")
            else:
                bounds[level].append((found, depth))
                say(f"depth {depth:7.2f} STA motion: peak loss reaches {level:.0f} dB at a shift "
                    f"of W/{1.0 / found:.2f} (interpolated)", found)

    # the sweep speed that keeps the loss at every depth within each level
    span = (firings - 1) * firing_time
    for level in LOSS_LEVELS_DB:
        if not bounds[level]:
            print(f"{prefix} sweep-speed bound for {level:.0f} dB of peak loss: not reached at "
                  "any depth")
            continue
        fraction, depth = min(bounds[level])
        say(f"sweep-speed bound for {level:.0f} dB of peak loss: shift W/{1.0 / fraction:.2f} "
            f"(depth {depth:.0f}) over (F - 1) T_F = {firings - 1} x {firing_time} cycles = "
            f"{span / CLOCK_HZ * 1e6:.1f} us, v < W / ({1.0 / fraction:.2f} (F - 1) T_F), "
            f"{fraction * 100e-6 / (span / CLOCK_HZ):.3f} m/s for W = 100 um", fraction)

    # lines with acquisitions against the float model
    measured = [line for line in lines if line.error is not None]
    if not measured:
        raise MeasureError("no line captured with its acquisitions")
    worst = max(line.error for line in measured)
    failed = sum(line.error >= float_das.TARGET_DBFS for line in measured)
    for line in measured:
        if line.error >= float_das.TARGET_DBFS:
            print(f"{prefix} {line.name} ({line.kind}): {line.error:.1f} dBFS RMS error against "
                  "the float model, FAIL")
    verdict = "FAIL" if failed else "pass"
    print(f"{prefix} {len(figures)} figures from {len(lines)} lines, mask "
          f"0x{header['sta_mask']:02x}, float model error worst {worst:.1f} dBFS RMS over "
          f"{len(measured)} lines, target < {float_das.TARGET_DBFS:.0f} dBFS, {failed} failed, "
          f"{verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("width", "report"))
    parser.add_argument("capture_dir")
    args = parser.parse_args()
    try:
        if args.action == "width":
            header, lines = read(args.capture_dir)
            print(" ".join(f"{value:.6f}" for value in sta_widths(lines, header)))
            return 0
        return report(args.capture_dir)
    except MeasureError as error:
        print(f"sta: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
