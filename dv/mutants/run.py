#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================

import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import read_table, write_table  # noqa: E402

MAX_WAIVED = 2


def read_list(path):
    entries = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


def read_waivers(path):
    waivers = {}
    for entry in read_list(path):
        identifier, _, reason = entry.partition(":")
        if not reason.strip():
            raise SystemExit(f"mutants: waiver {identifier.strip()} has no reason")
        waivers[identifier.strip()] = reason.strip()
    if len(waivers) > MAX_WAIVED:
        raise SystemExit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVED} allowed")
    return waivers


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for entry in read_list(path):
        identifier, _, reason = entry.partition(":")
        if not reason.strip():
            raise SystemExit(f"mutants: known survivor {identifier.strip()} has no reason")
        known[identifier.strip()] = reason.strip()
    return known


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "obj_dir", "__pycache__"))


def make(tree, target, row, simulator, timeout, log):
    command = [
        "make", "--no-print-directory", "-C", str(tree), target,
        f"TESTS={row['test']}", f"BUILDS={row['build']}", f"SIMS={simulator}",
        "JOBS=1", "KNOWN_FAILURES=/dev/null", f"TEST_TIMEOUT={timeout}",
        f"BUILD_DIR={tree}/build",
    ]
    with open(log, "a") as output:
        return subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode


def plant(source, target, row):
    """Write source with the row's fault to target, False if the line is gone."""
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))
    return True


def run_mutant(root, out, row, simulator, timeout):
    # A killed row's test can log millions of failed checks, so only the log
    # and result of each copy are kept, or a full table fills the disk.
    work = out / row["id"]
    tree = work / "tree"
    try:
        return run_copy(root, tree, work / "run.log", row, simulator, timeout)
    finally:
        for result in (tree / "build" / "test").rglob("*.result"):
            shutil.copy(result, work / result.name)
        shutil.rmtree(tree, ignore_errors=True)


def run_copy(root, tree, log, row, simulator, timeout):
    copy_tree(root, tree)

    source = tree / row["file"]
    if not plant(source, source, row):
        return "gone"

    if make(tree, "sim-elab", row, simulator, timeout, log) != 0:
        return "build-error"
    if make(tree, "test", row, simulator, timeout, log) == 0:
        return "survived"
    results = list((tree / "build" / "test").rglob("*.result"))
    text = results[0].read_text() if results else ""
    if "time-out" in text:
        return "time-out"
    if "cannot run" in text:
        return "build-error"
    return "killed"


def main():
    here = Path(__file__).resolve().parent
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=here.parents[1])
    parser.add_argument("--table", type=Path, default=here / "mutants.tsv")
    parser.add_argument("--enabled", type=Path, default=here / "enabled_units.txt")
    parser.add_argument("--waived", type=Path, default=here / "waived.txt")
    parser.add_argument("--known", type=Path, default=here / "known.txt")
    parser.add_argument("--out", type=Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--simulator", default="sim")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--update", action="store_true", help="write the status column back")
    parser.add_argument("--plant", metavar="ID",
                        help="only write the RTL file of row ID with its fault into --out")
    args = parser.parse_args()

    root = args.root.resolve()
    out = (args.out or root / "build" / "mutants").resolve()
    rows = read_table(args.table)

    # One planted copy for an equivalence proof
    if args.plant:
        chosen = [row for row in rows if row["id"] == args.plant]
        if not chosen:
            print(f"mutants: no row {args.plant} in {args.table}")
            return 1
        row = chosen[0]
        target = out / Path(row["file"]).name
        if not plant(root / row["file"], target, row):
            print(f"mutants: row {row['id']} is gone from {row['file']}:{row['line']}")
            return 1
        return 0
    enabled = set(read_list(args.enabled))
    waivers = read_waivers(args.waived)
    known = read_known(args.known)
    selected = [row for row in rows if Path(row["file"]).parts[1] in enabled]
    if not selected:
        print(f"mutants: no rows of enabled units in {args.table}")
        return 0

    out.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        statuses = list(pool.map(
            lambda row: run_mutant(root, out, row, args.simulator, args.timeout), selected))

    # Report
    counts = {}
    failing = []
    for row, status in zip(selected, statuses):
        shown = status
        if status in ("survived", "time-out") and row["id"] in waivers:
            shown = "waived"
        elif status == "survived" and row["id"] in known:
            shown = "known"
        counts[shown] = counts.get(shown, 0) + 1
        print(f"{row['id']:>4}  {shown:<11} {row['test']} {row['build']}  "
              f"{row['file']}:{row['line']}")
        if shown in ("survived", "time-out", "build-error", "gone"):
            failing.append(row["id"])
        row["status"] = status
    (out / "results.tsv").write_text("".join(
        f"{row['id']}\t{status}\n" for row, status in zip(selected, statuses)))
    if args.update:
        write_table(args.table, rows)

    order = ("killed", "survived", "waived", "known", "time-out", "build-error", "gone")
    print("mutants: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in order))
    if failing:
        print("mutants: FAIL on rows " + " ".join(failing)
              + " (a survivor needs a test, a row that does not build or is gone leaves the table)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
