#!/usr/bin/env python3
# =============================================================================
# compound.py : compound-line figures against a float model
# =============================================================================
"""Figures of the compound lines of the compound figure test.

The float model beamforms each look from its captured acquisitions, mixes it
down on the phase grid of the NCO tables and filters it with the decimation
filter of the design as real taps. The phase drift of each look is the angle of the float
P_m over the line's window, and the looks are rotated by the summed angles,
added and scaled by 2^-h, all in float arithmetic. The design's values are
read from the record.

A displacement per look is given as a fraction q of a quarter wavelength, so
that the echo phase turns by pi q between looks. The depth of the test is the
two-way delay in output samples, so a quarter wavelength is 1 / (2 f0)
samples of delay. The gain of a line is the energy of its output cells
against that of the still line of the same M and shift h. The still line
equals look 0 bit for bit, so 0 dB is the ideal gain of M. The peak loss of a
line is its output peak against M times the peak of its own look 0, as the
top-level walk-limit test measures it.
"""

import argparse
import math
import os
import sys

import numpy as np

import doppler
import float_das
import harmonic
import iq_tables
from float_das import MeasureError, field, integers, load

PLAN_NAME = "compound_plan.json"
KINDS = ("profile", "axial", "lateral", "noise", "noise_plain")
ANGLE_TURN = 65536
NCO_TURN = 65536
NCO_STEPS = 1024
PAYLOAD_MIN, PAYLOAD_MAX = -(2**17), 2**17 - 1
LOOKS_MIN, LOOKS_MAX = 2, 16
SHIFT_MAX = 5
CLOCK_HZ = 64e6
SOUND_SPEED = 1540.0
SAMPLE_RATE = {"large": 256e6, "small": 128e6}

# Loss levels of the envelope walk and of the lateral motion
LOSS_LEVELS_DB = (1.0, 3.0)

# Walk limits on the output energy of all cells and on the peak of the target
MEASURES = ("peak", "energy")

# Noise is measured this many cells away from the target and the line ends
NOISE_GUARD = 24

# The share of the true phase that the estimate reads is fitted below the
# aliasing limit, where no estimate wraps
SLOPE_FRACTION = 0.75


# =============================================================================
# Float model
# =============================================================================

def settings(capture, name):
    """Compound fields of a capture: looks, T, window, shift and rotation."""
    block = field(capture, "compound", name)
    looks = field(block, "looks", name)
    if not LOOKS_MIN <= looks <= LOOKS_MAX:
        raise MeasureError(f"{name}: {looks} looks")
    if field(capture, "mode", name) != 1 or field(capture, "decim", name) not in (1, 2):
        raise MeasureError(f"{name}: not an IQ line with D = 4 or 8")
    factor = 2 << capture["decim"]
    cells = capture["samples"] // factor
    first, end = field(block, "w0", name), field(block, "w1", name)
    shift = field(block, "shift", name)
    if not 0 <= first < end <= cells or not 0 <= shift <= SHIFT_MAX:
        raise MeasureError(f"{name}: window {first}..{end} of {cells} cells, h {shift}")
    return {"looks": looks, "pri": field(block, "pri", name), "first": first, "end": end,
            "shift": shift, "rotate": not field(block, "rotate_off", name), "factor": factor,
            "cells": cells}


def demodulate(line, nco, factor):
    """IQ pairs of one look's line, mixed on the 1,024-step phase grid of the
    NCO tables, which the design indexes with the top ten bits of the phase."""
    k = np.arange(line.size)
    step = ((k * nco) % NCO_TURN) >> 6
    phase = 2.0 * np.pi * step / NCO_STEPS
    mixed = line * np.cos(phase) - 1j * line * np.sin(phase)
    taps = iq_tables.lowpass(factor).astype(float) / doppler.IQ_ONE
    half = (taps.size - 1) // 2
    filtered = np.convolve(mixed, taps)
    return filtered[half + factor * np.arange(line.size // factor)]


def look_pairs(capture, name, setting):
    """Float IQ pairs of every look (looks x cells)."""
    samples = capture["samples"]
    shots = field(capture, "shots", name)
    if not isinstance(shots, list) or len(shots) != setting["looks"]:
        raise MeasureError(f"{name}: {len(shots) if isinstance(shots, list) else 0} firings, "
                           f"expected one a look")
    pairs = []
    for m, shot in enumerate(shots):
        if field(shot, "member", name) != m:
            raise MeasureError(f"{name}: firing {m} belongs to look {shot['member']}")
        where = f"{name} look {m}"
        acq = float_das.acquisitions(capture, where, field(shot, "acq", name), samples)
        if "tone_freq" in capture:
            for ring in range(capture["rings"]):
                float_das.check_tone(acq[ring].astype(float), capture["tone_freq"], where, ring)
        beam = float_das.delay_and_sum(capture, acq.astype(float), samples, where)
        pairs.append(demodulate(beam, capture["nco"], setting["factor"]))
    return np.array(pairs)


def drift(pairs, first, end):
    """Angle of P_m for m = 1 .. M - 1, in radians."""
    window = pairs[:, first:end]
    return np.angle(np.sum(window[1:] * np.conj(window[:-1]), axis=1))


def float_line(capture, name):
    """Float output cells, per-look angles and summed phases of a compound capture."""
    setting = settings(capture, name)
    pairs = look_pairs(capture, name, setting)
    angles = drift(pairs, setting["first"], setting["end"])
    phases = np.concatenate([[0.0], np.cumsum(angles)])
    rotation = np.exp(-1j * phases) if setting["rotate"] else np.ones(setting["looks"])
    out = np.sum(pairs * rotation[:, None], axis=0) / 2.0**setting["shift"]
    return out, angles, phases, pairs


def design_line(capture, name):
    """Output cells and phase words Theta_1 .. Theta_M-1 of the record."""
    setting = settings(capture, name)
    cells, looks = setting["cells"], setting["looks"]
    words = integers(field(capture, "out", name), (2 * cells + looks - 1,), PAYLOAD_MIN,
                     PAYLOAD_MAX, f"{name} out")
    phase_words = words[2 * cells:]
    if phase_words.size and (phase_words.min() < 0 or phase_words.max() >= ANGLE_TURN):
        raise MeasureError(f"{name}: phase word outside 0 .. 65535")
    out = words[0:2 * cells:2] + 1j * words[1:2 * cells:2]
    return out, phase_words


def turns(values):
    """Angles wrapped into -pi .. pi."""
    values = np.asarray(values, dtype=float)
    return values - 2.0 * np.pi * np.floor((values + np.pi) / (2.0 * np.pi))


def word_angles(phase_words):
    """Per-look angles theta_m in radians from the summed phase words."""
    summed = np.concatenate([[0], phase_words]).astype(float)
    return turns(np.diff(summed) * 2.0 * np.pi / ANGLE_TURN)


def error_dbfs(out, model):
    """RMS error of the I and Q words against full scale."""
    difference = np.concatenate([(out - model).real, (out - model).imag])
    return float_das.level(difference)


def unclipped(out):
    clipped = int(np.count_nonzero((out.real == PAYLOAD_MIN) | (out.real == PAYLOAD_MAX) |
                                   (out.imag == PAYLOAD_MIN) | (out.imag == PAYLOAD_MAX)))
    if clipped:
        raise MeasureError(f"{clipped} output words at the 18-bit limit, which no float model "
                           f"follows")


def accuracy_line(capture, name):
    """Error against the float model and its notes, for the accuracy target."""
    setting = settings(capture, name)
    out, phase_words = design_line(capture, name)
    unclipped(out)
    model, angles, _, _ = float_line(capture, name)
    error = error_dbfs(out, model)
    phase_error = turns(word_angles(phase_words) - angles)
    worst_phase = float(np.max(np.abs(phase_error))) * ANGLE_TURN / (2.0 * np.pi)
    peak = float(max(np.max(np.abs(out.real)), np.max(np.abs(out.imag))))
    notes = [f"{setting['looks']} looks h {setting['shift']} rotation "
             f"{'on' if setting['rotate'] else 'off'}",
             f"line at {float_das.level(np.concatenate([out.real, out.imag])):.1f} dBFS RMS, "
             f"peak {peak:.0f} LSB at {20 * math.log10(max(peak, 1) / PAYLOAD_MAX):.2f} dB of "
             f"full scale",
             f"phase words within {worst_phase:.1f} LSB of the float angles"]
    return error, notes, setting["cells"]


# =============================================================================
# Lines of the figure test
# =============================================================================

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
        if capture["coded"] or capture["inverted"] or capture["sta"]:
            raise MeasureError(f"{self.name}: the zone must be plain")
        self.samples = header["samples"]
        if self.kind == "profile":
            self.lateral = float(field(entry, "lateral", PLAN_NAME))
            self.out = integers(field(capture, "out", self.name), (self.samples,),
                                float_das.BEAM_MIN, float_das.BEAM_MAX, f"{self.name} out")
            self.level, _ = harmonic.peak(self.out, header["depth"])
            return
        if self.kind == "noise_plain":
            if "compound" in capture or field(capture, "mode", self.name) != 1:
                raise MeasureError(f"{self.name}: not a plain IQ line")
            factor = 2 << field(capture, "decim", self.name)
            cells = self.samples // factor
            words = integers(field(capture, "out", self.name), (2 * cells,), PAYLOAD_MIN,
                             PAYLOAD_MAX, f"{self.name} out")
            self.out = words[0::2] + 1j * words[1::2]
            self.factor = factor
            return
        self.setting = settings(capture, self.name)
        self.looks = self.setting["looks"]
        self.factor = self.setting["factor"]
        if self.looks != field(entry, "looks", PLAN_NAME):
            raise MeasureError(f"{self.name}: {self.looks} looks, plan {entry['looks']}")
        self.out, self.phase_words = design_line(capture, self.name)
        unclipped(self.out)
        self.model, self.angles, _, self.pairs = float_line(capture, self.name)
        self.error = error_dbfs(self.out, self.model)

    def energy(self, model=False):
        values = self.model if model else self.out
        return float(np.sum(np.abs(values) ** 2))


def read(directory, kinds=KINDS):
    plan = load(os.path.join(directory, PLAN_NAME))
    header = {key: field(plan, key, PLAN_NAME)
              for key in ("build", "rings", "spc", "samples", "seed", "depth", "pulse_freq",
                          "pulse_width")}
    entries = field(plan, "lines", PLAN_NAME)
    if not isinstance(entries, list) or not entries:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    lines = [Line(directory, entry, header) for entry in entries
             if field(entry, "kind", PLAN_NAME) in kinds]
    return header, lines


def beam_width(lines):
    """Full width at half the on-axis peak of one firing, from the lateral profile."""
    return doppler.beam_width(lines)


def decibels(ratio):
    return 10.0 * math.log10(max(ratio, 1e-30))


def crossing(points, level):
    """First abscissa where the loss (positive dB) reaches the level, interpolated."""
    for (x0, loss0), (x1, loss1) in zip(points, points[1:]):
        if loss0 < level <= loss1:
            return x0 + (x1 - x0) * (level - loss0) / (loss1 - loss0)
    return None


def fitted_peak(values, first, end):
    """Peak magnitude of the cells first .. end - 1 from a parabola through the
    logs of the largest cell and its neighbours.

    The largest cell alone reads up to 1 dB low, as the D = 4 grid falls on the
    echo. The fit is exact for a Gaussian envelope, and the walk-limit test uses
    the same one, so that its loss and this figure agree.
    """
    magnitude = np.abs(values)
    at = first + 1 + int(np.argmax(magnitude[first + 1:end - 1]))
    lower, centre, upper = magnitude[at - 1:at + 2]
    if min(lower, centre, upper) <= 0.0:
        return float(centre)
    lower, centre, upper = math.log(lower), math.log(centre), math.log(upper)
    offset = 0.5 * (lower - upper) / (lower - 2.0 * centre + upper)
    return math.exp(centre - 0.25 * (lower - upper) * offset)


def peak_loss(line):
    """Loss in dB of the output peak against M times the peak of look 0, over
    the estimate window, with the output scaled back by 2^h / M."""
    first, end = line.setting["first"], line.setting["end"]
    look0 = fitted_peak(line.pairs[0], first, end)
    output = fitted_peak(line.out, first, end) * 2.0**line.setting["shift"] / line.looks
    return 20.0 * math.log10(max(look0, 1e-30) / max(output, 1e-30))


def noise_power(out, cell):
    """Mean power of the cells clear of the target and of the line ends."""
    index = np.arange(out.size)
    clear = (np.abs(index - cell) > NOISE_GUARD) & (index >= NOISE_GUARD) & \
        (index < out.size - NOISE_GUARD)
    if np.count_nonzero(clear) < 32:
        raise MeasureError(f"{np.count_nonzero(clear)} cells clear of the target, too few")
    return float(np.mean(np.abs(out[clear]) ** 2))


def signal_energy(out, cell, noise):
    """Energy of the cells around the target, less the noise they hold."""
    index = np.arange(out.size)
    near = np.abs(index - cell) <= NOISE_GUARD // 2
    return float(np.sum(np.abs(out[near]) ** 2)) - noise * np.count_nonzero(near)


# =============================================================================
# Figures
# =============================================================================

def report(directory):
    header, lines = read(directory)
    build = header["build"]
    prefix = f"compound {build}:"
    figures = []
    f0 = header["pulse_freq"]
    rate = SAMPLE_RATE[build]
    quarter = 1.0 / (2.0 * f0)

    def say(text, *values):
        if not all(math.isfinite(value) for value in values):
            raise MeasureError(f"figure not finite: {text}")
        figures.extend(values)
        print(f"{prefix} {text}")

    width, profile = beam_width(lines)
    say(f"beam width W {width:.3f} samples at depth {header['depth']:.2f}, -6 dB of one firing "
        f"over {len(profile)} lateral offsets up to {profile[-1][0]:.1f} samples", width)

    axial = [line for line in lines if line.kind == "axial"]
    if not axial:
        raise MeasureError("no axial lines")
    cosine = doppler.aperture_cosine(axial[0].capture, header["depth"])
    pri = axial[0].setting["pri"]
    say(f"pulse {f0:.3f} fs, quarter wavelength {quarter:.3f} samples of delay, T {pri} cycles, "
        f"aperture mean cosine {cosine:.4f} at depth {header['depth']:.2f}", quarter, pri, cosine)

    # still reference of each M, whose looks are equal bit for bit
    failed = 0
    still = {}
    for line in axial:
        if line.entry["fraction"] == 0.0 and line.setting["rotate"]:
            still[line.looks] = line
    looks_list = sorted({line.looks for line in axial})
    for looks in looks_list:
        if looks not in still:
            raise MeasureError(f"no still line of {looks} looks")
        reference = still[looks]
        words = reference.phase_words.tolist()
        say(f"M {looks} still: energy {decibels(reference.energy()):.2f} dB LSB^2, float model "
            f"{decibels(reference.energy(True) / reference.energy()):+.4f} dB against it, phase "
            f"words {'all 0' if not any(words) else words}", decibels(reference.energy()))
        if any(words):
            print(f"{prefix} M {looks} still: equal looks must give phase words of 0, FAIL")
            failed += 1

    # coherent gain and envelope walk
    walk_limits = {}
    phase_worst = 0.0
    phase_worst_share = 0.0
    phase_count = 0
    slope_points = []
    for looks in looks_list:
        reference = still[looks]
        for rotate in (True, False):
            points = {"energy": [], "peak": []}
            chosen = sorted((line for line in axial if line.looks == looks and
                             line.setting["rotate"] == rotate),
                            key=lambda line: line.entry["fraction"])
            for line in chosen:
                fraction = line.entry["fraction"]
                shift = fraction * quarter
                if abs(shift - line.entry["shift"]) > 1e-6:
                    raise MeasureError(f"{line.name}: shift {line.entry['shift']}, expected "
                                       f"{shift:.6f} samples a look")
                gain = decibels(line.energy() / reference.energy())
                model = decibels(line.energy(True) / reference.energy(True))
                peak = peak_loss(line)
                walk = (looks - 1) * shift
                points["energy"].append((walk, -gain))
                points["peak"].append((walk, peak))
                say(f"M {looks} rotation {'on' if rotate else 'off'} motion {fraction:.4f} of a "
                    f"quarter wavelength a look ({shift:.4f} samples, walk {walk:.3f} samples): "
                    f"gain {gain:+.2f} dB against the ideal {20 * math.log10(looks):.2f} dB, "
                    f"float model {model:+.2f} dB, peak loss {peak:.2f} dB", gain, model, peak)

                # phase words against the true displacement
                if fraction > 0.0:
                    seen = word_angles(line.phase_words)
                    true = -np.pi * fraction
                    error = float(np.max(np.abs(turns(seen - true))))
                    share = float(np.max(np.abs(turns(seen - cosine * true))))
                    phase_worst = max(phase_worst, error)
                    phase_worst_share = max(phase_worst_share, share)
                    phase_count += seen.size
                    if fraction <= SLOPE_FRACTION:
                        slope_points.extend((true, angle) for angle in seen)
            if not rotate:
                continue
            for measure in MEASURES:
                limits = []
                for level in LOSS_LEVELS_DB:
                    walk = crossing(points[measure], level)
                    limits.append(walk)
                    if walk is None:
                        print(f"{prefix} M {looks} rotation on: {measure} loss of {level:.0f} dB "
                              f"not reached up to a walk of {points[measure][-1][0]:.3f} samples")
                        continue
                    say(f"M {looks} rotation on: {measure} loss reaches {level:.0f} dB at an "
                        f"envelope walk of {walk:.3f} samples ({walk / rate * 1e9:.2f} ns, "
                        f"{walk * f0:.3f} periods of f0), {walk / (looks - 1):.4f} samples a look "
                        f"(interpolated)", walk, walk / rate * 1e9)
                walk_limits[measure, looks] = limits

    say(f"phase estimate against the true displacement: worst {phase_worst:.4f} rad "
        f"({phase_worst / (2.0 * math.pi * f0):.4f} samples of delay), "
        f"{phase_worst_share:.4f} rad against the aperture's share, over {phase_count} looks "
        f"up to a quarter wavelength a look", phase_worst, phase_worst_share)
    true, seen = np.array(slope_points).T
    slope = float(np.sum(seen * true) / np.sum(true * true))
    residual = float(np.max(np.abs(turns(seen - slope * true))))
    say(f"phase estimate up to {SLOPE_FRACTION:.2f} of a quarter wavelength a look: "
        f"{slope:.4f} of the true phase (least squares over {true.size} looks), worst "
        f"{residual:.4f} rad from that share", slope, residual)

    # speed bounds for the test's T
    aliasing = SOUND_SPEED * CLOCK_HZ / pri / (4.0 * f0 * rate)
    say(f"aliasing velocity c PRF / (4 f0) {aliasing:.4f} m/s at T {pri} cycles and f0 "
        f"{f0 * rate / 1e6:.1f} MHz, c {SOUND_SPEED:.0f} m/s", aliasing)
    for (measure, looks), limits in sorted(walk_limits.items()):
        walk = limits[0]
        if walk is None:
            print(f"{prefix} M {looks}: envelope walk limit for 1 dB of {measure} not reached "
                  f"within the sweep")
            continue
        speed = walk / rate * SOUND_SPEED * CLOCK_HZ / (2.0 * (looks - 1) * pri)
        say(f"M {looks}: envelope walk limit for 1 dB of {measure}, {walk * f0:.3f} periods of "
            f"f0, v < {walk / rate * 1e9:.2f} ns c 64 MHz / (2 (M - 1) T) = {speed:.4f} m/s at T "
            f"{pri} cycles, {speed / aliasing:.3f} of the aliasing velocity",
            walk * f0, speed, speed / aliasing)

    # SNR gain on noise
    plain = [line for line in lines if line.kind == "noise_plain"]
    noisy = [line for line in lines if line.kind == "noise"]
    if not plain or not noisy:
        raise MeasureError("no noise lines")
    cell = int(round(header["depth"] / plain[0].factor))

    def snr(chosen):
        noise = float(np.mean([noise_power(line.out, cell) for line in chosen]))
        signal = float(np.mean([signal_energy(line.out, cell, noise) for line in chosen]))
        return signal / noise, noise

    single, noise = snr(plain)
    say(f"noise: one look SNR {decibels(single):.2f} dB over {len(plain)} plain IQ lines, noise "
        f"{decibels(noise):.2f} dB LSB^2 a cell", decibels(single))
    for looks in sorted({line.looks for line in noisy}):
        chosen = [line for line in noisy if line.looks == looks]
        gain = decibels(snr(chosen)[0] / single)
        ideal = 10 * math.log10(looks)
        say(f"noise M {looks}: SNR gain {gain:.2f} dB against 10 log10 M = {ideal:.2f} dB, "
            f"{gain - ideal:+.2f} dB, over {len(chosen)} lines", gain, gain - ideal)

    # lateral motion of the probe during the line
    lateral = [line for line in lines if line.kind == "lateral"]
    if not lateral:
        raise MeasureError("no lateral lines")
    for looks in sorted({line.looks for line in lateral}):
        if looks not in still:
            raise MeasureError(f"no still line of {looks} looks for the lateral lines")
        reference = still[looks]
        points = [(0.0, 0.0)]
        for line in sorted((line for line in lateral if line.looks == looks),
                           key=lambda line: line.entry["fraction"]):
            fraction = line.entry["fraction"]
            loss = -decibels(line.energy() / reference.energy())
            model = -decibels(line.energy(True) / reference.energy(True))
            points.append((fraction, loss))
            say(f"M {looks} lateral shift {line.entry['motion']:.3f} samples = W/"
                f"{1.0 / fraction:.2f} over the line: loss {loss:.2f} dB, float model "
                f"{model:.2f} dB", loss, model)
        span = (looks - 1) * pri
        for level in LOSS_LEVELS_DB:
            fraction = crossing(points, level)
            if fraction is None:
                print(f"{prefix} M {looks} lateral: loss of {level:.0f} dB not reached up to a "
                      f"shift of W/{1.0 / points[-1][0]:.2f}")
                continue
            say(f"M {looks} lateral: loss reaches {level:.0f} dB at a shift of W/"
                f"{1.0 / fraction:.2f} over the line (interpolated), sweep speed v < W / "
                f"({1.0 / fraction:.2f} (M - 1) T), {fraction * 100e-6 / (span / CLOCK_HZ):.4f} "
                f"m/s for W = 100 um at T {pri} cycles", fraction)

    # every line with looks against the float model
    measured = [line for line in lines if line.kind in ("axial", "lateral", "noise")]
    worst = max(line.error for line in measured)
    for line in measured:
        if line.error >= float_das.TARGET_DBFS:
            print(f"{prefix} {line.name} ({line.kind}): {line.error:.1f} dBFS RMS error against "
                  "the float model, FAIL")
            failed += 1
    verdict = "FAIL" if failed else "pass"
    print(f"{prefix} {len(figures)} figures from {len(lines)} lines, float model error worst "
          f"{worst:.1f} dBFS RMS over {len(measured)} lines, target < "
          f"{float_das.TARGET_DBFS:.0f} dBFS, {failed} failed, {verdict}")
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
        print(f"compound: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
