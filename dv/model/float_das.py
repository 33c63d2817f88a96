#!/usr/bin/env python3
# =============================================================================
# float_das.py : floating-point delay-and-sum model for the accuracy target
# =============================================================================
"""Compares captured RF lines with a float delay-and-sum of the same input.

The model takes the programmed geometry and apodization ramps and the
coefficient bank of the capture, and sums in float arithmetic with no rounding
or saturation. The delay of each ring is the focus law on the 1/16-sample grid
of the bank's phases. A coded line is compressed in float arithmetic with its
chip filter and code, and the shots of a pair are summed before the output
shift. The two shots of an inverted line are summed as they are. An STA line
sums the beams of its firings, each focused with the two-way law of its
transmitting ring and weighted by that ring's ramp, before its output shift.
A compound line is modelled look by look in compound.py. The error is given
relative to the RMS of a full-scale sine at the 18-bit output (2^17 /
sqrt(2)), over every sample of the line, or over the I and Q words of every
output cell of a compound line.

With --predict, a dry-run capture of a coded tone line gives the peak of its
compressed float line before the shift, the largest peak of one shot's
compressed samples and the envelope peak of the line.
"""

import argparse
import glob
import json
import math
import os
import sys

import numpy as np

TARGET_DBFS = -66.0
FULL_SCALE = 2.0**17
PLAN_NAME = "accuracy_plan.json"

# Constants of the interface specification
PHASES = 16
TAPS = 8
PRE_ROLL = 8
WIN_LOW = 224
WIN_HIGH = 256
WEIGHT_ONE = 32768
ADC_MIN, ADC_MAX = -2048, 2047
BEAM_MIN, BEAM_MAX = -(2**17), 2**17 - 1
COEF_MIN, COEF_MAX = -(2**15), 2**15 - 1
SAG_MIN, SAG_MAX = -4096, 4095
RHO_SQ_MIN, RHO_SQ_MAX = 2**20, 2**24 - 1
REGISTER_MAX = 4095
CHIPS_MAX = 16
CHIP_LEN_MAX = 16
CHIP_TAPS = 16
CHIP_CENTRE = 7
CHIP_ONE = 2.0**15
SHIFT_MAX = 15
COMP_LOOKAHEAD = 256
STA_SHIFT_MAX = 3

# Input check, a full-scale tone within rounding
TONE_MIN_AMPLITUDE = 2000.0
TONE_MAX_RESIDUAL = 0.5

# Near full scale a coded line peaks within this much of the 18-bit limit
FULL_SCALE_MARGIN_DB = 1.0

# Echo inputs of inverted lines: every shot holds echoes of this size, and the
# two shots of a harmonic target leave at least this peak in the float line.
ECHO_MIN_PEAK = 100
HARMONIC_MIN_PEAK = 1024.0
BANK_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


class MeasureError(Exception):
    pass


# =============================================================================
# Capture and plan
# =============================================================================

def load(path):
    if not os.path.isfile(path):
        raise MeasureError(f"missing file {os.path.basename(path)}")
    try:
        with open(path, encoding="ascii") as handle:
            return json.load(handle)
    except (OSError, UnicodeDecodeError, json.JSONDecodeError) as error:
        raise MeasureError(f"malformed file {os.path.basename(path)}: {error}") from error


def field(record, key, what):
    if not isinstance(record, dict) or key not in record:
        raise MeasureError(f"{what}: field {key} missing")
    return record[key]


def integers(values, shape, low, high, what):
    try:
        array = np.array(values)
    except ValueError as error:
        raise MeasureError(f"{what}: ragged array") from error
    if array.shape != shape:
        raise MeasureError(f"{what}: shape {array.shape}, expected {shape}")
    if array.size and array.dtype.kind not in "iu":
        raise MeasureError(f"{what}: not all integers")
    array = array.astype(np.int64)
    if array.size and (array.min() < low or array.max() > high):
        raise MeasureError(f"{what}: value outside {low} .. {high}")
    return array


def legal(rho_sq, sag):
    if sag < SAG_MIN or sag > SAG_MAX:
        return False
    return (rho_sq == 0 and sag <= 0) or rho_sq >= RHO_SQ_MIN


# plan kind: its count of variants per geometry, and the key of a line's variant
KINDS = {"uncoded": ("tones", "tone"), "coded": ("codes", "code"), "inverted": ("targets", "target"),
         "sta": ("variants", "variant"), "compound": ("variants", "variant")}


def read_plan(directory):
    plan = load(os.path.join(directory, PLAN_NAME))
    kind = plan.get("kind", "uncoded") if isinstance(plan, dict) else "uncoded"
    if kind not in KINDS:
        raise MeasureError(f"{PLAN_NAME}: unknown kind {kind}")
    variants, key = KINDS[kind]
    header = {name: field(plan, name, PLAN_NAME)
              for name in ("build", "rings", "spc", "samples", "seed", "geometries", variants)}
    header["kind"] = kind
    header["coded"] = kind == "coded"
    header["inverted"] = kind == "inverted"
    header["sta"] = kind == "sta"
    header["compound"] = kind == "compound"
    header["variants"] = header[variants]
    header["bank"] = plan.get("bank")
    lines = field(plan, "lines", PLAN_NAME)
    if not isinstance(lines, list) or not lines:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    pairs = {(field(line, "geometry", PLAN_NAME), field(line, key, PLAN_NAME)) for line in lines}
    expected = header["geometries"] * header["variants"]
    if len(lines) != expected or len(pairs) != expected:
        raise MeasureError(f"{PLAN_NAME}: {len(lines)} lines, expected "
                           f"{header['geometries']} geometries x {header['variants']} {variants}")
    return header, lines


def check_capture(capture, header, line):
    name = line["file"]
    for key in ("build", "rings", "spc", "samples"):
        if field(capture, key, name) != header[key]:
            raise MeasureError(f"{name}: {key} {capture[key]}, plan {header[key]}")
    if "tone" in line or not header["inverted"]:
        if abs(field(capture, "tone_freq", name) - field(line, "tone", PLAN_NAME)) > 1e-6:
            raise MeasureError(f"{name}: tone {capture['tone_freq']}, plan {line['tone']}")
    if field(capture, "acq_first", name) != -PRE_ROLL:
        raise MeasureError(f"{name}: acquisition starts at {capture['acq_first']}")
    rings = header["rings"]
    for key in ("rho_sq", "sag", "join", "ramp"):
        values = integers(field(capture, key, name), (rings,), -2**31, 2**31, f"{name} {key}")
        planned = integers(field(line, key, PLAN_NAME), (rings,), -2**31, 2**31,
                           f"{PLAN_NAME} {key}")
        if not np.array_equal(values, planned):
            raise MeasureError(f"{name}: {key} {values.tolist()}, plan {planned.tolist()}")
    for ring in range(rings):
        if not legal(capture["rho_sq"][ring], capture["sag"][ring]):
            raise MeasureError(f"{name}: ring {ring} geometry outside the legal range")
        if not 0 <= capture["join"][ring] <= REGISTER_MAX or \
                not 0 <= capture["ramp"][ring] <= REGISTER_MAX:
            raise MeasureError(f"{name}: ring {ring} ramp outside the register range")
    if header["coded"]:
        check_code(capture, line)
    if header["inverted"]:
        if field(capture, "inverted", name) != 1 or field(capture, "coded", name) != 0:
            raise MeasureError(f"{name}: inverted {capture['inverted']} coded "
                               f"{capture['coded']}, expected an uncoded inverted zone")
    if header["sta"]:
        for key in ("sta_mask", "sta_shift"):
            if field(capture, key, name) != field(line, key, PLAN_NAME):
                raise MeasureError(f"{name}: {key} {capture[key]}, plan {line[key]}")
        sta_rings(capture, name)
    if header["compound"]:
        block = field(capture, "compound", name)
        for key in ("looks", "shift", "rotate_off"):
            if field(block, key, name) != field(line, key, PLAN_NAME):
                raise MeasureError(f"{name}: {key} {block[key]}, plan {line[key]}")
    if header["bank"] is not None:
        check_bank(capture, header["bank"], name)


def check_bank(capture, bank_file, name):
    """The zone's coefficients must be the bank that the plan names."""
    path = os.path.join(BANK_DIR, os.path.basename(bank_file))
    if not os.path.isfile(path):
        raise MeasureError(f"missing bank file {bank_file}")
    words = []
    with open(path, encoding="ascii") as handle:
        for row in handle:
            row = row.split("//")[0].strip()
            if row:
                word = int(row, 16)
                words.append(word - 0x10000 if word & 0x8000 else word)
    stored = np.array(words, dtype=np.int64)
    if stored.size != PHASES * TAPS:
        raise MeasureError(f"{bank_file}: {stored.size} taps, expected {PHASES * TAPS}")
    coef = integers(field(capture, "coef", name), (PHASES, TAPS), COEF_MIN, COEF_MAX,
                    f"{name} coef")
    if not np.array_equal(coef, stored.reshape(PHASES, TAPS)):
        raise MeasureError(f"{name}: coefficients differ from {bank_file}")


def check_code(capture, line):
    """The code set of the capture must be legal and the one the plan drew."""
    name = line["file"]
    for key in ("paired", "chips", "chip_len", "shift"):
        if field(capture, key, name) != field(line, key, PLAN_NAME):
            raise MeasureError(f"{name}: {key} {capture[key]}, plan {line[key]}")
    chips = capture["chips"]
    if not 1 <= chips <= CHIPS_MAX or not 1 <= capture["chip_len"] <= CHIP_LEN_MAX:
        raise MeasureError(f"{name}: {chips} chips of {capture['chip_len']} samples")
    if not 0 <= capture["shift"] <= SHIFT_MAX:
        raise MeasureError(f"{name}: shift {capture['shift']}")
    for key in ("code_a", "code_b"):
        values = integers(field(capture, key, name), (chips,), -1, 1, f"{name} {key}")
        planned = integers(field(line, key, PLAN_NAME), (chips,), -1, 1, f"{PLAN_NAME} {key}")
        if not np.array_equal(values, planned):
            raise MeasureError(f"{name}: {key} {values.tolist()}, plan {planned.tolist()}")
    taps = integers(field(capture, "filter", name), (CHIP_TAPS,), COEF_MIN, COEF_MAX,
                    f"{name} filter")
    planned = integers(field(line, "filter", PLAN_NAME), (CHIP_TAPS,), COEF_MIN, COEF_MAX,
                       f"{PLAN_NAME} filter")
    if not np.array_equal(taps, planned):
        raise MeasureError(f"{name}: chip filter {taps.tolist()}, plan {planned.tolist()}")


# =============================================================================
# Float delay-and-sum
# =============================================================================

def rounded_root(q):
    """Square root of non-negative integers, rounded to the nearest integer."""
    root = np.floor(np.sqrt(q.astype(float))).astype(np.int64)
    root -= (root * root > q).astype(np.int64)
    root += ((root + 1) * (root + 1) <= q).astype(np.int64)
    return root + (q - root * root > root).astype(np.int64)


def focus_delay(rho_sq, sag, k):
    """Focus law in 1/16 sample, with the square root rounded to the nearest integer."""
    return 8 * k + rounded_root(rho_sq + (8 * k - sag) ** 2)


def two_way_delay(transmit, receive, k):
    """Two-way law of an STA firing in 1/16 sample, each ring given as (rho_sq, sag).

    The sum of the two exact roots is rounded once, with the correction c
    decided from the residuals by exact integer products.
    """
    legs = []
    for rho_sq, sag in (transmit, receive):
        q = rho_sq + (8 * k - sag) ** 2
        s = rounded_root(q)
        legs.append((s, q - s * s))
    (s_t, e_t), (s_r, e_r) = legs
    up = (e_r > 0) & (e_t * s_r + s_t * (e_r - s_r) > 0)
    down = (e_r < 0) & (e_t * s_r + s_t * (e_r + s_r) < 0)
    return s_t + s_r + up.astype(np.int64) - down.astype(np.int64)


def ramp(k, start, length):
    if length == 0:
        return np.where(k < start, 0.0, float(WEIGHT_ONE))
    weight = (k - start) * float(WEIGHT_ONE // length)
    return np.where(k < start, 0.0, np.where(k >= start + length, float(WEIGHT_ONE), weight))


def check_tone(acq, tone, name, ring):
    """The acquired input must be the full-scale tone of the plan."""
    a = np.arange(acq.size)
    basis = np.stack([np.sin(2 * np.pi * tone * a), np.cos(2 * np.pi * tone * a),
                      np.ones(acq.size)], axis=1)
    solution, *_ = np.linalg.lstsq(basis, acq, rcond=None)
    amplitude = math.hypot(solution[0], solution[1])
    residual = math.sqrt(np.mean((acq - basis @ solution) ** 2))
    if amplitude < TONE_MIN_AMPLITUDE or residual > TONE_MAX_RESIDUAL:
        raise MeasureError(f"{name}: ring {ring} input is not a full-scale tone at {tone} fs "
                           f"(amplitude {amplitude:.1f}, residual {residual:.2f} RMS)")


def ring_law(capture, ring, samples, name, transmit=None):
    """Tap index, phase and weight of one ring over beam samples 0 .. samples - 1.

    With a transmitting ring the delay is the two-way law of an STA firing,
    and a sample counts only where the transmit weight is non-zero as well.
    """
    k = np.arange(samples, dtype=np.int64)
    receive = (capture["rho_sq"][ring], capture["sag"][ring])
    if transmit is None:
        delay = focus_delay(*receive, k)
        live_transmit = True
    else:
        delay = two_way_delay((capture["rho_sq"][transmit], capture["sag"][transmit]), receive, k)
        live_transmit = ramp(k, capture["join"][transmit], capture["ramp"][transmit]) != 0
    index = delay >> 4
    phase = delay & 15
    weight = ramp(k, capture["join"][ring], capture["ramp"][ring])
    live = (weight != 0) & live_transmit

    # A weighted tap outside the delay window, or an index held at the
    # firing's running maximum where the two-way law falls, is clamped by the
    # block, which no delay-and-sum matches, so the geometry does not measure.
    held = live & (index < np.maximum.accumulate(index))
    if held.any():
        raise MeasureError(f"{name}: ring {ring} is held at the running maximum index at "
                           f"{int(held.sum())} weighted samples from {int(k[held][0])}")
    outside = live & ((index - 3 < k - WIN_LOW) | (index + 4 > k + WIN_HIGH))
    if outside.any():
        raise MeasureError(f"{name}: ring {ring} leaves the delay window at "
                           f"{int(outside.sum())} weighted samples from {int(k[outside][0])}")
    return index, phase, weight, live


def delay_and_sum(capture, acq_all, samples, name, transmit=None):
    """Float beam of real acquisitions (rings x span) over beam samples 0 .. samples - 1."""
    coef = integers(field(capture, "coef", name), (PHASES, TAPS), COEF_MIN, COEF_MAX,
                    f"{name} coef").astype(float)
    beam = np.zeros(samples)
    for ring in range(capture["rings"]):
        index, phase, weight, live = ring_law(capture, ring, samples, name, transmit)
        taps = index[live, None] + np.arange(TAPS)[None, :] - 3 + PRE_ROLL
        focused = (coef[phase[live]] * acq_all[ring][taps]).sum(axis=1) / 2.0**11
        beam[live] += focused * weight[live] / 2.0**16
    return beam


def acquisitions(capture, name, acquired, samples):
    span = samples + PRE_ROLL + WIN_HIGH
    return integers(acquired, (capture["rings"], span), ADC_MIN, ADC_MAX, f"{name} acq")


def beamform(capture, name, acquired=None, count=None):
    """Float beam of one firing over beam samples 0 .. count - 1."""
    samples = capture["samples"] if count is None else count
    if acquired is None:
        acquired = field(capture, "acq", name)
    acq_all = acquisitions(capture, name, acquired, samples)
    if "tone_freq" in capture:
        for ring in range(capture["rings"]):
            check_tone(acq_all[ring].astype(float), capture["tone_freq"], name, ring)
    return delay_and_sum(capture, acq_all.astype(float), samples, name)


def correlate(beam, taps, code, chip_len, samples):
    """Chip filter and code correlation of one shot, in float, before the shift."""
    filtered_count = samples + (len(code) - 1) * chip_len
    padded = np.concatenate([np.zeros(CHIP_CENTRE), beam])
    if filtered_count + CHIP_TAPS - 1 > padded.size:
        raise MeasureError(f"{filtered_count} filtered samples need beam beyond "
                           f"{beam.size} samples")
    filtered = np.zeros(filtered_count)
    for t in range(CHIP_TAPS):
        filtered += taps[t] / CHIP_ONE * padded[t:t + filtered_count]
    out = np.zeros(samples)
    for j, chip in enumerate(code):
        out += chip * filtered[j * chip_len:j * chip_len + samples]
    return out


def shot_acquisitions(capture, name):
    shots = field(capture, "shots", name)
    twice = (capture["coded"] and capture["paired"]) or capture.get("inverted", 0)
    expected = 2 if twice else 1
    if not isinstance(shots, list) or len(shots) != expected:
        raise MeasureError(f"{name}: {len(shots) if isinstance(shots, list) else 0} shots, "
                           f"expected {expected}")
    return [field(shot, "acq", name) for shot in shots]


def compressed_line(capture, name):
    """Float line of a single-zone coded firing, or of its pair."""
    samples = capture["samples"]
    spc = capture["spc"]
    count = field(capture, "beam_samples", name)
    words = (samples + spc - 1) // spc
    if count != spc * (words + COMP_LOOKAHEAD // spc):
        raise MeasureError(f"{name}: {count} beam samples, expected "
                           f"{spc * (words + COMP_LOOKAHEAD // spc)}")
    taps = np.array(capture["filter"], dtype=float)
    total = np.zeros(samples)
    for shot, acquired in enumerate(shot_acquisitions(capture, name)):
        beam = beamform(capture, f"{name} shot {'AB'[shot]}", acquired, count)
        code = capture["code_b"] if shot else capture["code_a"]
        total += correlate(beam, taps, code, capture["chip_len"], samples)
    return total / 2.0**capture["shift"]


def inverted_line(capture, name):
    """Float line of a single-zone inverted pair, the sum of its two shots."""
    samples = capture["samples"]
    shots = []
    for shot, acquired in enumerate(shot_acquisitions(capture, name)):
        acq = acquisitions(capture, f"{name} shot {'AB'[shot]}", acquired, samples)
        peak = int(np.max(np.abs(acq)))
        if peak < ECHO_MIN_PEAK:
            raise MeasureError(f"{name}: shot {'AB'[shot]} acquired no echo "
                               f"(peak {peak} LSB, expected at least {ECHO_MIN_PEAK})")
        shots.append(acq)
    beams = [delay_and_sum(capture, acq.astype(float), samples, name) for acq in shots]
    negated = bool(np.array_equal(shots[1], -shots[0]) and shots[0].min() > ADC_MIN)
    return beams[0] + beams[1], beams[0], negated


def sta_rings(capture, name):
    """Transmitting rings of an STA capture, one shot per mask bit in ascending order."""
    mask = field(capture, "sta_mask", name)
    shift = field(capture, "sta_shift", name)
    if field(capture, "sta", name) != 1 or capture["coded"] or capture.get("inverted", 0):
        raise MeasureError(f"{name}: not an STA line of an uncoded zone")
    if not 0 < mask < 1 << capture["rings"] or not 0 <= shift <= STA_SHIFT_MAX:
        raise MeasureError(f"{name}: mask 0x{mask:x} shift {shift} outside the build's range")
    rings = [ring for ring in range(capture["rings"]) if mask >> ring & 1]
    shots = field(capture, "shots", name)
    if not isinstance(shots, list) or [field(shot, "tx_ring", name) for shot in shots] != rings:
        raise MeasureError(f"{name}: shots do not fire the rings {rings} of the mask in order")
    return rings, shots


def sta_line(capture, name):
    """Float line of an STA capture: every firing's two-way beam under its transmit weight."""
    samples = capture["samples"]
    k = np.arange(samples)
    total = np.zeros(samples)
    rings, shots = sta_rings(capture, name)
    for ring, shot in zip(rings, shots):
        where = f"{name} firing of ring {ring}"
        acq = acquisitions(capture, where, field(shot, "acq", name), samples).astype(float)
        if "tone_freq" in capture:
            for receive in range(capture["rings"]):
                check_tone(acq[receive], capture["tone_freq"], where, receive)
        beam = delay_and_sum(capture, acq, samples, where, transmit=ring)
        total += beam * ramp(k, capture["join"][ring], capture["ramp"][ring]) / WEIGHT_ONE
    return total / 2.0**capture["sta_shift"]


def quadrature(acq, tone):
    """In-phase and quadrature tones fitted to one ring's acquisition."""
    a = np.arange(acq.size)
    sine, cosine = np.sin(2 * np.pi * tone * a), np.cos(2 * np.pi * tone * a)
    basis = np.stack([sine, cosine, np.ones(acq.size)], axis=1)
    (s, c, _), *_ = np.linalg.lstsq(basis, acq, rcond=None)
    return s * sine + c * cosine, s * cosine - c * sine


def predict(path):
    """Peaks of a coded tone line before the shift: the line, its largest shot, its envelope."""
    name = os.path.basename(path)
    capture = load(path)
    if not field(capture, "coded", name):
        raise MeasureError(f"{name}: the prediction is for coded lines")
    tone = field(capture, "tone_freq", name)
    samples = capture["samples"]
    count = field(capture, "beam_samples", name)
    taps = np.array(field(capture, "filter", name), dtype=float)
    total = np.zeros(samples)
    analytic = np.zeros(samples, dtype=complex)
    shot_peak = 0.0
    for shot, acquired in enumerate(shot_acquisitions(capture, name)):
        acq = acquisitions(capture, name, acquired, count).astype(float)
        code = capture["code_b"] if shot and capture["paired"] else capture["code_a"]
        for ring in range(capture["rings"]):
            check_tone(acq[ring], tone, name, ring)
        beam = delay_and_sum(capture, acq, count, name)
        compressed = correlate(beam, taps, code, capture["chip_len"], samples)
        shot_peak = max(shot_peak, float(np.max(np.abs(compressed))))
        total += compressed
        fitted = [quadrature(acq[ring], tone)[1] for ring in range(capture["rings"])]
        beam = delay_and_sum(capture, np.array(fitted), count, name)
        analytic += compressed + 1j * correlate(beam, taps, code, capture["chip_len"], samples)
    return float(np.max(np.abs(total))), shot_peak, float(np.max(np.abs(analytic)))


# =============================================================================
# Measure
# =============================================================================

def level(values):
    rms = math.sqrt(np.mean(np.asarray(values, dtype=float)**2))
    return 20 * math.log10(max(rms, 1e-12) / (FULL_SCALE / math.sqrt(2)))


def describe(line, header):
    if header["inverted"]:
        return f"{line['target']} target pattern {line['pattern']}"
    if header["compound"]:
        rings = " every ring on one geometry" if line.get("coherent") else ""
        return (f"{line['looks']} looks motion {line['fraction']:.3f} of a quarter wavelength"
                f"{rings} tone {line['tone']:.3f} fs")
    if header["sta"]:
        rings = " every ring on one geometry" if line.get("coherent") else ""
        return (f"mask 0x{line['sta_mask']:02x} h {line['sta_shift']}{rings} tone "
                f"{line['tone']:.3f} fs")
    if not header["coded"]:
        return f"tone {line['tone']:.3f} fs"
    pair = " pair" if line["paired"] else ""
    scale = " near full scale" if line.get("full_scale") else ""
    return (f"code {line['name']}{pair}{scale} {line['chips']}x{line['chip_len']} "
            f"shift {line['shift']} tone {line['tone']:.3f} fs")


def residual_bound(rings):
    """Largest line sample of a single-zone inverted line of exactly negated shots."""
    return 1 + rings // 2


def unclipped(out, how):
    """Refuses a line with samples at the 18-bit limit, which no float model follows."""
    clipped = int(np.count_nonzero((out == BEAM_MIN) | (out == BEAM_MAX)))
    if clipped:
        raise MeasureError(f"{clipped} output samples at the 18-bit limit, {how}")


def measure_line(capture, header, line, name, where):
    """Error of one line against the float model, and the figure lines it prints."""
    samples = header["samples"]
    out = integers(field(capture, "out", name), (samples,), BEAM_MIN, BEAM_MAX, f"{name} out")
    notes = []
    failed = False
    if header["coded"]:
        unclipped(out, "the plan must keep the compressed line inside it")
        error = out - compressed_line(capture, name)
        notes.append(f"line at {level(out):.1f} dBFS RMS")
        if line.get("full_scale"):
            peak = int(np.max(np.abs(out)))
            peak_db = 20 * math.log10(max(peak, 1) / BEAM_MAX)
            near = peak_db >= -FULL_SCALE_MARGIN_DB
            failed |= not near
            notes.append(f"peak {peak} LSB at {peak_db:.2f} dB of full scale (predicted "
                         f"{line['predicted_peak']:.0f}, one shot {line['predicted_shot']:.0f}, "
                         f"envelope {line['predicted_envelope']:.0f}), within "
                         f"{FULL_SCALE_MARGIN_DB:.0f} dB {'yes' if near else 'no, FAIL'}")
    elif header["inverted"]:
        model, shot_a, negated = inverted_line(capture, name)
        error = out - model
        if line["target"] == "harmonic":
            model_peak = float(np.max(np.abs(model)))
            if model_peak < HARMONIC_MIN_PEAK:
                raise MeasureError(f"float line peaks at {model_peak:.1f} LSB, the harmonic "
                                   f"targets must leave at least {HARMONIC_MIN_PEAK:.0f}")
            notes.append(f"line at {level(out):.1f} dBFS RMS, peak {int(np.max(np.abs(out)))} LSB")
        else:
            low, high = int(out.min()), int(out.max())
            single = float(np.max(np.abs(shot_a)))
            residual = max(abs(low), abs(high))
            cancel = 20 * math.log10(max(residual, 0.5) / max(single, 1e-12))
            text = (f"residual {low}..{high} LSB, {level(out):.1f} dBFS RMS, one shot peaks at "
                    f"{single:.0f} LSB, cancellation {cancel:.1f} dB")
            if negated:
                bound = residual_bound(header["rings"])
                inside = low >= 0 and high <= bound
                failed |= not inside
                text += (f", shots exactly negated, specified 0..{bound} LSB "
                         f"{'held' if inside else 'not held, FAIL'}")
            else:
                text += ", shots not exactly negated, no bound applies"
            notes.append(text)
    elif header["sta"]:
        unclipped(out, "the shift must keep the summed line inside it")
        error = out - sta_line(capture, name)
        peak = int(np.max(np.abs(out)))
        notes.append(f"{len(capture['shots'])} firings, line at {level(out):.1f} dBFS RMS, peak "
                     f"{peak} LSB at {20 * math.log10(max(peak, 1) / BEAM_MAX):.2f} dB of full scale")
    else:
        error = out - beamform(capture, name)
    return level(error), notes, failed


def measure_compound(capture, name):
    """Error of a compound line against the float model of its looks."""
    import compound
    error, notes, cells = compound.accuracy_line(capture, name)
    return error, notes, cells


def measure(directory):
    header, lines = read_plan(directory)
    build = header["build"]
    samples = header["samples"]
    title = {"uncoded": "accuracy", "coded": "accuracy coded", "inverted": "accuracy inverted",
             "sta": "accuracy STA", "compound": "accuracy compound"}[header["kind"]]
    planned = {line["file"] for line in lines}
    for path in sorted(glob.glob(os.path.join(directory, "line_*.json"))):
        if os.path.basename(path) not in planned:
            raise MeasureError(f"capture {os.path.basename(path)} is not in the plan")

    worst = None
    failed = 0
    for line in lines:
        name = field(line, "file", PLAN_NAME)
        where = f"{title} {build} geometry {line['geometry']} {describe(line, header)}"
        try:
            capture = load(os.path.join(directory, name))
            check_capture(capture, header, line)
            span = f"samples 0..{samples - 1}"
            if header["compound"]:
                dbfs, notes, cells = measure_compound(capture, name)
                span = f"pairs 0..{cells - 1}"
                other = False
            else:
                dbfs, notes, other = measure_line(capture, header, line, name, where)
        except MeasureError as problem:
            print(f"{where}: error: {problem}, FAIL")
            failed += 1
            continue
        verdict = "pass" if dbfs < TARGET_DBFS and not other else "FAIL"
        failed += verdict == "FAIL"
        signal = "".join(f", {note}" for note in notes)
        print(f"{where}: {dbfs:6.1f} dBFS RMS error over {span}{signal}, "
              f"target < {TARGET_DBFS:.0f} dBFS, {verdict}")
        if verdict == "FAIL":
            print(f"{title} {build} geometry {line['geometry']}: rho_sq {capture['rho_sq']} "
                  f"sag {capture['sag']} join {capture['join']} ramp {capture['ramp']}")
            if header["coded"]:
                print(f"{title} {build} geometry {line['geometry']}: code_a {capture['code_a']} "
                      f"code_b {capture['code_b']} filter {capture['filter']}")
        if worst is None or dbfs > worst[0]:
            worst = (dbfs, line["geometry"], describe(line, header))

    verdict = "FAIL" if failed else "pass"
    figure = "none measured" if worst is None else \
        f"{worst[0]:.1f} dBFS RMS error (geometry {worst[1]}, {worst[2]})"
    variants = KINDS[header["kind"]][0]
    print(f"{title} {build} worst: {figure}, "
          f"{header['geometries']} geometries x {header['variants']} {variants} "
          f"x {samples} samples, seed {header['seed']}, target < {TARGET_DBFS:.0f} dBFS, "
          f"{len(lines) - failed} passed, {failed} failed, {verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("capture_dir", nargs="?")
    parser.add_argument("--predict", metavar="CAPTURE")
    args = parser.parse_args()
    try:
        if args.predict:
            line_peak, shot_peak, envelope = predict(args.predict)
            print(f"{line_peak:.3f} {shot_peak:.3f} {envelope:.3f}")
            return 0
        if not args.capture_dir:
            raise MeasureError("no capture folder given")
        return measure(args.capture_dir)
    except MeasureError as error:
        print(f"accuracy: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
