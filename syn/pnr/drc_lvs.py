#!/usr/bin/env python3
# =============================================================================
# drc_lvs.py : kit DRC and LVS of one routed unit
# =============================================================================
"""Usage: drc_lvs.py [--summary] UNIT RUN_DIR"""

import collections
import glob
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

SETTINGS_DIR = os.path.dirname(os.path.abspath(__file__))
WAIVERS = os.path.join(SETTINGS_DIR, "drc.waive")
DRC_JOBS = os.environ.get("DRC_JOBS", "1")
DRC_EXTRA = os.environ.get("DRC_EXTRA", "1") != "0"
LVS_MATCH = "Congratulations! Netlists match."


def one(pattern):
    paths = glob.glob(pattern)
    if len(paths) != 1:
        sys.exit(f"expected one file for {pattern}, found {len(paths)}")
    return paths[0]


def run(command, log_path):
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    return code, time.monotonic() - start


# =============================================================================
# Waivers
# =============================================================================

# A rule a line, optionally with the one cell where it is waived, and the
# reason in the comment block above it
def waivers():
    rules = {}
    reason = []
    with open(WAIVERS, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                reason = []
            elif words[0].startswith("#"):
                reason.append(line.strip().lstrip("# "))
            elif not reason or len(words) > 2:
                sys.exit(f"{WAIVERS}:{number}: waiver without a reason or with extra words")
            else:
                rules[(words[0], words[1] if len(words) == 2 else None)] = " ".join(reason)
    return rules


def waived(rule, cell, rules):
    return (rule, None) in rules or (rule, cell) in rules


# =============================================================================
# Results
# =============================================================================

def drc_counts(run_dir):
    reports = glob.glob(os.path.join(run_dir, "*.lyrdb"))
    if not reports:
        return None
    counts = collections.Counter()
    for report in reports:
        try:
            items = ET.parse(report).getroot().find("items")
        except ET.ParseError:
            return None
        for item in items if items is not None else []:
            rule = item.find("category").text.strip("'")
            cell = item.find("cell").text.split(":")[0]
            counts[(rule, cell)] += 1
    return counts


def lvs_result(run_dir):
    logs = glob.glob(os.path.join(run_dir, "*.log"))
    text = "".join(open(path, encoding="utf-8", errors="replace").read() for path in logs)
    if LVS_MATCH in text:
        return "match"
    if "Netlists don't match" in text:
        return "mismatch"
    return "no result"


# Circuits of the layout that did not match their netlist, so a mismatch
# names where it lies
def lvs_circuits(run_dir):
    import klayout.db
    reports = glob.glob(os.path.join(run_dir, "*.lvsdb"))
    if not reports:
        return []
    lvs = klayout.db.LayoutVsSchematic()
    lvs.read(reports[0])
    circuits = []
    for pair in lvs.xref().each_circuit_pair():
        status = pair.status()
        if status != klayout.db.NetlistCrossReference.Match:
            circuit = pair.first() or pair.second()
            circuits.append((circuit.name, str(status)))
    return circuits


# =============================================================================
# Runs
# =============================================================================

def main(argv):
    summary_only = argv[:1] == ["--summary"]
    argv = argv[1:] if summary_only else argv
    if len(argv) != 2:
        sys.exit(__doc__)
    unit, run_dir = argv[0], os.path.abspath(argv[1])
    decks = os.path.join(os.environ["PDK_ROOT"], "ihp-sg13g2", "libs.tech", "klayout", "tech")
    gds = one(os.path.join(run_dir, "flow", "results", "*", unit, "*", "6_final.gds"))
    cdl = one(os.path.join(run_dir, "flow", "results", "*", unit, "*", "6_lvs.cdl"))
    out = os.path.join(run_dir, "check")
    if summary_only:
        return summarize(unit, out)
    subprocess.check_call(["rm", "-rf", out])
    os.makedirs(out)

    drc = [sys.executable, os.path.join(decks, "drc", "run_drc.py"), f"--path={gds}",
           f"--topcell={unit}", f"--run_dir={out}/drc", f"--mp={DRC_JOBS}"]
    if not DRC_EXTRA:
        drc.append("--disable_extra_rules")
    _, seconds = run(drc, os.path.join(out, "drc.log"))
    with open(os.path.join(out, "drc_seconds"), "w", encoding="utf-8") as handle:
        handle.write(f"{seconds:.0f}\n")

    lvs = [sys.executable, os.path.join(decks, "lvs", "run_lvs.py"), f"--layout={gds}",
           f"--netlist={cdl}", f"--topcell={unit}", f"--run_dir={out}/lvs", "--run_mode=deep"]
    _, seconds = run(lvs, os.path.join(out, "lvs.log"))
    with open(os.path.join(out, "lvs_seconds"), "w", encoding="utf-8") as handle:
        handle.write(f"{seconds:.0f}\n")
    return summarize(unit, out)


# =============================================================================
# Summary
# =============================================================================

def summarize(unit, out):
    seconds = {}
    for check in ("drc", "lvs"):
        path = os.path.join(out, f"{check}_seconds")
        seconds[check] = open(path, encoding="utf-8").read().strip() if os.path.isfile(path) else "-"
    counts = drc_counts(os.path.join(out, "drc"))
    lvs = lvs_result(os.path.join(out, "lvs"))
    rules = waivers()

    faults = []
    if counts is None:
        faults.append("DRC wrote no readable report")
        counts = {}
    extra = bool(glob.glob(os.path.join(out, "drc", "*_sg13g2_maximal.log")))
    lines = [f"unit {unit}", f"drc_extra_rules {int(extra)}", f"drc_seconds {seconds['drc']}",
             f"lvs_seconds {seconds['lvs']}", f"lvs {lvs}"]
    for rule, cell in sorted(counts):
        state = "waived" if waived(rule, cell, rules) else "violated"
        lines.append(f"rule {rule} {cell} {counts[(rule, cell)]} {state}")
        if state == "violated":
            faults.append(f"rule {rule} in {cell}: {counts[(rule, cell)]}")
    if lvs != "match":
        faults.append(f"LVS {lvs}")
        for name, status in lvs_circuits(os.path.join(out, "lvs")):
            lines.append(f"lvs_circuit {name} {status}")

    with open(os.path.join(out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    for fault in faults:
        print(f"drc-lvs {unit}: {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
