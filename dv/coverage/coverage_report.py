#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover point figures of the RTL
# =============================================================================

import argparse
import pathlib
import re
import sys
from collections import defaultdict

KINDS = {"v_line": "line", "v_branch": "branch", "v_user": "user", "v_covergroup": "bin"}
SUMMARY = re.compile(r"^tb_\w+( [^:]*)?: \d+ passed, \d+ failed")
COUNTER = re.compile(r"^tb_\w+( [^:]*)?: .*\d")

# Last source line seen for each cover point
COVER_LINES = {}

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
        # A bin is named by covergroup, coverpoint and bin, any other point by
        # its comment. Cover points are keyed by name alone, so that runs built
        # before and after an edit above them still add up.
        name = fields.get("h", "") if kind == "bin" else fields.get("o", "")
        line, column = int(fields["l"]), int(fields.get("n", 0))
        if kind in ("user", "bin"):
            where = (str(relative), name)
            COVER_LINES[where] = max(COVER_LINES.get(where, 0), line)
            line, column = 0, 0
        key = (str(relative), line, column, kind, name)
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


def read_waivers(path):
    waivers = []
    if path is None:
        return waivers
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or ":" not in words[0] or words[1] not in ("large", "small", "all"):
            sys.exit(f"{path}:{number}: expected 'file:point build reason'")
        file, _, name = words[0].partition(":")
        waivers.append(
            {
                "file": file,
                "name": name,
                "build": words[1],
                "reason": words[2],
                "where": f"{path.name}:{number}",
                "used": 0,
                "hit": [],
            }
        )
    return waivers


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
                "path": data,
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


def code_points(points):
    """Line and branch points of the RTL, without cover points and bins."""
    return {
        key: count
        for key, count in points.items()
        if key[0].startswith("rtl/") and key[3] in ("line", "branch")
    }


def cover_points(points):
    return {key: count for key, count in points.items() if key[3] in ("user", "bin")}


def waived_by(key, build, waivers):
    file, _, _, _, name = key
    for waiver in waivers:
        if waiver["file"] == file and waiver["name"] == name and waiver["build"] in (build, "all"):
            return waiver
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--runs", type=pathlib.Path, required=True)
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--build-data", action="append", default=[], metavar="BUILD=FILE")
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--waivers", type=pathlib.Path)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--out", type=pathlib.Path)
    args = parser.parse_args()

    root = args.root.resolve()
    points = read_points(args.data, root)
    builds = {}
    for item in args.build_data:
        build, _, path = item.partition("=")
        builds[build] = read_points(pathlib.Path(path), root)
    exclusions = read_exclusions(args.exclusions)
    waivers = read_waivers(args.waivers)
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
    for key, count in sorted(code_points(points).items()):
        file, line, column, kind, comment = key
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

    # Each build alone, with the same exclusions
    report.append("")
    report.append(f"{'build':10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for build, build_points in builds.items():
        figures = defaultdict(int)
        for key, count in code_points(build_points).items():
            if excluded_by(key, exclusions):
                continue
            figures[key[3]] += 1
            figures[key[3] + "_hit"] += count > 0
        line_hit, line_all = figures["line_hit"], figures["line"]
        branch_hit, branch_all = figures["branch_hit"], figures["branch"]
        report.append(
            f"{build:10} {line_hit:>7} / {line_all:<5} {percent(line_hit, line_all):6.1f} "
            f"{branch_hit:>7} / {branch_all:<5} {percent(branch_hit, branch_all):6.1f}"
        )
        if not line_all:
            failures.append(f"no data for {build}")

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

    # Cover properties and covergroup bins, counted per build. A point that a
    # build does not have is shown as '-' and is not judged in that build.
    names = sorted(
        set().union(*(cover_points(build_points) for build_points in builds.values()))
        if builds
        else set(),
        key=lambda key: (key[3] == "bin", key[0], COVER_LINES.get((key[0], key[4]), 0), key[4]),
    )
    # Runs that hit each point, most hits first
    hitters = defaultdict(lambda: defaultdict(int))
    for run in runs:
        if run["data"]:
            for key, count in cover_points(read_points(run["path"], root)).items():
                if count:
                    hitters[key][run["test"]] += count
    unhit = []
    waived = []
    rows = []
    for key in names:
        file, _, _, kind, name = key
        line = COVER_LINES.get((file, name), 0)
        counts = []
        status = "hit"
        for build, build_points in builds.items():
            if key not in build_points:
                counts.append("-")
                continue
            count = build_points[key]
            counts.append(str(count))
            waiver = waived_by(key, build, waivers)
            if waiver:
                waiver["used"] += 1
                if count:
                    waiver["hit"].append(f"{file}:{name} in {build}")
            if count:
                continue
            if waiver:
                waived.append((key, build))
                status = "waived" if status == "hit" else status
            else:
                unhit.append((key, build))
                status = "UNHIT"
        where = f"{file}:{line}"
        tests = sorted(hitters[key], key=lambda test: (-hitters[key][test], test))
        listed = ", ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
        rows.append(
            f"  {where:40} {name:52} "
            + " ".join(f"{c:>8}" for c in counts)
            + f"  {status:6} {listed}"
        )

    report.append("")
    report.append(
        f"cover points: {len(names)}, {len(unhit)} unhit and {len(waived)} waived "
        f"(point and build)"
    )
    report.append(
        f"  {'file:line':40} {'point':52} "
        + " ".join(f"{b:>8}" for b in builds)
        + "  status runs that hit it, most hits first"
    )
    report.extend(rows)
    for waiver in waivers:
        if not waiver["used"]:
            report.append(f"  {waiver['where']} matches no point")
        for where in waiver["hit"]:
            report.append(f"  {waiver['where']} waives {where}, which was hit")
    if not names or unhit:
        failures.append("cover points")

    report.append("")
    report.append("testbench counters:")
    for run in runs:
        for counter in run["counters"]:
            report.append(f"  {run['build']:6} {counter}")

    report.append("")
    verdict = "FAIL" if failures else "PASS"
    report.append(
        f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
        f"minimum {args.min:.0f}%, cover points {len(unhit)} unhit, {verdict}"
        + (f" ({', '.join(failures)})" if failures else "")
    )
    text = "\n".join(report) + "\n"
    if args.out:
        args.out.write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
