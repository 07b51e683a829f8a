#!/usr/bin/env python3
# ============================================================================
# mutants.py : Draw and run one-line RTL mutants
# ============================================================================
"""Draw one-line RTL faults and run each against its unit's test.

draw N   appends N new rows (half control, half data logic) to the table,
         drawing lines with shuf from a fixed random source.
run      applies each row to a copy of the tracked tree and runs its test,
         or, for a row with an eqy setup, proves the copy equivalent.
"""

import argparse
import csv
import difflib
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE_PATH = "dv/mutants/mutants.csv"
TABLE = ROOT / TABLE_PATH
EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "known_issue"]

# Unit folders and the test that must catch a fault in them
UNITS = {
    "common": "test-fifo-dc",
    "slice": "test-decomp",
    "clk": "test-clk",
    "seq": "test-seq",
    "stream": "test-stream",
    "ctrl": "test-ctrl",
    "sig": "test-sig",
    "tap": "test-cam-tap",
    "pin": "test-cam-pin",
    "fixture": "test-fixture",
}

# Files whose faults only the unit's own test reaches, by their ports
FILE_TESTS = {
    "rtl/slice/wjr_weight_fill.sv": "test-slice",
}

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|state|valid|ready|_en\b|==|!=|&&|\|\|")
SKIP = re.compile(
    r"^\s*(//|input|output|inout|logic|localparam|parameter|module|endmodule|typedef|"
    r"import|package|endpackage|`|assert|assume|cover|\.|genvar|function|endfunction)"
)
SEED = b"wajir-lbist mutants"


def apply_operator(text):
    for old, new in OPERATORS:
        if old == "!" and ("!=" in text):
            continue
        if old in text:
            return old, new
    return None


def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if path.name.endswith("_pkg.sv"):
            continue
        in_body = False
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "`ifndef SYNTHESIS" in text:
                in_checks = True
            if in_checks:
                in_checks = "`endif" not in text
                continue
            if re.match(r"^\s*\);", text):
                in_body = True
                continue
            if not in_body or SKIP.match(text) or not text.strip():
                continue
            code = text.split("//")[0]
            if apply_operator(code) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((kind, f"{unit}|{path.relative_to(ROOT)}|{number}"))
    return rows


def random_source():
    # shuf reads this file as its entropy, so every draw repeats exactly.
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = SEED
    for _ in range(4096):
        block = hashlib.sha256(block).digest()
        handle.write(block)
    handle.close()
    return handle.name


def shuf(lines, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return [row for row in csv.DictReader(filter(lambda l: not l.startswith("#"), handle))]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n")
        handle.write("# tree and run against the named test. A row with a setup in\n")
        handle.write("# dv/mutants/eqy is proved equivalent by eqy instead, with its reason in\n")
        handle.write("# the waiver column. Rows are only ever added.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def added_lines(revision):
    """Lines of rtl/ that were added or changed after the given revision."""
    result = subprocess.run(
        ["git", "diff", "-U0", revision, "--", "rtl"],
        cwd=ROOT, capture_output=True, text=True, check=True,
    )
    lines = set()
    file_name = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            file_name = text[6:] if text.startswith("+++ b/") else None
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and file_name:
            start = int(match.group(1))
            length = int(match.group(2)) if match.group(2) is not None else 1
            lines.update((file_name, str(number)) for number in range(start, start + length))
    return lines


def draw(count, units, since=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    changed = added_lines(since) if since else None
    pool = {"control": [], "data": []}
    for unit in units or UNITS:
        for kind, key in candidates(unit):
            unit_name, file_name, number = key.split("|")
            if changed is not None and (file_name, number) not in changed:
                continue
            if (file_name, number) not in taken:
                pool[kind].append(key)
    source = random_source()
    try:
        picked = []
        half = count // 2
        picked += [("control", key) for key in shuf(pool["control"], half, source)]
        picked += [("data", key) for key in shuf(pool["data"], count - half, source)]
    finally:
        os.unlink(source)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, key in picked:
        unit, file_name, number = key.split("|")
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        old, new = apply_operator(text.split("//")[0])
        test = FILE_TESTS.get(file_name, UNITS[unit])
        if unit == "common" and "fifo" not in file_name:
            test = "test-clk-prims"
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "kind": kind,
                "file": file_name,
                "line": number,
                "old": text.strip(),
                "new": text.replace(old, new, 1).strip(),
                "test": test,
                "waiver": "",
                "known_issue": "",
            }
        )
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def tracked_files():
    result = subprocess.run(
        ["git", "ls-files"], cwd=ROOT, capture_output=True, text=True, check=True
    )
    return [line for line in result.stdout.splitlines() if line]


def recorded_version(row):
    """Lines of the row's file as they stood when the row last changed."""
    result = subprocess.run(
        ["git", "log", "-1", "--format=%H", "-G", f"^{row['id']},", "--", TABLE_PATH],
        cwd=ROOT, capture_output=True, text=True,
    )
    commit = result.stdout.strip()
    if result.returncode != 0 or not commit:
        return None
    result = subprocess.run(
        ["git", "show", f"{commit}:{row['file']}"], cwd=ROOT, capture_output=True, text=True
    )
    return result.stdout.splitlines() if result.returncode == 0 else None


def locate(lines, row):
    """Index of the mutated line: at its recorded number, or where the diff
    from the file as recorded carries that line, or else the one line of the
    file that still holds its exact text (edits above it move it without
    changing the fault)."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    recorded = recorded_version(row)
    if recorded is not None and index < len(recorded) and recorded[index].strip() == row["old"]:
        current = [text.rstrip("\n") for text in lines]
        matcher = difflib.SequenceMatcher(None, recorded, current, autojunk=False)
        for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
            if tag == "equal" and old_start <= index < old_end:
                return new_start + index - old_start
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def make_copy(row, work):
    """Copy of the tracked tree with the row applied, or None if its line is gone."""
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for name in tracked_files():
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy


def prove_one(row, work, jobs, timeout):
    """Equivalence of the tracked tree (gold) and the mutated copy (gate)."""
    copy = make_copy(row, work)
    if copy is None:
        return row, "line gone", ""
    config = (EQY_DIR / f"{row['id']}.eqy").read_text()
    config = config.replace("{gold}", str(ROOT)).replace("{gate}", str(copy))
    config_path = work / f"{row['id']}.eqy"
    config_path.write_text(config)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(
            ["eqy", "-f", "-j", str(jobs), "-d", str(work / f"{row['id']}_eqy"), str(config_path)],
            capture_output=True,
            text=True,
            timeout=timeout,
            env=env,
        )
    except subprocess.TimeoutExpired:
        return row, "eqy timeout", ""
    except OSError as error:
        return row, f"eqy error ({error})", ""
    log = result.stdout + result.stderr
    (work / f"{row['id']}_eqy.log").write_text(log)
    if result.returncode == 0 and "DONE (PASS" in log:
        return row, "equivalent", log
    if "DONE (FAIL" in log:
        return row, "not equivalent", log
    return row, "eqy error", log


def run_one(row, work, timeout):
    copy = make_copy(row, work)
    if copy is None:
        return row, "line gone", ""
    try:
        result = subprocess.run(
            ["make", "-C", str(copy), row["test"]],
            capture_output=True,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    log = result.stdout + result.stderr
    (work / f"{row['id']}.log").write_text(log)
    if result.returncode == 0:
        return row, "survived", log
    if "Exiting due to" in log or ": error:" in log:
        return row, "build error", log
    return row, "killed", log


def run(ids, units, jobs, timeout):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if units:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant rows selected")
        return 1
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    # A row with an eqy setup is proved rather than run, one proof at a time
    # with all job slots, after the test runs.
    proved = [row for row in rows if (EQY_DIR / f"{row['id']}.eqy").exists()]
    tested = [row for row in rows if row not in proved]
    counts = {}
    failures = 0

    def report(row, verdict):
        nonlocal failures
        waived = bool(row["waiver"]) and row not in proved
        known = bool(row.get("known_issue"))
        ok = verdict in ("killed", "equivalent") or (verdict == "survived" and waived)
        failures += 0 if ok or known else 1
        status = "waived" if ok and verdict == "survived" else verdict
        counts[status] = counts.get(status, 0) + 1
        note = f" (waived: {row['waiver']})" if waived and ok else ""
        if known and not ok:
            note = f" (known issue: {row['known_issue']})"
        test = "eqy" if row in proved else row["test"]
        print(f"{row['id']} {row['unit']:7s} {test:14s} {verdict}{note}", flush=True)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, verdict, _ in pool.map(lambda r: run_one(r, work, timeout), tested):
            report(row, verdict)
    for row in proved:
        row, verdict, _ = prove_one(row, work, jobs, timeout)
        report(row, verdict)
    print("mutants: " + ", ".join(f"{counts[key]} {key}" for key in sorted(counts)))
    print(f"{failures} of {len(rows)} mutants neither killed, proved equivalent, waived nor"
          " listed as known issues")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--units", nargs="*", default=[])
    draw_parser.add_argument("--since", default=None,
                             help="draw only from lines added after this git revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.units, args.since)
        return 0
    return run(args.ids, args.units, args.jobs, args.timeout)


if __name__ == "__main__":
    sys.exit(main())
