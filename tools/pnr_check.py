#!/usr/bin/env python3
# =============================================================================
# pnr_check.py : layout and equivalence report check of the unit runs
# =============================================================================
"""Usage: pnr_check.py layout|equiv PNR_DIR BUILD/UNIT..."""

import glob
import os
import re
import sys

CORNERS = ("slow", "fast")
SIGNOFF_KEYS = (
    [f"{kind}_{figure} {corner}" for corner in CORNERS
     for kind in ("setup", "hold") for figure in ("slack", "tns")]
    + ["signal_nets", "unrouted_nets", "cells", "macros", "cell_area", "die_area"])
SIGNOFF_LINE = re.compile(
    r"^(?:((?:setup|hold)_(?:slack|tns)) (\w+)|(signal_nets|unrouted_nets|cells|macros"
    r"|cell_area|die_area)) (-?\d+(?:\.\d+)?)$")
STAT_TOTAL = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells$", re.M)
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
VERDICT = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")


class RunError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise RunError(f"missing {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def one(pattern):
    paths = glob.glob(pattern)
    if len(paths) != 1:
        raise RunError(f"expected one file for {pattern}, found {len(paths)}")
    return paths[0]


# =============================================================================
# Sections
# =============================================================================

def synthesis(run_dir):
    match = STAT_TOTAL.search(read(os.path.join(run_dir, "synth", "stat.txt")))
    if not match:
        raise RunError("synthesis statistics have no cell total")
    return {"synth_cells": int(match.group(1)), "synth_area": float(match.group(2))}


def signoff(flow_dir, unit):
    path = one(os.path.join(flow_dir, "reports", "*", unit, "*", "signoff.rpt"))
    figures = {"variant": os.path.basename(os.path.dirname(path))}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise RunError(f"{path}:{number}: unparsed line '{line}'")
        key = f"{match.group(1)} {match.group(2)}" if match.group(1) else match.group(3)
        if key in figures:
            raise RunError(f"{path}:{number}: '{key}' given twice")
        figures[key] = float(match.group(4))
    missing = [key for key in SIGNOFF_KEYS if key not in figures]
    if missing:
        raise RunError(f"{path}: missing {', '.join(missing)}")
    return figures


def routing(flow_dir, unit):
    log = read(one(os.path.join(flow_dir, "logs", "*", unit, "*", "5_2_route.log")))
    counts = ROUTE_VIOLATIONS.findall(log)
    if not counts:
        raise RunError("route log has no violation count")
    report = read(one(os.path.join(flow_dir, "reports", "*", unit, "*", "5_route_drc.rpt")))
    listed = len(re.findall(r"^\s*violation type:", report, re.M))
    if report.strip() and not listed:
        raise RunError("route DRC report holds lines that are not violations")
    return max(int(counts[-1]), listed)


def stream(flow_dir, unit):
    path = one(os.path.join(flow_dir, "results", "*", unit, "*", "6_final.gds"))
    log = read(one(os.path.join(flow_dir, "logs", "*", unit, "*", "6_1_merge.log")))
    errors = [line for line in log.splitlines() if line.startswith("[ERROR]")]
    if errors:
        raise RunError(f"GDS merge: {errors[0]}")

    # The merged file must hold the unit as its only top cell
    try:
        import klayout.db
    except ImportError as error:
        raise RunError(f"GDS not readable: {error}") from error
    layout = klayout.db.Layout()
    layout.read(path)
    tops = [cell.name for cell in layout.top_cells()]
    if tops != [unit]:
        raise RunError(f"GDS top cells {tops}, expected {unit}")
    return os.path.getsize(path) / 1e6


def check_layout(run_dir, unit):
    figures = synthesis(run_dir)
    flow_dir = os.path.join(run_dir, "flow")
    figures.update(signoff(flow_dir, unit))
    figures["drc"] = routing(flow_dir, unit)
    figures["gds_mb"] = stream(flow_dir, unit)

    faults = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_slack {corner}"] < 0:
                faults.append(f"{kind} slack {figures[f'{kind}_slack {corner}']:.3f} ns at {corner}")
    if figures["unrouted_nets"] > 0:
        faults.append(f"{int(figures['unrouted_nets'])} unrouted nets")
    if figures["drc"] > 0:
        faults.append(f"{figures['drc']} DRC violations")
    return figures, faults


def check_equiv(run_dir):
    equiv_dir = os.path.join(run_dir, "equiv")
    code = read(os.path.join(equiv_dir, "exit_code")).strip()
    if not code.isdigit():
        raise RunError(f"unparsed exit code '{code}'")
    verdicts = VERDICT.findall(read(os.path.join(equiv_dir, "run.log")))
    if not verdicts:
        raise RunError("equivalence log has no verdict")
    verdict, verdict_code = verdicts[-1]
    if verdict_code != code:
        raise RunError(f"verdict exit {verdict_code} differs from exit {code}")
    faults = [] if code == "0" else [f"{verdict} (exit {code})"]
    return {"verdict": verdict, "exit": int(code)}, faults


# =============================================================================
# Table
# =============================================================================

LAYOUT_HEAD = ("run", "size", "cells", "area um2", "setup slow", "setup fast",
               "hold slow", "hold fast", "drc", "unrouted", "gds MB", "result")


def layout_row(run, figures, faults):
    return (run, figures["variant"], str(figures["synth_cells"]), f"{figures['synth_area']:.0f}",
            *(f"{figures[f'{kind}_slack {corner}']:.3f}"
              for kind in ("setup", "hold") for corner in CORNERS),
            str(figures["drc"]), str(int(figures["unrouted_nets"])),
            f"{figures['gds_mb']:.1f}", "pass" if not faults else "FAIL")


def main(argv):
    if len(argv) < 3 or argv[0] not in ("layout", "equiv"):
        sys.exit(__doc__)
    kind, pnr_dir, runs = argv[0], argv[1], argv[2:]

    rows = []
    failures = 0
    for run in runs:
        run_dir = os.path.join(pnr_dir, run)
        unit = run.split("/")[-1]
        try:
            if kind == "layout":
                figures, faults = check_layout(run_dir, unit)
                rows.append(layout_row(run, figures, faults))
            else:
                figures, faults = check_equiv(run_dir)
                rows.append((run, figures["verdict"], str(figures["exit"]),
                             "pass" if not faults else "FAIL"))
        except RunError as error:
            faults = [str(error)]
            rows.append((run, "-", "FAIL"))
        for fault in faults:
            print(f"{kind} {run}: {fault}")
        failures += bool(faults)

    head = LAYOUT_HEAD if kind == "layout" else ("run", "verdict", "exit", "result")
    table = [head] + rows
    with open(os.path.join(pnr_dir, f"{kind}.tsv"), "w", encoding="utf-8") as handle:
        for row in table:
            handle.write("\t".join(row) + "\n")
    for row in table:
        print("  ".join(row))
    print(f"{kind}: {len(runs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
