#!/usr/bin/env python3
# =============================================================================
# doppler.py : Doppler figures against a float model of the ensemble
# =============================================================================
"""Figures of the Doppler lines of the Doppler figure test.

The float model beamforms each member from its captured acquisitions, mixes
it down with an exact NCO, filters it with the decimation filter of the
design as real taps and applies the wall filter and the lag-0 and lag-1
autocorrelations of section 4.17 in float arithmetic. The design's values are
read from the record, each word scaled by 2^e.

Velocities are given in units of the aliasing limit v_a = c PRF / (4 f0),
from v / v_a = -arg(R1) / pi. The clutter rejection of a wall filter is the
mean power of its filtered members against the mean power of the members
before the filter, so a two-tap filter on a still target gives no power and a
filter that passes its input unchanged gives 0 dB.
"""

import argparse
import math
import os
import sys

import numpy as np

import float_das
import harmonic
import iq_tables
from float_das import MeasureError, field, integers, load

PLAN_NAME = "doppler_plan.json"
KINDS = ("profile", "sweep", "clutter")
WALL_ONE = 2.0**14
NCO_TURN = 2.0**16
IQ_ONE = 2.0**15
PAYLOAD_MIN, PAYLOAD_MAX = -(2**17), 2**17 - 1

# Agreement of the design with the float model, as a share of the RMS R0 of
# the members before the wall filter
AGREEMENT_BOUND = 1e-2

# Cells within this much of a line's strongest cell, left with this share of
# their power by the wall filter and whose lag-1 term holds this share of R0
# carry a phase error figure. Elsewhere the rounding of the words rules R1.
PHASE_CELLS_DB = 30.0
PASSED_SHARE = 0.01
PHASE_CELLS_LAG = 0.1

# Section 4.17 expects a two-tap filter to hold clutter 20 dB down at W/17 a PRI
SHIFT_BOUND = 1.0 / 17.0
SHIFT_BOUND_DB = -20.0


# =============================================================================
# Float model
# =============================================================================

def demodulate(line, nco, factor):
    """IQ pairs of one member's line, exact NCO and the design's filter as real taps."""
    k = np.arange(line.size)
    phase = 2.0 * np.pi * ((k * nco) % int(NCO_TURN)) / NCO_TURN
    mixed = line * np.cos(phase) - 1j * line * np.sin(phase)
    taps = iq_tables.lowpass(factor).astype(float) / IQ_ONE
    half = (taps.size - 1) // 2
    filtered = np.convolve(mixed, taps)
    return filtered[half + factor * np.arange(line.size // factor)]


def autocorrelation(pairs, taps):
    """R0 and R1 of every cell, from the members' pairs (members x cells)."""
    wall = taps.size - 1
    members = pairs.shape[0]
    y = np.zeros((members - wall, pairs.shape[1]), dtype=complex)
    for m in range(wall, members):
        for j, tap in enumerate(taps):
            y[m - wall] += tap * pairs[m - j]
    r0 = np.sum(np.abs(y) ** 2, axis=0)
    r1 = np.sum(y[1:] * np.conj(y[:-1]), axis=0)
    return r0, r1


def gated(values, gate):
    return values.reshape(-1, gate).sum(axis=1)


def design_cells(words, cells, name):
    """R0 and R1 of each output cell of the record, scaled by 2^e."""
    record = integers(words, (4 * cells,), PAYLOAD_MIN, PAYLOAD_MAX, f"{name} out")
    record = record.reshape(cells, 4)
    exponent = record[:, 0]
    if exponent.min() < 0 or exponent.max() > 63:
        raise MeasureError(f"{name}: exponent outside 0 .. 63")
    scale = np.power(2.0, exponent)
    if np.any(record[:, 1] < 0):
        raise MeasureError(f"{name}: negative R0 in the record")
    return record[:, 1] * scale, (record[:, 2] + 1j * record[:, 3]) * scale


class Line:
    """One captured line of the plan, with its design values and float model."""

    def __init__(self, directory, entry, header):
        self.name = field(entry, "file", PLAN_NAME)
        self.kind = field(entry, "kind", PLAN_NAME)
        if self.kind not in KINDS:
            raise MeasureError(f"{self.name}: unknown kind {self.kind}")
        self.entry = entry
        capture = load(os.path.join(directory, self.name))
        self.capture = capture
        for key in ("build", "rings", "spc", "samples"):
            if field(capture, key, self.name) != header[key]:
                raise MeasureError(f"{self.name}: {key} {capture[key]}, plan {header[key]}")
        if field(capture, "echo_transmit", self.name) != 1 or \
                field(capture, "two_way", self.name) != 1:
            raise MeasureError(f"{self.name}: echoes not made from the pulses that every ring sent")
        if capture["coded"] or capture["inverted"]:
            raise MeasureError(f"{self.name}: the zone must be plain")
        self.samples = header["samples"]
        if self.kind == "profile":
            self.lateral = float(field(entry, "lateral", PLAN_NAME))
            self.out = integers(field(capture, "out", self.name), (self.samples,),
                                float_das.BEAM_MIN, float_das.BEAM_MAX, f"{self.name} out")
            self.level, _ = harmonic.peak(self.out, header["depth"])
            return
        self.doppler = field(capture, "doppler", self.name)
        self.members = field(self.doppler, "ensemble", self.name)
        self.wall = field(self.doppler, "wall", self.name)
        self.gate = 1 << field(self.doppler, "gate", self.name)
        self.pri = field(self.doppler, "pri", self.name)
        if self.wall != field(entry, "wall", PLAN_NAME):
            raise MeasureError(f"{self.name}: wall {self.wall}, plan {entry['wall']}")
        if field(capture, "mode", self.name) != 1 or \
                field(capture, "decim", self.name) not in (1, 2):
            raise MeasureError(f"{self.name}: not an IQ line with D = 4 or 8")
        self.factor = 2 << capture["decim"]
        self.cells = self.samples // self.factor
        self.outputs = self.cells // self.gate
        self.taps = np.array(field(self.doppler, "taps", self.name)[:self.wall + 1],
                             dtype=float) / WALL_ONE
        self.model()
        self.r0, self.r1 = design_cells(field(capture, "out", self.name), self.outputs, self.name)

    def model(self):
        """Float IQ pairs of every member, then the float R0 and R1 of each output cell."""
        shots = field(self.capture, "shots", self.name)
        if not isinstance(shots, list) or len(shots) != self.members:
            raise MeasureError(f"{self.name}: {len(shots)} firings, expected one a member")
        pairs = []
        for m, shot in enumerate(shots):
            if field(shot, "member", self.name) != m:
                raise MeasureError(f"{self.name}: firing {m} belongs to member {shot['member']}")
            acq = float_das.acquisitions(self.capture, f"{self.name} member {m}",
                                         field(shot, "acq", self.name), self.samples)
            beam = float_das.delay_and_sum(self.capture, acq.astype(float), self.samples,
                                           self.name)
            pairs.append(demodulate(beam, self.capture["nco"], self.factor))
        self.pairs = np.array(pairs)
        r0, r1 = autocorrelation(self.pairs, self.taps)
        self.model_r0 = gated(r0, self.gate)
        self.model_r1 = gated(r1, self.gate)
        self.input_power = float(np.mean(np.sum(np.abs(self.pairs) ** 2, axis=1)))

        # R0 of each output cell with a filter that passes every member unchanged
        unfiltered = np.mean(np.abs(self.pairs) ** 2, axis=0) * (self.members - self.wall)
        self.reference = gated(unfiltered, self.gate)

    def velocity(self):
        """Estimates of the design and of the float model, in units of v_a."""
        return (-np.angle(np.sum(self.r1)) / math.pi,
                -np.angle(np.sum(self.model_r1)) / math.pi)

    def rejection(self):
        """Clutter power after the wall filter against before it, design and float, in dB."""
        used = self.members - self.wall
        design = float(np.sum(self.r0)) / used / self.input_power
        model = float(np.sum(self.model_r0)) / used / self.input_power
        return design, model

    def agreement(self):
        """R0 and R1 errors against the float model, as shares of the RMS R0 that an
        all-pass filter would give, and the largest phase error of R1 in the cells that
        the wall filter passes."""
        scale = math.sqrt(float(np.mean(self.reference ** 2)))
        r0_error = math.sqrt(float(np.mean((self.r0 - self.model_r0) ** 2))) / scale
        r1_error = math.sqrt(float(np.mean(np.abs(self.r1 - self.model_r1) ** 2))) / scale
        strong = (self.model_r0 > 0.0) & \
            (self.model_r0 >= self.model_r0.max() * 10 ** (-PHASE_CELLS_DB / 10)) & \
            (self.model_r0 >= PASSED_SHARE * self.reference) & \
            (np.abs(self.model_r1) >= PHASE_CELLS_LAG * self.model_r0)
        phase = 0.0
        if strong.any():
            phase = float(np.max(np.abs(np.angle(self.r1[strong] / self.model_r1[strong]))))
        return r0_error, r1_error, phase


def read(directory, kinds=KINDS):
    plan = load(os.path.join(directory, PLAN_NAME))
    header = {key: field(plan, key, PLAN_NAME)
              for key in ("build", "rings", "spc", "samples", "seed", "depth", "pulse_freq")}
    entries = field(plan, "lines", PLAN_NAME)
    if not isinstance(entries, list) or not entries:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    lines = [Line(directory, entry, header) for entry in entries
             if field(entry, "kind", PLAN_NAME) in kinds]
    return header, lines


def beam_width(lines):
    """Full width at half the on-axis peak of one firing, from the lateral profile."""
    profile = sorted((line.lateral, line.level) for line in lines if line.kind == "profile")
    if len(profile) < 3 or profile[0][0] != 0.0:
        raise MeasureError(f"{len(profile)} profile points from the axis, too few for a beam width")
    half = profile[0][1] / 2.0
    for (x0, y0), (x1, y1) in zip(profile, profile[1:]):
        if y1 < half <= y0:
            return 2.0 * (x0 + (x1 - x0) * (y0 - half) / (y0 - y1)), profile
    raise MeasureError(f"the profile never falls to half its peak within {profile[-1][0]} samples")


def aperture_cosine(capture, depth):
    """Mean cosine of the ring angles seen from a point on the axis. Both legs of each
    ring shorten by the cosine of its angle as the point moves, so an ensemble
    estimates that share of the axial velocity."""
    rho = np.sqrt(np.array(capture["rho_sq"], dtype=float) / 256.0)
    axial = depth / 2.0 - np.array(capture["sag"], dtype=float) / 16.0
    return float(np.mean(axial / np.hypot(rho, axial)))


def wrap(velocity):
    """Velocity seen inside the aliasing limit, in units of v_a."""
    return velocity - 2.0 * math.floor((velocity + 1.0) / 2.0)


def decibels(ratio):
    return 10.0 * math.log10(max(ratio, 1e-30))


# =============================================================================
# Figures
# =============================================================================

def report(directory):
    header, lines = read(directory)
    build = header["build"]
    prefix = f"doppler {build}:"
    figures = []
    failed = 0

    def say(text, *values):
        if not all(math.isfinite(value) for value in values):
            raise MeasureError(f"figure not finite: {text}")
        figures.extend(values)
        print(f"{prefix} {text}")

    width, profile = beam_width(lines)
    say(f"beam width W {width:.3f} samples at depth {header['depth']:.2f}, -6 dB of one firing "
        f"over {len(profile)} lateral offsets up to {profile[-1][0]:.1f} samples", width)

    # velocity sweep
    sweeps = [line for line in lines if line.kind == "sweep"]
    if not sweeps:
        raise MeasureError("no sweep lines")
    cosine = aperture_cosine(sweeps[0].capture, header["depth"])
    say(f"aperture mean cosine {cosine:.4f} at depth {header['depth']:.2f}, the share of the "
        f"axial velocity that both legs see", cosine)
    for wall in sorted({line.wall for line in sweeps}):
        worst = 0.0
        worst_aperture = 0.0
        inside = 0
        for line in sorted((line for line in sweeps if line.wall == wall),
                           key=lambda line: line.entry["velocity"]):
            speeds = line.capture.get("axial_speeds") or [0.0]
            shift = speeds[0] * line.pri
            true = 2.0 * header["pulse_freq"] * shift
            if abs(true - line.entry["velocity"]) > 1e-6:
                raise MeasureError(f"{line.name}: target moves {shift:.4f} samples a PRI, "
                                   f"plan {line.entry['shift']:.4f}")
            design, model = line.velocity()
            seen = wrap(true)
            error = wrap(design - seen)
            residual = wrap(design - cosine * true)
            note = "" if abs(true) < 1.0 else f", aliased to {seen:+.2f} v_a"
            if abs(true) < 1.0:
                worst = max(worst, abs(error))
                worst_aperture = max(worst_aperture, abs(residual))
                inside += 1
            say(f"sweep K {wall} true {true:+.2f} v_a ({shift:+.3f} samples a PRI): estimate "
                f"{design:+.4f} v_a, float model {model:+.4f} v_a, error {error:+.4f} v_a, "
                f"{residual:+.4f} v_a against the aperture's share{note}",
                design, model, error, residual)
        say(f"sweep K {wall}: worst error {worst:.4f} v_a, {worst_aperture:.4f} v_a against the "
            f"aperture's share, over {inside} velocities inside the aliasing limit",
            worst, worst_aperture)

    # clutter rejection, still and with probe motion
    clutter = [line for line in lines if line.kind == "clutter"]
    if not clutter:
        raise MeasureError("no clutter lines")
    for wall in sorted({line.wall for line in clutter}):
        points = []
        for line in sorted((line for line in clutter if line.wall == wall),
                           key=lambda line: line.entry["fraction"]):
            fraction = line.entry["fraction"]
            design, model = line.rejection()
            if fraction == 0.0:
                if design == 0.0:
                    print(f"{prefix} clutter K {wall} still: R0 0 in every output cell, float "
                          f"model {model:.1e} of the input power, rejection complete")
                else:
                    say(f"clutter K {wall} still: rejection {decibels(design):.1f} dB, float model "
                        f"{decibels(model):.1f} dB, FAIL", decibels(design))
                    failed += 1
                continue
            bound = ""
            if wall == 1 and abs(fraction - SHIFT_BOUND) < 1e-6:
                held = decibels(design) <= SHIFT_BOUND_DB
                bound = (f", section 4.17 expects about {SHIFT_BOUND_DB:.0f} dB at W/17, "
                         f"{'below' if held else 'above'}")
            points.append((fraction, decibels(design)))
            say(f"clutter K {wall} motion W/{1.0 / fraction:.0f} a PRI "
                f"({line.entry['motion']:.4f} samples): rejection {decibels(design):.1f} dB, "
                f"float model {decibels(model):.1f} dB{bound}", decibels(design), decibels(model))
        crossing = None
        for (f0, c0), (f1, c1) in zip(points, points[1:]):
            if crossing is None and c0 <= SHIFT_BOUND_DB < c1:
                t = (SHIFT_BOUND_DB - c0) / (c1 - c0)
                crossing = math.exp(math.log(f0) + t * (math.log(f1) - math.log(f0)))
        if crossing is None:
            print(f"{prefix} clutter K {wall}: rejection of {SHIFT_BOUND_DB:.0f} dB not crossed "
                  f"between W/{1.0 / points[0][0]:.0f} and W/{1.0 / points[-1][0]:.0f} a PRI")
        else:
            say(f"clutter K {wall}: rejection reaches {SHIFT_BOUND_DB:.0f} dB at a motion of "
                f"W/{1.0 / crossing:.1f} a PRI (interpolated)", crossing)

    # R0 and R1 against the float model
    for kind in ("sweep", "clutter"):
        measured = [(line, line.agreement()) for line in lines if line.kind == kind]
        for line, (r0_error, r1_error, _) in measured:
            if r0_error > AGREEMENT_BOUND or r1_error > AGREEMENT_BOUND:
                print(f"{prefix} {line.name} ({line.kind}): R0 error {r0_error:.2e}, R1 error "
                      f"{r1_error:.2e} of the unfiltered RMS R0 against the float model, bound "
                      f"{AGREEMENT_BOUND:.0e}, FAIL")
                failed += 1
        worst_r0 = max(values[0] for _, values in measured)
        worst_r1 = max(values[1] for _, values in measured)
        text = (f"{kind} lines against the float model ({len(measured)} lines): R0 error worst "
                f"{worst_r0:.2e} and R1 error worst {worst_r1:.2e} of the unfiltered RMS R0")
        if kind == "clutter":
            say(text, worst_r0, worst_r1)
            continue
        worst_phase = max(values[2] for _, values in measured)
        say(f"{text}, arg R1 error worst {worst_phase:.4f} rad in the cells the wall filter passes",
            worst_r0, worst_r1, worst_phase)

    verdict = "FAIL" if failed else "pass"
    print(f"{prefix} {len(figures)} figures from {len(lines)} lines, no numeric target in the "
          f"requirements, agreement bound {AGREEMENT_BOUND:.0e}, {failed} failed, {verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("width", "report"))
    parser.add_argument("capture_dir")
    args = parser.parse_args()
    try:
        if args.action == "width":
            _, lines = read(args.capture_dir, ("profile",))
            width, _ = beam_width(lines)
            print(f"{width:.6f}")
            return 0
        return report(args.capture_dir)
    except MeasureError as error:
        print(f"doppler: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
