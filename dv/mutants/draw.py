#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================

import argparse
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault planted in a copy of",
    "# the RTL, never in the working tree, and the named unit test must catch it.",
    "# Rows are only added. A row is removed only when it does not build or its",
    "# line is gone.",
]
COLUMNS = ["id", "file", "line", "old", "new", "test", "build", "status"]

SKIPPED_DIRS = {"pkg", "include", "common"}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|"
    r"typedef|import|export|module|endmodule|function|endfunction|task|endtask|"
    r"genvar|package|endpackage|struct|enum|begin|end|endcase|endgenerate|"
    r"generate|default:\s*$|`|\)|\}|[A-Za-z_]\w*\s*;|[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*(\[|;|,|=)|"
    r"[A-Za-z_]\w*(\s*\[[^\]]*\])+\s+[A-Za-z_]\w*)"
)
STATEMENT = re.compile(r"^(assign|always\w*|if|else|end else|case|unique|for|return)\b|<=")
ASSERTION = re.compile(r"`ALB_(ASSERT|COVER)|\b(assert|assume|cover)\b")
# Conditional compilation that hides code from synthesis
SYNTHESIS_OFF = re.compile(r"^`ifndef\s+SYNTHESIS\b")
SYNTHESIS_ON = re.compile(r"^`ifdef\s+SYNTHESIS\b")
CONDITIONAL_OPEN = re.compile(r"^`if(n?def)\b")
CONDITIONAL_ELSE = re.compile(r"^`(else|elsif)\b")
CONDITIONAL_CLOSE = re.compile(r"^`endif\b")
CHECKER_OPEN = re.compile(r"^checker\b")
CHECKER_CLOSE = re.compile(r"^endchecker\b")
CONTROL = re.compile(
    r"\b(if|case|else)\b|==|!=|&&|\|\||"
    r"\b\w*(valid|ready|state|count|cnt|en|enable|last|first|done|busy|"
    r"full|empty|ptr|rst_ni)\w*\b"
)

# =============================================================================
# Fault operators
# =============================================================================


def invert_condition(text, previous):
    match = re.search(r"\bif \((.*)\)\s*(begin)?\s*$", text)
    if not match:
        return None
    return text[: match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1) :]


def swap_compare(text, previous):
    for old, new in (("==", "!="), ("!=", "=="), (" >= ", " > "), (" > ", " >= "),
                     (" < ", " <= ")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def stuck_enable(text, previous):
    match = re.match(
        r"^(\s*(assign\s+)?\w*(en|enable|valid|ready|load|write|we)\w*"
        r"(\[[^\]]*\])?\s*(<=|=)\s*)(.+);\s*$", text)
    if not match or match.group(6).strip() in ("'0", "1'b0", "'1", "1'b1"):
        return None
    return match.group(1) + "1'b0;"


def drop_reset(text, previous):
    if not re.match(r"^\s*\w+(\[[^\]]*\])?(\.\w+)?\s*<=\s*.+;\s*$", text):
        return None
    for line in reversed(previous[-4:]):
        if re.search(r"\bif \(!rst_ni\)", line):
            indent = re.match(r"^\s*", text).group(0)
            return indent + ";"
        if re.search(r"\belse\b|\bend\b", line):
            return None
    return None


def swap_add_sub(text, previous):
    if " + " in text:
        return text.replace(" + ", " - ", 1)
    if " - " in text:
        return text.replace(" - ", " + ", 1)
    return None


def off_by_one(text, previous):
    for match in re.finditer(r"(?<![\w'.\[])(\d+)(?![\w'.])", text):
        if text[match.end():].lstrip().startswith(("'", ":")):
            continue
        value = int(match.group(1))
        return text[: match.start()] + str(value + 1) + text[match.end() :]
    return None


def bit_select(text, previous):
    match = re.search(r"\[(\d+)\]", text)
    if not match:
        return None
    value = int(match.group(1)) ^ 1
    return text[: match.start(1)] + str(value) + text[match.end(1) :]


def drop_inversion(text, previous):
    match = re.search(r"(?<![!=<>~])[!~](?!=)(\w)", text)
    if not match:
        return None
    return text[: match.start()] + text[match.start() + 1 :]


CONTROL_OPERATORS = [invert_condition, swap_compare, stuck_enable, drop_reset, drop_inversion]
DATA_OPERATORS = [swap_add_sub, off_by_one, bit_select, swap_compare, drop_inversion]

# =============================================================================
# Table
# =============================================================================


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(str(row[column]) for column in COLUMNS) for row in rows]
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


# =============================================================================
# Candidates
# =============================================================================


def added_lines(root, revision, relative):
    """Line numbers of a file that were added or changed since revision."""
    result = subprocess.run(
        ["git", "-C", str(root), "diff", "-U0", revision, "--", relative],
        capture_output=True, text=True, check=True)
    numbers = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        numbers.update(range(start, start + count))
    untracked = subprocess.run(
        ["git", "-C", str(root), "ls-files", "--error-unmatch", relative],
        capture_output=True, text=True)
    if untracked.returncode != 0:
        return None
    return numbers


def synthesized(lines):
    """Flags each line that synthesis sees: a line is out when it stands in an
    `ifndef SYNTHESIS branch, the `else of an `ifdef SYNTHESIS, or a checker."""
    seen = []
    stack = []  # one entry per open conditional: is its current branch hidden
    in_checker = False
    for text in lines:
        stripped = text.strip()
        hidden = any(stack) or in_checker
        if CONDITIONAL_OPEN.match(stripped):
            if SYNTHESIS_OFF.match(stripped):
                stack.append(True)
            elif SYNTHESIS_ON.match(stripped):
                stack.append(False)
            else:
                stack.append(None)
            seen.append(False)
            continue
        if CONDITIONAL_ELSE.match(stripped) and stack:
            top = stack.pop()
            stack.append(None if top is None else not top)
            seen.append(False)
            continue
        if CONDITIONAL_CLOSE.match(stripped) and stack:
            stack.pop()
            seen.append(False)
            continue
        if CHECKER_OPEN.match(stripped):
            in_checker = True
        seen.append(not hidden and not in_checker)
        if CHECKER_CLOSE.match(stripped):
            in_checker = False
    return seen


def candidates(root, units, since=None):
    control, data = [], []
    for unit in units:
        for source in sorted((root / "rtl" / unit).glob("*.sv")):
            if source.name.endswith("_pkg.sv"):
                continue
            lines = source.read_text().splitlines()
            changed = None
            if since:
                changed = added_lines(root, since, source.relative_to(root).as_posix())
            in_block_comment = False
            assertion_depth = 0
            seen = synthesized(lines)
            for number, text in enumerate(lines, start=1):
                stripped = text.strip()
                if not seen[number - 1]:
                    continue
                # Lines of a multi-line assertion are no logic
                if assertion_depth > 0 or ASSERTION.search(stripped):
                    code = stripped.split("//")[0]
                    assertion_depth += code.count("(") - code.count(")")
                    assertion_depth = max(assertion_depth, 0)
                    continue
                if in_block_comment:
                    in_block_comment = "*/" not in stripped
                    continue
                if stripped.startswith("/*"):
                    in_block_comment = "*/" not in stripped
                    continue
                if not stripped or stripped.startswith("//"):
                    continue
                if ASSERTION.search(stripped) or stripped.startswith((".", "for ")):
                    continue
                if "rst_ni" in stripped:
                    continue
                if not STATEMENT.search(stripped) and DECLARATION.match(stripped):
                    continue
                if changed is not None and number not in changed:
                    continue
                relative = source.relative_to(root).as_posix()
                entry = f"{relative}:{number}"
                (control if CONTROL.search(stripped) else data).append(entry)
    return control, data


def shuffle(entries, count, seed_text):
    if not entries or count <= 0:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed_text + "\n") * 65536)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return result.stdout.split()


def fault(root, entry, operators, rotation):
    path, number = entry.rsplit(":", 1)
    lines = (root / path).read_text().splitlines()
    index = int(number) - 1
    text = lines[index].rstrip()
    previous = lines[max(0, index - 4) : index]
    applicable = []
    for operator in operators:
        new = operator(text, previous)
        if new is not None and new.strip() != text.strip():
            applicable.append(new)
    if not applicable:
        return None
    return text, applicable[rotation % len(applicable)]


def relocate(root, rows):
    """Follow each row's line when edits above it have moved it."""
    moved = 0
    for row in rows:
        path = root / row["file"]
        if not path.exists():
            continue
        lines = [text.strip() for text in path.read_text().splitlines()]
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index] == row["old"]:
            continue
        places = [number for number, text in enumerate(lines, start=1) if text == row["old"]]
        if not places:
            print(f"draw: row {row['id']} is gone from {row['file']}")
            continue
        nearest = min(places, key=lambda number: abs(number - int(row["line"])))
        print(f"draw: row {row['id']} moves from line {row['line']} to {nearest}")
        row["line"] = str(nearest)
        moved += 1
    return moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[2])
    parser.add_argument("--table", type=Path)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--build", default="large")
    parser.add_argument("--seed-text", default="alaotra")
    parser.add_argument("--since", help="draw only lines added or changed since this revision")
    parser.add_argument("--relocate", action="store_true",
                        help="move rows to the new line of their text, and draw nothing")
    args = parser.parse_args()

    root = args.root.resolve()
    table = args.table or root / "dv" / "mutants" / "mutants.tsv"
    units = args.units or sorted(
        entry.name for entry in (root / "rtl").iterdir()
        if entry.is_dir() and entry.name not in SKIPPED_DIRS)

    rows = read_table(table)
    if args.relocate:
        moved = relocate(root, rows)
        write_table(table, rows)
        print(f"draw: {moved} rows moved in {table}")
        return 0
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1

    # Draw about half in control logic, with spares for lines no operator fits
    control, data = candidates(root, units, args.since)
    control = [entry for entry in control if entry not in taken]
    data = [entry for entry in data if entry not in taken]
    control_count = (args.count + 1) // 2
    data_count = args.count - control_count
    drawn = []
    for pool, count, operators in ((control, control_count, CONTROL_OPERATORS),
                                   (data, data_count, DATA_OPERATORS)):
        picked = 0
        for entry in shuffle(pool, len(pool), args.seed_text):
            if picked == count:
                break
            result = fault(root, entry, operators, next_id + len(drawn))
            if result is None:
                continue
            drawn.append((entry, result))
            picked += 1

    for entry, (old, new) in drawn:
        path, number = entry.rsplit(":", 1)
        unit = Path(path).parts[1]
        rows.append({
            "id": next_id, "file": path, "line": number, "old": old.strip(),
            "new": new.strip(), "test": f"unit/{unit}", "build": args.build,
            "status": "new",
        })
        next_id += 1

    write_table(table, rows)
    print(f"draw: {len(drawn)} rows added, {len(rows)} in {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
