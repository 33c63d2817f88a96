#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line and branch figures per unit
# =============================================================================

import argparse
import pathlib
import re
import sys
from collections import defaultdict

KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "user"}
SUMMARY = re.compile(r"^tb_\w+( [^:]*)?: \d+ passed, \d+ failed")
COUNTER = re.compile(r"^tb_\w+( [^:]*)?: .*\d")

# =============================================================================
# Inputs
# =============================================================================


def read_points(path, root):
    """Sum the counts of each source point over instances, builds and runs."""
    points = defaultdict(int)
    if not path.is_file():
        return points
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        kind = KINDS.get(fields.get("page", "").split("/")[0])
        source = pathlib.Path(fields.get("f", ""))
        if kind is None or not source.is_absolute():
            continue
        try:
            relative = source.resolve().relative_to(root)
        except ValueError:
            continue
        key = (str(relative), int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 3)
        kind, _, point = words[2].partition(":") if len(words) > 2 else ("", "", "")
        if len(words) < 4 or kind not in ("line", "branch", "all"):
            sys.exit(f"{path}:{number}: expected 'file lines kind[:point] reason'")
        first, _, last = words[1].partition("-")
        exclusions.append(
            {
                "file": words[0],
                "first": int(first),
                "last": int(last or first),
                "kind": kind,
                "point": point,
                "reason": words[3],
                "where": f"{path.name}:{number}",
                "used": 0,
                "hit": [],
            }
        )
    return exclusions


def read_runs(runs):
    results = []
    for result in sorted(runs.glob("*/*/*.result")):
        words = result.read_text().split(None, 4)
        if len(words) < 4:
            words = ["fail", result.stem, "?", "?", "empty result"]
        status, test, build = words[0], words[1], words[2]
        reason = words[4].strip() if len(words) > 4 else ""
        log = result.with_suffix("") / "run.log"
        counters = []
        if log.is_file():
            for line in log.read_text(errors="replace").splitlines():
                if COUNTER.match(line) and not SUMMARY.match(line):
                    counters.append(line.strip())
        data = result.with_suffix("") / "coverage.dat"
        results.append(
            {
                "status": status,
                "test": test,
                "build": build,
                "reason": reason,
                "counters": counters,
                "data": data.is_file(),
            }
        )
    return results


# =============================================================================
# Figures
# =============================================================================


def unit_of(file):
    parts = pathlib.PurePath(file).parts
    return parts[1] if len(parts) > 2 else "top"


def excluded_by(key, exclusions):
    file, line, _, kind, point = key
    for exclusion in exclusions:
        if (
            exclusion["file"] == file
            and exclusion["first"] <= line <= exclusion["last"]
            and exclusion["kind"] in (kind, "all")
            and exclusion["point"] in (point, "")
        ):
            return exclusion
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--runs", type=pathlib.Path, required=True)
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--out", type=pathlib.Path)
    args = parser.parse_args()

    root = args.root.resolve()
    points = read_points(args.data, root)
    exclusions = read_exclusions(args.exclusions)
    runs = read_runs(args.runs)
    report = []
    failures = []

    # Runs
    failed = [run for run in runs if run["status"] == "fail"]
    known = [run for run in runs if run["status"] == "known"]
    passed = [run for run in runs if run["status"] in ("pass", "fixed")]
    no_data = [run for run in passed if not run["data"]]
    report.append(
        f"runs: {len(runs)} of {args.expect}, {len(passed)} passed, "
        f"{len(known)} known failures, {len(failed)} failed"
    )
    for run in failed + known:
        report.append(f"  {run['status']:6} {run['test']:28} {run['build']:6} {run['reason']}")
    for run in no_data:
        report.append(f"  no data {run['test']} {run['build']}")
    if failed or no_data or len(runs) != args.expect:
        failures.append("runs")

    # Line and branch points of the RTL
    totals = defaultdict(lambda: defaultdict(int))
    missed = []
    for key, count in sorted(points.items()):
        file, line, column, kind, comment = key
        if not file.startswith("rtl/") or kind == "user":
            continue
        exclusion = excluded_by(key, exclusions)
        if exclusion:
            exclusion["used"] += 1
            if count:
                exclusion["hit"].append(f"{file}:{line}")
            continue
        for unit in (unit_of(file), "total"):
            totals[unit][kind] += 1
            totals[unit][kind + "_hit"] += count > 0
        if not count:
            missed.append(f"  {file}:{line}.{column} {kind} {comment}")

    report.append("")
    report.append(f"{'unit':10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for unit in sorted(totals, key=lambda name: (name == "total", name)):
        figures = totals[unit]
        line_hit, line_all = figures["line_hit"], figures["line"]
        branch_hit, branch_all = figures["branch_hit"], figures["branch"]
        report.append(
            f"{unit:10} {line_hit:>7} / {line_all:<5} {percent(line_hit, line_all):6.1f} "
            f"{branch_hit:>7} / {branch_all:<5} {percent(branch_hit, branch_all):6.1f}"
        )
    total = totals["total"]
    line_total = percent(total["line_hit"], total["line"])
    branch_total = percent(total["branch_hit"], total["branch"])
    if not total["line"] or line_total < args.min or branch_total < args.min:
        failures.append("figures")

    report.append("")
    report.append(f"points not reached: {len(missed)}")
    report.extend(missed)

    # Exclusions
    report.append("")
    report.append(f"exclusions: {len(exclusions)}, {sum(e['used'] for e in exclusions)} points")
    for exclusion in exclusions:
        report.append(
            f"  {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
            f"{exclusion['kind']}{':' if exclusion['point'] else ''}{exclusion['point']} "
            f"{exclusion['used']} points"
        )
        if not exclusion["used"]:
            report.append(f"  {exclusion['where']} matches no point")
        for where in exclusion["hit"]:
            report.append(f"  {exclusion['where']} excludes {where}, which was reached")

    # Cover points and testbench counters
    user = [(key, count) for key, count in sorted(points.items()) if key[3] == "user"]
    report.append("")
    report.append(f"cover properties: {sum(1 for _, count in user if count)} of {len(user)} hit")
    for (file, line, _, _, comment), count in user:
        report.append(f"  {'hit ' if count else 'MISS'} {file}:{line} {comment} {count}")
    report.append("testbench counters:")
    for run in runs:
        for counter in run["counters"]:
            report.append(f"  {run['build']:6} {counter}")

    report.append("")
    verdict = "FAIL" if failures else "PASS"
    report.append(
        f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
        f"minimum {args.min:.0f}%, {verdict}" + (f" ({', '.join(failures)})" if failures else "")
    )
    text = "\n".join(report) + "\n"
    if args.out:
        args.out.write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
