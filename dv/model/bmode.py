#!/usr/bin/env python3
# =============================================================================
# bmode.py : B-mode detector figures against the float mapping
# =============================================================================
"""Figures of the B-mode detector.

The logarithm is checked on every power p from 1 to 2^35. lambda depends only
on the leading one of p and the 15 bits below it, so it is constant over each
run of powers that share them. The real and the rounded 1024 log2 p never
fall as p grows, so the two ends of a run bound the error over all of it.

The bytes of each captured B-mode line are mapped again from the pairs of the
same line fired without the flag. The float mapping takes the real
1024 log2 p and the exact linear interpolation of the gain table, and the
integer rule of the interface specification, written here apart from the
testbench's model, must give the captured bytes exactly, which shows that
both lines saw the same pairs. Tone lines are also compared with the float
delay-and-sum chain, mixed down on the phase grid of the NCO tables and
filtered with the design's taps as real values, over the bytes whose float
value lies between the clamps.
"""

import argparse
import decimal
import math
import os
import sys

import numpy as np

import compound
import float_das
from float_das import MeasureError, field, integers, load

PLAN_NAME = "bmode_plan.json"

# Constants of the interface specification, sections 4.20 and 4.21
POWER_MAX = 2**35
POWER_BITS = 36
SEGMENT_BITS = 5
STEP_BITS = 10
RUN_BITS = SEGMENT_BITS + STEP_BITS
LOG_MAX = 35840
SLOPE_MAX = 4095
FLOOR_MAX = 65535
GAIN_MIN, GAIN_MAX = -(2**15), 2**15 - 1
GAIN_POINTS = 33
GAIN_SHIFT = 7
BYTE_MAX = 255
BYTE_SHIFT = 16
PAYLOAD_MIN, PAYLOAD_MAX = -(2**17), 2**17 - 1
WORD_BITS = 18
BEAT_BITS = 64
HEADER_BEATS = 2
TRAILER_BEATS = 1

# Bounds stated for lambda, in units, and the byte bound 0.5 + 1.61 A / 2^16
LOG_BOUND_REAL = 1.11
LOG_BOUND_ROUNDED = 1
BYTE_BOUND_BASE = 0.5
BYTE_BOUND_SLOPE = 1.61

# target of the byte against the float mapping on the block's own pairs
TARGET_LSB = 1.0

# Share of the compared bytes that must lie between the clamps, or the draws
# of A, F and the gain table measure little but the clamps
INSIDE_SHARE_MIN = 0.25

# A tone line must carry its planned amplitude within this share
TONE_TOLERANCE = 0.02

# Values this close to a half unit are rounded again in exact arithmetic
TIE_GUARD = 1e-7


# =============================================================================
# Logarithm
# =============================================================================

def log_table():
    """T[i] = round(1024 log2(1 + i / 32)). No entry but the ends is exact,
    so none lies on a half unit."""
    return np.array([math.floor(1024.0 * math.log2(1.0 + i / 32.0) + 0.5)
                     for i in range(2**SEGMENT_BITS + 1)], dtype=np.int64)


TABLE = log_table()


def log_units(p):
    """lambda of powers p >= 1 (int64 array), by the steps of section 4.20."""
    p = np.asarray(p, dtype=np.int64)
    e = np.zeros(p.shape, dtype=np.int64)
    for shift in range(POWER_BITS - 1, -1, -1):
        e = np.where((e == 0) & (p >> shift > 0), shift, e)
    x = p << (POWER_BITS - 1 - e)
    s = (x >> (POWER_BITS - 1 - SEGMENT_BITS)) & (2**SEGMENT_BITS - 1)
    t = (x >> (POWER_BITS - 1 - RUN_BITS)) & (2**STEP_BITS - 1)
    step = TABLE[s + 1] - TABLE[s]
    return 1024 * e + TABLE[s] + ((step * t + 512) >> STEP_BITS)


def runs():
    """First and last power of every run of equal lambda, 1 .. 2^35."""
    lows, highs = [], []
    for e in range(POWER_BITS):
        if e < RUN_BITS:
            p = np.arange(1 << e, 1 << (e + 1), dtype=np.int64)
            lows.append(p)
            highs.append(p)
            continue
        top = np.arange(1 << RUN_BITS, 1 << (RUN_BITS + 1), dtype=np.int64)
        low = top << (e - RUN_BITS)
        high = ((top + 1) << (e - RUN_BITS)) - 1
        keep = low <= POWER_MAX
        lows.append(low[keep])
        highs.append(np.minimum(high[keep], POWER_MAX))
    return np.concatenate(lows), np.concatenate(highs)


def exact_round(power):
    """round(1024 log2 p) in decimal arithmetic, for values near a half unit."""
    with decimal.localcontext() as context:
        context.prec = 60
        value = decimal.Decimal(1024) * decimal.Decimal(int(power)).ln() / decimal.Decimal(2).ln()
        return int((value + decimal.Decimal("0.5")).to_integral_value(rounding=decimal.ROUND_FLOOR))


def rounded_log(p):
    real = 1024.0 * np.log2(p.astype(float))
    rounded = np.floor(real + 0.5).astype(np.int64)
    near = np.abs(real - np.floor(real) - 0.5) < TIE_GUARD
    for index in np.flatnonzero(near):
        rounded[index] = exact_round(p[index])
    return real, rounded, int(np.count_nonzero(near))


def logarithm():
    """Error of lambda against the real and the rounded 1024 log2 p."""
    low, high = runs()
    lam = log_units(low)
    if not np.array_equal(lam, log_units(high)):
        raise MeasureError("lambda differs between the ends of a run")
    covered = int(np.sum(high - low + 1))
    if covered != POWER_MAX or low[0] != 1 or high[-1] != POWER_MAX or \
            not np.array_equal(low[1:], high[:-1] + 1):
        raise MeasureError(f"the runs cover {covered} powers, expected every p from 1 to 2^35")
    worst_real = (0.0, 0)
    worst_rounded = (0, 0)
    guarded = 0
    for ends in (low, high):
        real, rounded, near = rounded_log(ends)
        guarded += near
        error = lam - real
        at = int(np.argmax(np.abs(error)))
        if abs(error[at]) > abs(worst_real[0]):
            worst_real = (float(error[at]), int(ends[at]))
        difference = lam - rounded
        at = int(np.argmax(np.abs(difference)))
        if abs(difference[at]) > abs(worst_rounded[0]):
            worst_rounded = (int(difference[at]), int(ends[at]))
    return {"runs": low.size, "low": int(lam.min()), "high": int(lam.max()), "real": worst_real,
            "rounded": worst_rounded, "guarded": guarded}


def report_logarithm():
    result = logarithm()
    failed = 0
    real, at_real = result["real"]
    rounded, at_rounded = result["rounded"]
    held_real = abs(real) <= LOG_BOUND_REAL
    held_rounded = abs(rounded) <= LOG_BOUND_ROUNDED
    held_range = result["low"] == 0 and result["high"] == LOG_MAX
    failed += (not held_real) + (not held_rounded) + (not held_range)
    prefix = "bmode logarithm:"
    print(f"{prefix} table T[0..32] = round(1024 log2(1 + i / 32)), T[1] {TABLE[1]}, "
          f"T[16] {TABLE[16]}, T[31] {TABLE[31]}, T[32] {TABLE[32]}")
    print(f"{prefix} every p from 1 to 2^35 in {result['runs']} runs of equal lambda, both ends "
          f"of each, {result['guarded']} values near a half unit rounded exactly")
    print(f"{prefix} lambda {result['low']} .. {result['high']}, specified 0 .. {LOG_MAX}, "
          f"{'held' if held_range else 'not held, FAIL'}")
    print(f"{prefix} largest |lambda - 1024 log2 p| {abs(real):.4f} units ({real:+.4f} at "
          f"p = {at_real}), specified {LOG_BOUND_REAL}, {'held' if held_real else 'not held, FAIL'}")
    print(f"{prefix} largest |lambda - round(1024 log2 p)| {abs(rounded)} units ({rounded:+d} at "
          f"p = {at_rounded}), specified {LOG_BOUND_ROUNDED}, "
          f"{'held' if held_rounded else 'not held, FAIL'}")
    print(f"{prefix} {failed} failed, {'pass' if not failed else 'FAIL'}")
    return 1 if failed else 0


# =============================================================================
# Byte mapping
# =============================================================================

def depth_gain(gain, depth):
    """Integer G and exact G_real of pairs at the given depths."""
    j = depth >> GAIN_SHIFT
    r = depth & ((1 << GAIN_SHIFT) - 1)
    lower, upper = gain[j], gain[j + 1]
    step = upper - lower
    return lower + ((step * r + 64) >> GAIN_SHIFT), lower + step * r / 2.0**GAIN_SHIFT


def block_bytes(power, depth, slope, floor, gain):
    """Bytes by the integer rule of section 4.20."""
    lam = log_units(np.maximum(power, 1))
    integer_gain, _ = depth_gain(gain, depth)
    value = lam + integer_gain - floor
    byte = np.clip((slope * value + (1 << (BYTE_SHIFT - 1))) >> BYTE_SHIFT, 0, BYTE_MAX)
    return np.where(power == 0, 0, byte)


def float_bytes(power, depth, slope, floor, gain):
    """clamp(A (1024 log2 p + G_real - F) / 2^16, 0, 255), and 0 for p = 0."""
    _, real_gain = depth_gain(gain, depth)
    live = power > 0
    level = np.zeros(power.shape)
    level[live] = 1024.0 * np.log2(power[live].astype(float))
    value = slope * (level + real_gain - floor) / 2.0**BYTE_SHIFT
    return np.where(live, np.clip(value, 0.0, float(BYTE_MAX)), 0.0)


def byte_bound(slope):
    return BYTE_BOUND_BASE + BYTE_BOUND_SLOPE * slope / 2.0**BYTE_SHIFT


# =============================================================================
# Captures
# =============================================================================

def record_beats(payload_bits):
    return HEADER_BEATS + (payload_bits + BEAT_BITS - 1) // BEAT_BITS + TRAILER_BEATS


class Line:
    """One B-mode line and the pairs of the same line fired without the flag."""

    def __init__(self, directory, entry, header):
        self.name = field(entry, "file", PLAN_NAME)
        capture = load(os.path.join(directory, self.name))
        self.capture = capture
        for key in ("build", "rings", "spc"):
            if field(capture, key, self.name) != header[key]:
                raise MeasureError(f"{self.name}: {key} {capture[key]}, plan {header[key]}")
        self.draw = field(entry, "draw", PLAN_NAME)
        self.samples = field(capture, "samples", self.name)
        decim = field(capture, "decim", self.name)
        if decim not in (0, 1, 2):
            raise MeasureError(f"{self.name}: decimation code {decim}")
        self.factor = 2 << decim
        self.cells = self.samples // self.factor
        self.looks = field(capture, "looks", self.name)
        extra = self.looks - 1 if self.looks else 0
        self.slope = field(capture, "slope", self.name)
        self.floor = field(capture, "floor", self.name)
        if not 0 <= self.slope <= SLOPE_MAX or not 0 <= self.floor <= FLOOR_MAX:
            raise MeasureError(f"{self.name}: A {self.slope} F {self.floor} outside the fields")
        self.gain = integers(field(capture, "gain", self.name), (GAIN_POINTS,), GAIN_MIN, GAIN_MAX,
                             f"{self.name} gain")
        self.words = integers(field(capture, "words", self.name), (2 * self.cells + extra,),
                              PAYLOAD_MIN, PAYLOAD_MAX, f"{self.name} words")
        self.bytes = integers(field(capture, "bytes", self.name), (self.cells + 2 * extra,), 0,
                              BYTE_MAX, f"{self.name} bytes")
        self.phase_words = self.words[2 * self.cells:]
        pairs = self.words[:2 * self.cells].reshape(self.cells, 2)
        self.power = pairs[:, 0] ** 2 + pairs[:, 1] ** 2
        self.depth = np.arange(self.cells, dtype=np.int64) * self.factor
        self.records = {kind: field(capture, kind, self.name) for kind in ("iq_record",
                                                                            "bmode_record")}
        self.chain = entry.get("chain")

    def describe(self):
        kind = f"compound M {self.looks} " if self.looks else ""
        return f"{kind}N {self.samples} D {self.factor}"


def check_records(line):
    """Header counts and beats of both records against the record format."""
    extra = line.looks - 1 if line.looks else 0
    words = 2 * line.cells + extra
    count = line.cells + 2 * extra
    expected = {"iq_record": (words, record_beats(WORD_BITS * words), 0),
                "bmode_record": (count, record_beats(8 * count), 1)}
    problems = []
    for kind, (size, beats, flag) in expected.items():
        record = line.records[kind]
        seen = (field(record, "count", line.name), field(record, "beats", line.name),
                field(record, "flag", line.name))
        if seen != (size, beats, flag):
            problems.append(f"{kind} count {seen[0]} beats {seen[1]} bit 13 {seen[2]}, expected "
                            f"{size} {beats} {flag}")
    return problems, words, count


def phase_bytes(phase_words):
    """Two bytes of each phase word, low byte first."""
    values = []
    for word in phase_words:
        values += [int(word) & 0xFF, (int(word) >> 8) & 0xFF]
    return np.array(values, dtype=np.int64)


def tone_chain(directory, line):
    """Float bytes of the tone line from the float delay-and-sum chain."""
    name = line.chain
    capture = load(os.path.join(directory, name))
    if field(capture, "samples", name) != line.samples or \
            2 << field(capture, "decim", name) != line.factor:
        raise MeasureError(f"{name}: not the line of {line.name}")
    block = field(capture, "bmode", name)
    for key, value in (("slope", line.slope), ("floor", line.floor)):
        if field(block, key, name) != value:
            raise MeasureError(f"{name}: {key} {block[key]}, {line.name} {value}")
    if not np.array_equal(np.array(field(block, "gain", name)), line.gain):
        raise MeasureError(f"{name}: gain table differs from {line.name}")
    out = integers(field(capture, "out", name), (line.cells,), 0, BYTE_MAX, f"{name} out")
    if not np.array_equal(out, line.bytes):
        raise MeasureError(f"{name}: bytes differ from {line.name}")
    shots = field(capture, "shots", name)
    if not isinstance(shots, list) or len(shots) != 1:
        raise MeasureError(f"{name}: expected one firing")
    acq = float_das.acquisitions(capture, name, field(shots[0], "acq", name), line.samples)
    amplitude = field(capture, "tone_amplitude", name)
    for ring in range(capture["rings"]):
        fitted = tone_amplitude(acq[ring].astype(float), field(capture, "tone_freq", name))
        if abs(fitted - amplitude) > TONE_TOLERANCE * amplitude + 1.0:
            raise MeasureError(f"{name}: ring {ring} acquires a tone of {fitted:.1f}, planned "
                               f"{amplitude:.1f}")
    beam = float_das.delay_and_sum(capture, acq.astype(float), line.samples, name)
    pairs = compound.demodulate(beam, field(capture, "nco", name), line.factor)
    power = np.abs(pairs) ** 2
    _, real_gain = depth_gain(line.gain, line.depth)
    value = line.slope * (1024.0 * np.log2(np.maximum(power, 1e-300)) + real_gain -
                          line.floor) / 2.0**BYTE_SHIFT
    return value, amplitude, field(capture, "tone_freq", name)


def tone_amplitude(acq, tone):
    a = np.arange(acq.size)
    basis = np.stack([np.sin(2 * np.pi * tone * a), np.cos(2 * np.pi * tone * a),
                      np.ones(acq.size)], axis=1)
    solution, *_ = np.linalg.lstsq(basis, acq, rcond=None)
    return math.hypot(solution[0], solution[1])


# =============================================================================
# Figures
# =============================================================================

def report(directory):
    plan = load(os.path.join(directory, PLAN_NAME))
    header = {key: field(plan, key, PLAN_NAME) for key in ("build", "rings", "spc", "seed")}
    entries = field(plan, "lines", PLAN_NAME)
    if not isinstance(entries, list) or not entries:
        raise MeasureError(f"{PLAN_NAME}: no lines")
    build = header["build"]
    prefix = f"bmode {build}:"
    failed = 0
    figures = 0

    def say(text):
        nonlocal figures
        figures += 1
        print(f"{prefix} {text}")

    lines = [Line(directory, entry, header) for entry in entries]

    # integer rule and record format
    compared = 0
    inside = 0
    unequal = 0
    worst = None
    worst_bound = None
    worst_by_kind = {}
    sizes = {}
    for line in lines:
        problems, words, count = check_records(line)
        for problem in problems:
            print(f"{prefix} {line.name} ({line.describe()}): {problem}, FAIL")
        failed += len(problems)
        key = line.describe()
        sizes.setdefault(key, (line, words, count))

        expected = block_bytes(line.power, line.depth, line.slope, line.floor, line.gain)
        seen = line.bytes[:line.cells]
        wrong = np.flatnonzero(expected != seen)
        if wrong.size:
            c = int(wrong[0])
            print(f"{prefix} {line.name} ({key}, A {line.slope} F {line.floor}): {wrong.size} "
                  f"bytes differ from the integer rule, first pair {c} (I {line.words[2 * c]}, "
                  f"Q {line.words[2 * c + 1]}, depth {c * line.factor}): {seen[c]}, expected "
                  f"{expected[c]}, FAIL")
            unequal += 1
        if line.looks:
            phases = phase_bytes(line.phase_words)
            if not np.array_equal(phases, line.bytes[line.cells:]):
                print(f"{prefix} {line.name}: phase bytes {line.bytes[line.cells:].tolist()}, "
                      f"phase words {line.phase_words.tolist()}, FAIL")
                failed += 1

        mapped = float_bytes(line.power, line.depth, line.slope, line.floor, line.gain)
        error = np.abs(seen - mapped)
        compared += error.size
        inside += int(np.count_nonzero((mapped > 0.0) & (mapped < BYTE_MAX)))
        at = int(np.argmax(error))
        entry = (float(error[at]), line, at, float(mapped[at]))
        if worst is None or entry[0] > worst[0]:
            worst = entry
        margin = error - byte_bound(line.slope)
        at = int(np.argmax(margin))
        if worst_bound is None or margin[at] > worst_bound[0]:
            worst_bound = (float(margin[at]), line, at)
        kind = f"D {line.factor}" if not line.looks else "compound"
        worst_by_kind[kind] = max(worst_by_kind.get(kind, 0.0), entry[0])
        over = np.flatnonzero(error > TARGET_LSB)
        if over.size:
            c = int(over[0])
            print(f"{prefix} {line.name} ({key}, A {line.slope} F {line.floor}, {line.draw}): "
                  f"{over.size} bytes more than {TARGET_LSB:.0f} LSB from the float mapping, first "
                  f"pair {c} (I {line.words[2 * c]}, Q {line.words[2 * c + 1]}, depth "
                  f"{c * line.factor}): {seen[c]} against {mapped[c]:.4f}, FAIL")
            failed += 1

    iq_lines = len({(line.describe(), line.words.tobytes()) for line in lines})
    say(f"{len(lines)} B-mode lines over {iq_lines} IQ lines of the same input, {compared} bytes "
        f"of pairs, {inside} of them between the clamps by the float mapping")
    share = inside / max(compared, 1)
    if share < INSIDE_SHARE_MIN:
        print(f"{prefix} only {100 * share:.1f}% of the bytes lie between the clamps, at least "
              f"{100 * INSIDE_SHARE_MIN:.0f}% are needed, FAIL")
        failed += 1
    failed += unequal
    say(f"integer rule of section 4.20 on the pairs of the IQ lines: "
        f"{'every byte equal' if not unequal else f'bytes differ on {unequal} lines'}")
    error, line, c, mapped = worst
    say(f"byte against the float mapping on the block's own pairs: largest error {error:.4f} LSB "
        f"({line.describe()}, A {line.slope} F {line.floor}, {line.draw}, pair {c} at depth "
        f"{c * line.factor}, p {int(line.power[c])}, byte {int(line.bytes[c])} against "
        f"{mapped:.4f}), target <= {TARGET_LSB:.0f} LSB, "
        f"{'pass' if error <= TARGET_LSB else 'FAIL'}")
    for kind in sorted(worst_by_kind):
        say(f"byte against the float mapping, {kind}: largest error {worst_by_kind[kind]:.4f} LSB")
    margin, line, c = worst_bound
    held = margin <= 1e-9
    say(f"byte against the specified bound 0.5 + 1.61 A / 2^16: worst margin {margin:+.4f} LSB "
        f"(A {line.slope}, pair {c}), {'held' if held else 'not held, FAIL'}")
    failed += not held

    # float delay-and-sum chain of the tone lines, above the floor and below the clamp
    tones = [line for line in lines if line.chain]
    if not tones:
        raise MeasureError("no tone lines for the float delay-and-sum chain")
    chain_errors = []
    for line in tones:
        value, amplitude, tone = tone_chain(directory, line)
        live = (value > 0.0) & (value < BYTE_MAX)
        difference = line.bytes[:line.cells][live] - value[live]
        chain_errors.append(difference)
        largest = float(np.max(np.abs(difference))) if difference.size else float("nan")
        if not difference.size:
            print(f"{prefix} {line.chain}: no byte between the clamps, FAIL")
            failed += 1
            continue
        say(f"tone {tone:.3f} fs amplitude {amplitude:.0f} LSB {line.describe()} A {line.slope} "
            f"F {line.floor}: {difference.size} bytes between the clamps, error against the float "
            f"delay-and-sum chain largest {largest:.4f} LSB, RMS "
            f"{math.sqrt(np.mean(difference ** 2)):.4f} LSB")
    every = np.concatenate(chain_errors)
    if every.size:
        say(f"float delay-and-sum chain over {len(tones)} tone lines: {every.size} bytes between "
            f"the clamps, largest error {np.max(np.abs(every)):.4f} LSB, RMS "
            f"{math.sqrt(np.mean(every ** 2)):.4f} LSB")

    # record sizes against the IQ record of the same line
    for key in sorted(sizes, key=lambda key: (sizes[key][0].looks, sizes[key][0].factor)):
        line, words, count = sizes[key]
        if line.samples != 4096:
            continue
        iq = line.records["iq_record"]["beats"]
        bmode = line.records["bmode_record"]["beats"]
        iq_payload = iq - HEADER_BEATS - TRAILER_BEATS
        bmode_payload = bmode - HEADER_BEATS - TRAILER_BEATS
        say(f"record {key}: B-mode {count} bytes, {bmode} beats ({bmode_payload} payload) "
            f"against IQ {words} words, {iq} beats ({iq_payload} payload), "
            f"{iq_payload / bmode_payload:.2f} times fewer payload beats")
    if "N 4096 D 2" not in sizes:
        print(f"{prefix} no line of N 4096 at D 2 for the record sizes, FAIL")
        failed += 1

    verdict = "FAIL" if failed else "pass"
    print(f"{prefix} {figures} figures from {len(lines)} lines, {failed} failed, {verdict}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=("logarithm", "report"))
    parser.add_argument("capture_dir", nargs="?")
    args = parser.parse_args()
    try:
        if args.action == "logarithm":
            return report_logarithm()
        if not args.capture_dir:
            raise MeasureError("no capture folder given")
        return report(args.capture_dir)
    except MeasureError as error:
        print(f"bmode: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
