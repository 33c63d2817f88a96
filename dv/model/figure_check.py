#!/usr/bin/env python3
# =============================================================================
# figure_check.py : presence and parse check of measured figures
# =============================================================================
"""Fails unless a run log holds every figure line of its run.

Each figure is a pattern that must match a given number of log lines, and
every number it captures must parse as finite. The runs check their own
targets, so this check only makes sure that no figure went missing.
"""

import argparse
import math
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]\d+)?)"


def accuracy(title, build, run, per_line):
    """Per-line figures, counted from the worst line's geometries and variants."""
    return {
        "count_from": (rf"^{title} {build} worst: {NUMBER} dBFS RMS error .*, (\d+) geometries x "
                       rf"(\d+) \w+ x (\d+) samples, seed \d+, target < -66 dBFS, (\d+) passed, "
                       r"0 failed, pass$"),
        "per_line": per_line,
        "fixed": [(rf"^tb_top {run} {build}: (\d+) passed, 0 failed$", 1)],
    }


def figures(run, build):
    per_line_error = rf" geometry \d+ .*: +{NUMBER} dBFS RMS error over samples 0\.\.\d+"
    if run == "accuracy_invert":
        spec = accuracy("accuracy inverted", build, run,
                        [(rf"^accuracy inverted {build}{per_line_error}.*, pass$", 1)])
        spec["fixed"] += [(rf"^accuracy inverted {build} geometry \d+ linear target .*residual "
                           rf"{NUMBER}\.\.{NUMBER} LSB, {NUMBER} dBFS RMS, one shot peaks at "
                           rf"{NUMBER} LSB, cancellation {NUMBER} dB", "geometries"),
                          (rf"^accuracy inverted {build} geometry \d+ harmonic target .*line at "
                           rf"{NUMBER} dBFS RMS, peak {NUMBER} LSB", "geometries")]
        return spec
    if run == "accuracy_coded":
        spec = accuracy("accuracy coded", build, run,
                        [(rf"^accuracy coded {build}{per_line_error}, line at {NUMBER} dBFS RMS"
                          r".*, pass$", 1)])
        spec["fixed"] += [(rf"^accuracy coded {build} geometry \d+ code \w+( pair)? near full "
                           rf"scale .*: +{NUMBER} dBFS RMS error .*, peak {NUMBER} LSB at "
                           rf"{NUMBER} dB of full scale \(predicted {NUMBER}, one shot {NUMBER}, envelope "
                           rf"{NUMBER}\), "
                           r"within 1 dB yes, target < -66 dBFS, pass$", "2 geometries")]
        return spec
    if run == "latency_invert":
        return {"fixed": [
            (rf"^tb_top latency_invert {build}: (\d+) configurations, transmit forward (\d+) lines "
             rf"(\d+)\.\.(\d+) cycles, reverse (\d+) lines (\d+)\.\.(\d+) cycles$", 1),
            (rf"^tb_top latency_invert {build}: first record beat .*, plain (\d+) lines "
             rf"(\d+)\.\.(\d+) cycles, inverted (\d+) lines (\d+)\.\.(\d+) cycles, coded (\d+) "
             rf"lines (\d+)\.\.(\d+) cycles, (\d+) records behind a busy stream not timed$", 1),
            (rf"^tb_top latency_invert {build}: shot B after shot A of an inverted first zone, "
             rf"(\d+) lines, {NUMBER}\.\.{NUMBER} cycles off", 1),
            (rf"^tb_top latency_invert {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "line_rate_invert":
        return {"fixed": [
            (rf"^tb_top line_rate_invert {build}: inverted pair line 4096 samples, .*, (\d+) "
             rf"crossings at 32 kHz, (\d+) fired, (\d+) refused, (\d+) dropped, line in flight "
             rf"(\d+) cycles, best rate {NUMBER} kHz$", 1),
            (rf"^tb_top line_rate_invert {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "harmonic":
        prefix = rf"^harmonic {build}:"
        return {"fixed": [
            (rf"{prefix} harmonic bank as loaded: band 0\.23\.\.0\.39 fs error worst +{NUMBER} dB "
             rf"\(phase \d+, {NUMBER} fs\), RMS +{NUMBER} dB$", 1),
            (rf"{prefix} harmonic bank as loaded: above band .* error worst +{NUMBER} dB", 2),
            (rf"{prefix} beam width W {NUMBER} samples at depth {NUMBER}", 1),
            (rf"{prefix} one shot of the target peaks at {NUMBER} dBFS \({NUMBER} LSB\) at "
             rf"{NUMBER}$", 1),
            (rf"{prefix} still linear target, fundamental cancellation {NUMBER} dB", 1),
            (rf"{prefix} still harmonic target .* harmonic peak {NUMBER} dBFS at {NUMBER} "
             rf"\(([+-]\d+\.\d+) samples\), {NUMBER} dB against one shot's fundamental$", 1),
            (rf"{prefix} motion {NUMBER} samples = W/{NUMBER} between shots, fundamental "
             rf"cancellation {NUMBER} dB", 3),
            (rf"{prefix} motion .* = W/17\.0 between shots, .*section 4\.16 expects below -20 dB "
             r"at W/17, (below|above)$", 1),
            (rf"{prefix} on the (axis|flank), (residual reaches -20 dB at a shift of W/{NUMBER} "
             r"|residual of -20 dB not crossed)", 2),
            (rf"{prefix} harmonic target with motion .*, harmonic peak {NUMBER} dBFS at {NUMBER}, "
             rf"([+-]\d+\.\d) dB against still, residual fundamental {NUMBER} dB against it$", 1),
            (rf"{prefix} flank target at lateral {NUMBER} \(W/2\), still, fundamental "
             rf"cancellation {NUMBER} dB", 1),
            (rf"{prefix} flank target at lateral {NUMBER} \(W/2\), motion .*, fundamental "
             rf"cancellation {NUMBER} dB$", 3),
            (rf"{prefix} (\d+) figures, float model error worst {NUMBER} dBFS RMS over (\d+) "
             r"lines, target < -66 dBFS, 0 failed, pass$", 1),
            (rf"^tb_top harmonic {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "harmonic_bank":
        return {"fixed": [
            (rf"^harmonic bank file: 0 of 128 taps differ from the design, pass$", 1),
            (rf"^harmonic bank file: band 0\.23\.\.0\.39 fs error worst +{NUMBER} dB", 1),
            (rf"^harmonic bank file: above band .* error worst +{NUMBER} dB", 2),
            (rf"^harmonic bank bound: least squares over .* unrounded worst +{NUMBER} dB, "
             rf"largest tap {NUMBER}$", 2),
            (rf"^harmonic bank bound: minimax 8-tap bank .* worst +{NUMBER} dB", 4),
            (rf"^harmonic bank bound: (Kaiser|Blackman) windowed-sinc bank over .* worst +{NUMBER} "
             r"dB", 4),
        ]}
    if run == "sidelobes":
        point = (rf"peak +{NUMBER} \(([+-]\d+\.\d+)\), main lobe +{NUMBER} samples at -6 dB, PSL "
                 rf"+{NUMBER} dB, ISL +{NUMBER} dB")
        return {"fixed": [
            (rf"^sidelobes {build} \w+ (line|pair) \d+x\d+ \(span \d+\) depth +{NUMBER}: design "
             rf"{point}; float model {point}; unstretched code {point}$", 12),
            (rf"^sidelobes {build}: 12 points measured on 12 lines, .* 0 failed, pass$", 1),
            (rf"^tb_top sidelobes {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "doppler":
        prefix = rf"^doppler {build}:"
        return {"fixed": [
            (rf"{prefix} beam width W {NUMBER} samples at depth {NUMBER}", 1),
            (rf"{prefix} aperture mean cosine {NUMBER} at depth {NUMBER}", 1),
            (rf"{prefix} sweep K [01] true ([+-]\d+\.\d+) v_a \(([+-]\d+\.\d+) samples a PRI\): "
             rf"estimate ([+-]\d+\.\d+) v_a, float model ([+-]\d+\.\d+) v_a, error "
             rf"([+-]\d+\.\d+) v_a, ([+-]\d+\.\d+) v_a against the aperture's share", 28),
            (rf"{prefix} sweep K [01]: worst error {NUMBER} v_a, {NUMBER} v_a against the "
             r"aperture's share, over (\d+) velocities inside the aliasing limit$", 2),
            (rf"{prefix} clutter K [123] still: R0 0 in every output cell, .*, rejection complete$",
             3),
            (rf"{prefix} clutter K [123] motion W/(\d+) a PRI \({NUMBER} samples\): rejection "
             rf"{NUMBER} dB, float model {NUMBER} dB", 12),
            (rf"{prefix} clutter K 1 motion W/17 .*section 4\.17 expects about -20 dB at W/17, "
             r"(below|above)$", 1),
            (rf"{prefix} clutter K [123]: (rejection reaches -20 dB at a motion of W/{NUMBER} a "
             r"PRI|rejection of -20 dB not crossed)", 3),
            (rf"{prefix} sweep lines against the float model \((\d+) lines\): R0 error worst "
             rf"{NUMBER} and R1 error worst {NUMBER} of the unfiltered RMS R0, arg R1 error worst "
             rf"{NUMBER} rad", 1),
            (rf"{prefix} clutter lines against the float model \((\d+) lines\): R0 error worst "
             rf"{NUMBER} and R1 error worst {NUMBER} of the unfiltered RMS R0$", 1),
            (rf"{prefix} (\d+) figures from (\d+) lines, .* 0 failed, pass$", 1),
            (rf"^tb_top doppler {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "latency_doppler":
        return {"fixed": [
            (rf"^tb_top latency_doppler {build}: (\d+) configurations, (\d+) Doppler lines, "
             rf"transmit forward (\d+) lines (\d+)\.\.(\d+) cycles, reverse (\d+) lines "
             rf"(\d+)\.\.(\d+) cycles$", 1),
            (rf"^tb_top latency_doppler {build}: (\d+) firings against the timing counts, "
             rf"(-?\d+)\.\.(-?\d+) cycles off, member spacing m T on (\d+) members, "
             rf"(-?\d+)\.\.(-?\d+) cycles off$", 1),
            (rf"^tb_top latency_doppler {build}: first record beat .*, (\d+) lines "
             rf"(-?\d+)\.\.(-?\d+) cycles, RF first beat after the first payload word (\d+) "
             rf"lines (-?\d+)\.\.(-?\d+) cycles, Doppler latency (-?\d+) \(specified 24\), "
             rf"(\d+) records behind a busy stream not timed$", 1),
            (rf"^tb_top latency_doppler {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "line_rate_doppler":
        return {"fixed": [
            (rf"^tb_top line_rate_doppler {build}: Doppler line M 8 N 4096 D 8 G 1 K 1, .*, T "
             rf"(\d+) cycles .*, (\d+) crossings at 32 kHz, (\d+) fired, (\d+) refused, (\d+) "
             rf"dropped, line in flight (\d+) cycles, best rate {NUMBER} kHz$", 1),
            (rf"^tb_top line_rate_doppler {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "accuracy_sta":
        return accuracy("accuracy STA", build, run,
                        [(rf"^accuracy STA {build}{per_line_error}, (\d+) firings, line at {NUMBER} "
                          rf"dBFS RMS, peak \d+ LSB at {NUMBER} dB of full scale, target < -66 "
                          r"dBFS, pass$", 1)])
    if run == "latency_sta":
        return {"fixed": [
            (rf"^tb_top latency_sta {build}: (\d+) configurations, (\d+) STA lines, transmit "
             rf"forward (\d+) lines (\d+)\.\.(\d+) cycles, reverse (\d+) lines (\d+)\.\.(\d+) "
             r"cycles$", 1),
            (rf"^tb_top latency_sta {build}: (\d+) STA firings against the reference model, "
             rf"(-?\d+)\.\.(-?\d+) cycles off, spacing .* on (\d+) firings, (-?\d+)\.\.(-?\d+) "
             r"cycles off$", 1),
            (rf"^tb_top latency_sta {build}: first record beat .*, STA (\d+) lines "
             rf"(-?\d+)\.\.(-?\d+) cycles, plain (\d+) lines (-?\d+)\.\.(-?\d+) cycles, (\d+) "
             r"records behind a busy stream not timed$", 1),
            (rf"^tb_top latency_sta {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "line_rate_sta":
        return {"fixed": [
            (rf"^tb_top line_rate_sta {build}: STA line mask 0x[0-9a-f]+ h \d N 4096, .*, firing "
             rf"spacing (\d+) cycles, (\d+) crossings at 32 kHz, (\d+) fired, (\d+) refused, "
             rf"0 dropped, line in flight (\d+) cycles, best rate {NUMBER} kHz$", 1),
            (rf"^tb_top line_rate_sta {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "sta_figures":
        prefix = rf"^sta {build}:"
        depth = rf"{prefix} depth +{NUMBER}"
        return {"fixed": [
            (rf"{depth} (STA|single zone|four zones): -6 dB width {NUMBER} samples, (peak "
             rf"sidelobe {NUMBER} dB at lateral {NUMBER}|no sidelobe within {NUMBER} samples, "
             rf"edge {NUMBER} dB), on-axis peak {NUMBER} dBFS over (\d+) offsets$", 21),
            (rf"{depth} STA motion {NUMBER} samples = W/{NUMBER} between the first and last "
             rf"firing: peak loss {NUMBER} dB$", 35),
            (rf"{depth} STA motion: peak loss (reaches [13] dB at a shift of W/{NUMBER} "
             rf"\(interpolated\)|of [13] dB not reached up to a shift of W/{NUMBER})$", 14),
            (rf"{prefix} sweep-speed bound for [13] dB of peak loss: (shift W/{NUMBER} \(depth "
             rf"\d+\) over .* = {NUMBER} us, v < W / \({NUMBER} \(F - 1\) T_F\), {NUMBER} m/s "
             r"for W = 100 um|not reached at any depth)$", 2),
            (rf"{prefix} (\d+) figures from (\d+) lines, mask 0x[0-9a-f]+, float model error worst "
             rf"{NUMBER} dBFS RMS over (\d+) lines, target < -66 dBFS, 0 failed, pass$", 1),
            (rf"^tb_top sta_figures {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "accuracy_compound":
        return accuracy("accuracy compound", build, run,
                        [(rf"^accuracy compound {build} geometry \d+ .*: +{NUMBER} dBFS RMS error "
                          rf"over pairs 0\.\.\d+, (\d+) looks h \d rotation (on|off), line at "
                          rf"{NUMBER} dBFS RMS, peak \d+ LSB at {NUMBER} dB of full scale, phase "
                          rf"words within {NUMBER} LSB of the float angles, target < -66 dBFS, "
                          r"pass$", 1)])
    if run == "compound":
        prefix = rf"^compound {build}:"
        loss = rf"(loss reaches [13] dB at|loss of [13] dB not reached up to)"
        return {"fixed": [
            (rf"{prefix} beam width W {NUMBER} samples at depth {NUMBER}", 1),
            (rf"{prefix} pulse {NUMBER} fs, quarter wavelength {NUMBER} samples of delay, T (\d+) "
             rf"cycles, aperture mean cosine {NUMBER}", 1),
            (rf"{prefix} M (2|4|8|16) still: energy {NUMBER} dB LSB\^2, float model "
             rf"([+-]\d+\.\d+) dB against it, phase words all 0$", 4),
            (rf"{prefix} M (2|4|8|16) rotation (on|off) motion {NUMBER} of a quarter wavelength a "
             rf"look \({NUMBER} samples, walk {NUMBER} samples\): gain ([+-]\d+\.\d+) dB against "
             rf"the ideal {NUMBER} dB, float model ([+-]\d+\.\d+) dB, peak loss {NUMBER} dB$",
             84),
            (rf"{prefix} M (2|4|8|16) rotation on: peak {loss} (an envelope walk of|a walk of) "
             rf"{NUMBER} samples", 8),
            (rf"{prefix} M (2|4|8|16) rotation on: energy {loss} (an envelope walk of|a walk of) "
             rf"{NUMBER} samples", 8),
            (rf"{prefix} phase estimate against the true displacement: worst {NUMBER} rad "
             rf"\({NUMBER} samples of delay\), {NUMBER} rad against the aperture's share, over "
             r"(\d+) looks", 1),
            (rf"{prefix} phase estimate up to {NUMBER} of a quarter wavelength a look: {NUMBER} of "
             rf"the true phase \(least squares over (\d+) looks\), worst {NUMBER} rad from that "
             r"share$", 1),
            (rf"{prefix} aliasing velocity c PRF / \(4 f0\) {NUMBER} m/s at T (\d+) cycles", 1),
            (rf"{prefix} M (2|4|8|16): envelope walk limit for 1 dB of peak(, {NUMBER} periods "
             rf"of f0, v < {NUMBER} ns .* = {NUMBER} m/s at T \d+ cycles, {NUMBER} of the "
             r"aliasing velocity| not reached within the sweep)$", 4),
            (rf"{prefix} M (2|4|8|16): envelope walk limit for 1 dB of energy(, {NUMBER} periods "
             rf"of f0, v < {NUMBER} ns .* = {NUMBER} m/s at T \d+ cycles, {NUMBER} of the "
             r"aliasing velocity| not reached within the sweep)$", 4),
            (rf"{prefix} noise: one look SNR {NUMBER} dB over (\d+) plain IQ lines", 1),
            (rf"{prefix} noise M (2|4|8|16): SNR gain {NUMBER} dB against 10 log10 M = {NUMBER} "
             rf"dB, ([+-]\d+\.\d+) dB", 4),
            (rf"{prefix} M (4|16) lateral shift {NUMBER} samples = W/{NUMBER} over the line: loss "
             rf"{NUMBER} dB, float model {NUMBER} dB$", 14),
            (rf"{prefix} M (4|16) lateral: {loss} a shift of W/{NUMBER}", 4),
            (rf"{prefix} (\d+) figures from (\d+) lines, float model error worst {NUMBER} dBFS RMS "
             r"over (\d+) lines, target < -66 dBFS, 0 failed, pass$", 1),
            (rf"^tb_top compound {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "latency_compound":
        return {"fixed": [
            (rf"^tb_top latency_compound {build}: (\d+) configurations, (\d+) compound lines, "
             rf"transmit forward (\d+) lines (\d+)\.\.(\d+) cycles, reverse (\d+) lines "
             rf"(\d+)\.\.(\d+) cycles$", 1),
            (rf"^tb_top latency_compound {build}: (\d+) firings against the timing counts, "
             rf"(-?\d+)\.\.(-?\d+) cycles off, look spacing m T on (\d+) looks, "
             rf"(-?\d+)\.\.(-?\d+) cycles off$", 1),
            (rf"^tb_top latency_compound {build}: first record beat after P \+ 64, (\d+) lines "
             rf"(-?\d+)\.\.(-?\d+) cycles, RF first beat after the first payload word (\d+) "
             rf"lines (-?\d+)\.\.(-?\d+) cycles, (\d+) records behind a busy stream not timed$",
             1),
            (rf"^tb_top latency_compound {build}: line done at P \+ 83 \+ C \+ ceil\(\(M - 1\) / "
             rf"2\), (\d+) probes, model (-?\d+)\.\.(-?\d+) cycles off the counts", 1),
            (rf"^tb_top latency_compound {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "line_rate_compound":
        return {"fixed": [
            (rf"^tb_top line_rate_compound {build}: compound line M (4|16) N 4096 D 4, .*, T "
             rf"(\d+) cycles .*, (\d+) crossings at 32 kHz, (\d+) fired, (\d+) refused, (\d+) "
             rf"dropped, line in flight (\d+) cycles, best rate {NUMBER} kHz$", 2),
            (rf"^tb_top line_rate_compound {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "bmode_logarithm":
        prefix = r"^bmode logarithm:"
        return {"fixed": [
            (rf"{prefix} table T\[0\.\.32\] = round\(1024 log2\(1 \+ i / 32\)\), T\[1\] (\d+), "
             r"T\[16\] (\d+), T\[31\] (\d+), T\[32\] (\d+)$", 1),
            (rf"{prefix} every p from 1 to 2\^35 in (\d+) runs of equal lambda, both ends of each, "
             r"(\d+) values near a half unit rounded exactly$", 1),
            (rf"{prefix} lambda (\d+) \.\. (\d+), specified 0 \.\. 35840, held$", 1),
            (rf"{prefix} largest \|lambda - 1024 log2 p\| {NUMBER} units \(([+-]\d+\.\d+) at p = "
             r"(\d+)\), specified 1\.11, held$", 1),
            (rf"{prefix} largest \|lambda - round\(1024 log2 p\)\| (\d+) units \(([+-]\d+) at p = "
             r"(\d+)\), specified 1, held$", 1),
            (rf"{prefix} 0 failed, pass$", 1),
        ]}
    if run == "bmode":
        prefix = rf"^bmode {build}:"
        return {"fixed": [
            (rf"{prefix} (\d+) B-mode lines over (\d+) IQ lines of the same input, (\d+) bytes of "
             r"pairs, (\d+) of them between the clamps by the float mapping$", 1),
            (rf"{prefix} integer rule of section 4\.20 on the pairs of the IQ lines: every byte "
             r"equal$", 1),
            (rf"{prefix} byte against the float mapping on the block's own pairs: largest error "
             rf"{NUMBER} LSB \(.*\), target <= 1 LSB, pass$", 1),
            (rf"{prefix} byte against the float mapping, (D [248]|compound): largest error {NUMBER} "
             r"LSB$", 4),
            (rf"{prefix} byte against the specified bound 0\.5 \+ 1\.61 A / 2\^16: worst margin "
             r"([+-]\d+\.\d+) LSB \(A \d+, pair \d+\), held$", 1),
            (rf"{prefix} tone {NUMBER} fs amplitude {NUMBER} LSB .*: (\d+) bytes between the "
             rf"clamps, error against the float delay-and-sum chain largest {NUMBER} LSB, RMS "
             rf"{NUMBER} LSB$", 5),
            (rf"{prefix} float delay-and-sum chain over (\d+) tone lines: (\d+) bytes between the "
             rf"clamps, largest error {NUMBER} LSB, RMS {NUMBER} LSB$", 1),
            (rf"{prefix} record (compound M 4 )?N 4096 D [248]: B-mode (\d+) bytes, (\d+) beats "
             r"\((\d+) payload\) against IQ (\d+) words, (\d+) beats \((\d+) payload\), "
             rf"{NUMBER} times fewer payload beats$", 4),
            (rf"{prefix} (\d+) figures from (\d+) lines, 0 failed, pass$", 1),
            (rf"^tb_top bmode {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "latency_bmode":
        prefix = rf"^tb_top latency_bmode {build}:"
        return {"fixed": [
            (rf"{prefix} (\d+) configurations, (\d+) committed with the scan stopped and (\d+) armed "
             r"and applied at a frame end, (\d+) lines \((\d+) B-mode\), transmit forward (\d+) "
             r"lines (\d+)\.\.(\d+) cycles, reverse (\d+) lines (\d+)\.\.(\d+) cycles$", 1),
            (rf"{prefix} lines by kind: B-mode (\d+), B-mode compound (\d+), B-mode STA (\d+), RF "
             r"(\d+), IQ (\d+), Doppler (\d+), compound (\d+)$", 1),
            (rf"{prefix} (\d+) firings against the timing counts, (-?\d+)\.\.(-?\d+) cycles off$", 1),
            (rf"{prefix} first record beat after the first payload word at the line packer by the "
             r"counts \(detector latency 16\), B-mode (\d+) lines (-?\d+)\.\.(-?\d+) cycles, other "
             r"lines (\d+) lines (-?\d+)\.\.(-?\d+) cycles, (\d+) records behind a busy stream not "
             r"timed$", 1),
            (rf"{prefix} line done at L \+ 22 .*, (\d+) probes \((\d+) B-mode\), model "
             r"(-?\d+)\.\.(-?\d+) cycles off the counts, crossings refused in its cycle and fired "
             r"in the next$", 1),
            (rf"^tb_top latency_bmode {build}: (\d+) passed, 0 failed$", 1),
        ]}
    if run == "line_rate_bmode":
        prefix = rf"^tb_top line_rate_bmode {build}:"
        return {"fixed": [
            (rf"{prefix} (B-mode|IQ) line N 4096 D 2, record of (\d+) beats, .*, (\d+) crossings at "
             r"32\.0 kHz, (\d+) fired, (\d+) refused, (\d+) dropped, line in flight (\d+) cycles, "
             rf"best rate {NUMBER} kHz$", 2),
            (rf"{prefix} (B-mode|IQ) line N 4096 D 2, record of (\d+) beats, .*, (\d+) crossings at "
             rf"{NUMBER} kHz, (\d+) fired, (\d+) refused, (\d+) dropped, line in flight (\d+) "
             rf"cycles, best rate {NUMBER} kHz$", 4),
            (rf"^tb_top line_rate_bmode {build}: (\d+) passed, 0 failed$", 1),
        ]}
    raise ValueError(f"unknown run {run}")


def parsed(match):
    for group in match.groups():
        if group is None or not re.fullmatch(NUMBER, group):
            continue
        if not math.isfinite(float(group)):
            return False
    return True


def check(run, build, path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            rows = handle.read().splitlines()
    except OSError as error:
        print(f"figures {run} {build}: cannot read {path}: {error}, FAIL")
        return 1
    spec = figures(run, build)
    problems = []
    expected = {"geometries": None}
    if "count_from" in spec:
        matches = [re.search(spec["count_from"], row) for row in rows]
        matches = [match for match in matches if match]
        if len(matches) != 1 or not parsed(matches[0]):
            problems.append(f"{len(matches)} worst lines, expected 1")
        else:
            geometries, variants = int(matches[0].group(2)), int(matches[0].group(3))
            expected["geometries"] = geometries
            for pattern, _ in spec["per_line"]:
                count = sum(1 for row in rows if re.search(pattern, row))
                if count != geometries * variants:
                    problems.append(f"{count} line figures, expected {geometries * variants}")
    total = 0
    for pattern, wanted in spec["fixed"]:
        if isinstance(wanted, str):
            factor = int(wanted.split()[0]) if " " in wanted else 1
            wanted = factor * expected["geometries"] if expected["geometries"] else None
            if wanted is None:
                problems.append(f"no geometry count for /{pattern}/")
                continue
        found = [re.search(pattern, row) for row in rows]
        found = [match for match in found if match]
        if len(found) != wanted:
            problems.append(f"{len(found)} lines match /{pattern}/, expected {wanted}")
        bad = [match.group(0) for match in found if not parsed(match)]
        problems += [f"unparsed figure: {row}" for row in bad]
        total += len(found)
    for problem in problems:
        print(f"figures {run} {build}: {problem}")
    verdict = "FAIL" if problems else "pass"
    print(f"figures {run} {build}: {total} figure lines parsed, {len(problems)} missing or "
          f"unparsed, {verdict}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run")
    parser.add_argument("build")
    parser.add_argument("log")
    args = parser.parse_args()
    try:
        return check(args.run, args.build, args.log)
    except ValueError as error:
        print(f"figures: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
