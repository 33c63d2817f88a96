#!/usr/bin/env python3
# =============================================================================
# compare_release.py : top-level outputs of two releases, beat by beat
# =============================================================================

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# =============================================================================
# Testbench additions
# =============================================================================

CAPTURE = """\
module alb_capture
  import alb_pkg::*;
  import alb_reg_pkg::*;
#(
    parameter int NUM_RINGS = 8,
    parameter int SPC       = 4
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input longint                                       cycle_i,
    input logic   [            APB_ADDR_W-1:0]          paddr_i,
    input logic                                         psel_i,
    input logic                                         penable_i,
    input logic                                         pwrite_i,
    input logic   [            APB_DATA_W-1:0]          pwdata_i,
    input logic                                         pready_i,
    input logic   [            APB_DATA_W-1:0]          prdata_i,
    input logic                                         pslverr_i,
    input logic   [NUM_RINGS-1:0][SPC-1:0][PULSE_W-1:0] tx_pulse_i,
    input logic   [                AXIS_W-1:0]          tdata_i,
    input logic                                         tvalid_i,
    input logic                                         tready_i,
    input logic                                         tlast_i,
    input logic                                         irq_i
);

  int   file;
  logic irq_last;

  initial begin
    file = $fopen("capture.txt", "w");
    if (file == 0) $fatal(1, "capture: cannot open capture.txt");
    irq_last = 1'bx;
  end

  always @(negedge clk_i) begin
    if (tvalid_i === 1'b1 && tready_i === 1'b1)
      $fdisplay(file, "%0d S %h %b %b", cycle_i, tdata_i, tlast_i, rst_ni);
    if (tx_pulse_i !== '0) $fdisplay(file, "%0d P %h %b", cycle_i, tx_pulse_i, rst_ni);
    if (irq_i !== irq_last) $fdisplay(file, "%0d I %b", cycle_i, irq_i);
    irq_last = irq_i;
  end

  always @(posedge clk_i) begin
    if (psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1) begin
      if (pwrite_i) $fdisplay(file, "%0d W %h %h %b", cycle_i, paddr_i, pwdata_i, pslverr_i);
      else $fdisplay(file, "%0d R %h %h %b", cycle_i, paddr_i, prdata_i, pslverr_i);
    end
  end

  final $fclose(file);

endmodule

bind tb_top alb_capture #(
    .NUM_RINGS(NUM_RINGS),
    .SPC      (SPC)
) u_capture (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .cycle_i   (cycle),
    .paddr_i   (paddr),
    .psel_i    (psel),
    .penable_i (penable),
    .pwrite_i  (pwrite),
    .pwdata_i  (pwdata),
    .pready_i  (pready),
    .prdata_i  (prdata),
    .pslverr_i (pslverr),
    .tx_pulse_i(tx_pulse),
    .tdata_i   (tdata),
    .tvalid_i  (tvalid),
    .tready_i  (tready),
    .tlast_i   (tlast),
    .irq_i     (irq)
);
"""

# Names of the current packages that an older release lacks (the STA names
# before 1.4, the compound names before 1.5, the B-mode names before 1.6).
# Each one the release's package does not declare is given to the testbench
# copy from a package of its own, so the release's own packages are left as
# they were. The struct fields added with them are not listed, because the
# testbench reads no package struct.
COMPAT_NAMES = {
    "alb_reg_pkg": [
        "logic [15:0] REG_LINE_STA        = 16'h0138",
        "logic [15:0] REG_COMPOUND        = 16'h013C",
        "int          STA_BIT             = 12",
        "int          STA_MASK            = 0",
        "int          STA_SHIFT           = 8",
        "int          CAUSE_STA           = 9",
        "int          CAUSE_COMPOUND      = 10",
        "int          COMPOUND_BIT        = 16",
        "int          COMPOUND_W0         = 0",
        "int          COMPOUND_W1         = 16",
        "int          COMPOUND_SHIFT      = 28",
        "int          COMPOUND_ROTATE_OFF = 31",
        "logic [15:0] REG_BMODE           = 16'h0160",
        "logic [15:0] TBL_GAIN            = 16'h0600",
        "int          CAUSE_BMODE         = 11",
        "int          BMODE_BIT           = 20",
        "int          BMODE_SLOPE         = 0",
        "int          BMODE_FLOOR         = 16",
    ],
    "alb_pkg": [
        "int          STA_SHIFT_W         = 2",
        "int          COMPOUND_CELLS      = 1024",
        "int          CCELL_W             = 10",
        "int          CCELL_COUNT_W       = 11",
        "int          COMPOUND_SHIFT_W    = 3",
        "int          COMPOUND_SHIFT_MAX  = 5",
        "int          ESTIMATE_W          = 47",
        "int          ANGLE_W             = 16",
        "int          PHASOR_W            = 18",
        "int          PHASOR_FRAC         = 16",
        "int          ROT_FRAC            = 2",
        "int          COMPOUND_SUM_W      = 25",
        "int          COMPOUND_LATENCY    = 64",
        "int          BMODE_SLOPE_W       = 12",
        "int          BMODE_FLOOR_W       = 16",
        "int          GAIN_W              = 16",
        "int          GAIN_POINTS         = 33",
        "int          GAIN_SEG_SHIFT      = 7",
        "int          POWER_W             = 36",
        "int          LOG_W               = 16",
        "int          LOG_SEGMENTS        = 32",
        "int          LOG_FRAC_W          = 10",
        "int          BYTE_W              = 8",
        "int          BMODE_BYTES         = 4",
        "int          BMODE_LATENCY       = 16",
    ],
}

KINDS = {"S": "stream beat", "P": "pulser word", "R": "APB read", "W": "APB write", "I": "irq edge"}
BUILD_ADDRESS = "0004"
VERSION_MASK = 0x00FF0000
LISTED = 8

# =============================================================================
# Trees
# =============================================================================


def git(*args):
    return subprocess.run(["git", "-C", str(ROOT), *args], check=True, capture_output=True).stdout


def extract(revision, paths, target):
    archive = git("archive", revision, *paths)
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)


def make_tree(target, rtl_revision):
    subprocess.run(["rm", "-rf", str(target)], check=True)
    target.mkdir(parents=True)
    extract("HEAD", [], target)
    if rtl_revision != "HEAD":
        subprocess.run(["rm", "-rf", str(target / "rtl")], check=True)
        extract(rtl_revision, ["rtl"], target)

        # Older register files held PWDATA and PSTRB stable through reads too,
        # which the bus master of this testbench no longer does, so that check
        # is limited to writes as in this revision. No logic changes.
        regfile = target / "rtl" / "regfile" / "alb_regfile.sv"
        text = regfile.read_text()
        held = "(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))"
        if held in text:
            regfile.write_text(text.replace(
                held, "(pwrite_i) && (!pwrite_i || $stable(pwdata_i) && $stable(pstrb_i)))"))

    testbench = target / "dv" / "tb"
    (testbench / "alb_capture.sv").write_text(CAPTURE)
    files = (testbench / "files.f").read_text() + "${ALB_ROOT}/dv/tb/alb_capture.sv\n"

    missing = {}
    for package, values in COMPAT_NAMES.items():
        text = (target / "rtl" / "pkg" / f"{package}.sv").read_text()
        for value in values:
            name = value.split("=")[0].split()[-1]
            if not re.search(rf"\b{name}\s*=", text):
                missing[name] = value
    if missing:
        body = "".join(f"  localparam {value};\n" for value in missing.values())
        (testbench / "alb_compat_pkg.sv").write_text(f"package alb_compat_pkg;\n{body}endpackage\n")
        files = files.replace("${ALB_ROOT}/dv/tb/alb_tb_pkg.sv",
                              "${ALB_ROOT}/dv/tb/alb_compat_pkg.sv\n${ALB_ROOT}/dv/tb/alb_tb_pkg.sv")

        # A wildcard import is not passed on to the importers of a package, so
        # every testbench module that imports the testbench package also
        # imports the names itself.
        qualified = re.compile(rf"\balb_(?:reg_)?pkg::({'|'.join(missing)})\b")
        for source in sorted([*testbench.glob("*.sv"), *testbench.glob("*.svh")]):
            text = qualified.sub(r"alb_compat_pkg::\1", source.read_text())
            package = "alb_pkg" if source.name == "alb_tb_pkg.sv" else "alb_tb_pkg"
            anchor = f"  import {package}::*;\n"
            source.write_text(text.replace(anchor, anchor + "  import alb_compat_pkg::*;\n", 1))
    (testbench / "files.f").write_text(files)


# Only the top-level design is checked for, because the unit lists of this
# revision name modules that an older RTL lacks
def run_tests(tree, out, tests, builds, seeds, jobs):
    command = ["make", "-C", str(tree), "--no-print-directory", f"BUILD_DIR={out}", "SIMS=sim",
               f"BUILDS={builds}", f"TESTS={' '.join('top/' + t for t in tests)}", f"SEEDS={seeds}",
               f"JOBS={jobs}", "DUT_MODULES=$(DUT_tb_top)", "test"]
    out.parent.mkdir(parents=True, exist_ok=True)
    log = open(out.parent / f"{out.name}.log", "w")
    return subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)

# =============================================================================
# Comparison
# =============================================================================


def load(path):
    streams = {kind: [] for kind in KINDS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) < 3 or fields[1] not in KINDS:
            raise SystemExit(f"{path}:{number}: unparsed line: {line!r}")
        streams[fields[1]].append(fields)
    return streams


# Only the version field of the BUILD register may differ, and each stream
# beat of the newer RTL must come exactly offset cycles after the older one
def same(kind, old, new, offset):
    if kind == "S":
        return old[2:] == new[2:] and int(new[0]) == int(old[0]) + offset
    if old == new:
        return True
    if kind != "R" or old[2] != BUILD_ADDRESS or old[:3] != new[:3] or old[4:] != new[4:]:
        return False
    return (int(old[3], 16) & ~VERSION_MASK) == (int(new[3], 16) & ~VERSION_MASK)


def describe(kind, old, new, offset):
    if old is None or new is None:
        return "missing"
    if kind == "S" and old[2:] != new[2:]:
        return "data"
    if kind == "S":
        return f"at {int(new[0]) - int(old[0]):+d}, expected {offset:+d}"
    if old[0] == new[0]:
        return "value"
    return "cycle" if old[1:] == new[1:] else "cycle and value"


def differences(old, new, offset):
    report = []
    for kind, name in KINDS.items():
        first, second = old[kind], new[kind]
        listed = 0
        for i in range(max(len(first), len(second))):
            before = first[i] if i < len(first) else None
            after = second[i] if i < len(second) else None
            if before is not None and after is not None and same(kind, before, after, offset):
                continue
            reason = describe(kind, before, after, offset)
            if listed < LISTED:
                text = [" ".join(entry) if entry else "none" for entry in (before, after)]
                report.append(f"  {name} {i} ({reason}): old [{text[0]}] new [{text[1]}]")
            listed += 1
        if listed > LISTED:
            report.append(f"  {name}: {listed - LISTED} more")
    return report


def records(beats):
    found = [[]]
    for beat in beats:
        found[-1].append(beat)
        if beat[3] == "1":
            found.append([])
    return [record for record in found if record]


# A record whose header timestamp moved belongs to a line fired in another
# cycle, because the testbench waits for line done before it goes on, and its
# samples then come from other pin values. The timestamp restarts at a reset,
# so a record after the first moved APB write is only counted as well. Every
# other record must carry the same data.
def classify(old, new):
    kept, moved, later, changed = 0, [], [], []
    writes = [first for first, second in zip(old["W"], new["W"]) if first != second]
    writes_moved = int(writes[0][0]) if writes else None
    pairs = list(zip(records(old["S"]), records(new["S"])))
    for number, (first, second) in enumerate(pairs):
        if len(first) > 1 and len(second) > 1 and first[1][2][:8] != second[1][2][:8]:
            moved.append(number)
        elif [beat[2:] for beat in first] == [beat[2:] for beat in second]:
            kept += 1
        elif writes_moved is not None and int(first[0][0]) > writes_moved:
            later.append(number)
        else:
            changed.append(number)
    text = f"  records: {kept} kept"
    if moved:
        pair = pairs[moved[0]]
        text += (f", {len(moved)} fired in another cycle from record {moved[0]}"
                 f" (timestamp 0x{pair[0][1][2][:8]}, 0x{pair[1][1][2][:8]})")
    if later:
        text += (f", {len(later)} with the same timestamp after the writes moved in cycle"
                 f" {writes_moved} (records {later[:8]})")
    if changed:
        text += f", {len(changed)} changed (records {changed[:8]})"
    counts = [len(records(old["S"])), len(records(new["S"]))]
    if counts[0] != counts[1]:
        text += f", {counts[0]} and {counts[1]} records"
    return text, len(changed)


def compare(old_root, new_root, offset):
    old_runs = {path.relative_to(old_root).parent for path in old_root.rglob("*/top/*/run.log")}
    new_runs = {path.relative_to(new_root).parent for path in new_root.rglob("*/top/*/run.log")}
    passed = 0
    failed = 0
    changed = 0
    for run in sorted(old_runs ^ new_runs):
        print(f"MISSING {run}")
        failed += 1
    for run in sorted(old_runs & new_runs):
        captures = [root / run / "capture.txt" for root in (old_root, new_root)]
        if not all(path.exists() for path in captures):
            print(f"NO CAPTURE {run}")
            failed += 1
            continue
        results = [root / run.parent / f"{run.name}.result" for root in (old_root, new_root)]
        if not all(path.exists() for path in results):
            print(f"NO RESULT {run}")
            failed += 1
            continue
        results = [path.read_text().split()[0] for path in results]
        old, new = load(captures[0]), load(captures[1])
        report = differences(old, new, offset)
        summary, data_changes = classify(old, new)
        counts = " ".join(f"{kind}={len(new[kind])}" for kind in KINDS)
        verdict = "DATA" if data_changes else "DIFF" if report else "SAME"
        print(f"{verdict} {run} {counts} tests {'/'.join(results)}")
        if report:
            print(summary)
        for line in report:
            print(line)
        failed += bool(report)
        passed += not report
        changed += bool(data_changes)
    print(f"{passed} passed, {failed} failed, {changed} with stream data changed")
    return failed == 0 and passed > 0

# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--old", required=True, help="revision of the older RTL")
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--tests", nargs="+",
                        help="top-level tests, by default every short test of the older release")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--seeds", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--compare-only", action="store_true")
    parser.add_argument("--stream-offset", type=int, default=0,
                        help="cycles by which every stream beat of the newer RTL is later")
    args = parser.parse_args()

    if not args.tests:
        listed = git("show", f"{args.old}:dv/tests/top_tests.txt").decode().splitlines()
        entries = [re.split(r"[\s,]+", line.strip()) for line in listed
                   if line.strip() and not line.lstrip().startswith("#")]
        args.tests = [entry[0] for entry in entries if "long" not in entry[1:]]

    build = args.build_dir.resolve()
    trees = {"old": args.old, "new": "HEAD"}
    if not args.compare_only:
        jobs = max(1, args.jobs // 2)
        runs = []
        for name, revision in trees.items():
            make_tree(build / name, revision)
            runs.append(run_tests(build / name, build / "runs" / name, args.tests, args.builds,
                                  args.seeds, jobs))
        for run in runs:
            run.wait()
    sys.exit(0 if compare(build / "runs" / "old" / "test", build / "runs" / "new" / "test",
                         args.stream_offset) else 1)


main()
