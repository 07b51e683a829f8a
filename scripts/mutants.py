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
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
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
    "rtl/slice/wjr_partition_slice.sv": "test-slice",
    "rtl/ctrl/wjr_fail_collect.sv": "test-sig",
    "rtl/ctrl/wjr_fail_group_queue.sv": "test-sig",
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

# CPU seconds of one build and run of each test on the unmutated tree, which
# set the order of the runs, longest first
TEST_SECONDS = {
    "test-clk":       365,
    "test-ctrl":      304,
    "test-slice":     174,
    "test-stream":    122,
    "test-seq":        50,
    "test-cam-tap":    32,
    "test-sig":        29,
    "test-cam-pin":    28,
    "test-fixture":    26,
    "test-clk-prims":  12,
}
DEFAULT_SECONDS = 100
EQY_SECONDS     = 110
EQY_JOBS        = 2

# Largest file that a row may write. A fault that makes a testbench report
# without end must not fill the disk under the other rows.
FILE_LIMIT      = 2 << 30
LOG_TAIL_LINES  = 30

# Messages of a failure of the host rather than of the test
HOST_ERRORS = re.compile(
    r"No space left on device|File size limit exceeded|Cannot allocate memory|"
    r"virtual memory exhausted|out of memory|fatal error: Killed signal|"
    r"internal compiler error|^Killed$",
    re.MULTILINE,
)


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
        handle.write("# the waiver column. New rows are only added, and a row leaves only\n")
        handle.write("# when its line is gone or it does not build.\n")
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


def copy_tree(name, work):
    copy = work / name
    if copy.exists():
        shutil.rmtree(copy)
    for file_name in tracked_files():
        target = copy / file_name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / file_name, target)
    return copy


def make_copy(row, work):
    """Copy of the tracked tree with the row applied, or None if its line is gone."""
    copy = copy_tree(row["id"], work)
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


# ============================================================================
# Builds and runs
# ============================================================================
def build_environment(work):
    """Environment of every make in the copies, with a compiler cache that
    all copies share when ccache is installed."""
    env = dict(os.environ)
    if shutil.which("ccache") is None:
        return env, False
    # Paths inside the copies are hashed relative to the compile folder, so
    # an unchanged C++ file hits across copies. The key is the file and
    # header contents, so a file that the fault changes always compiles anew.
    env.update(
        OBJCACHE="ccache",
        CCACHE_DIR=str(work / "ccache"),
        CCACHE_BASEDIR=str(work),
        CCACHE_NOHASHDIR="1",
    )
    return env, True


def cache_summary(env):
    result = subprocess.run(["ccache", "--print-stats"], env=env, capture_output=True, text=True)
    stats = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = sum(int(stats.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
    return f"ccache: {hits} hits, {stats.get('cache_miss', '?')} misses"


def limit_files():
    resource.setrlimit(resource.RLIMIT_FSIZE, (FILE_LIMIT, FILE_LIMIT))


def log_tail(log_path):
    lines = log_path.read_text(errors="replace").splitlines()
    return "\n".join("    " + line for line in lines[-LOG_TAIL_LINES:])


def host_error(code, log):
    """The failure of the host behind an exit code and log, or None."""
    if code < 0:
        return f"signal {-code}"
    match = HOST_ERRORS.search(log)
    return match.group(0) if match else None


def remove_build(copy):
    """The build folder of a copy holds nearly all of its disk space."""
    shutil.rmtree(copy / "build", ignore_errors=True)


def run_command(command, log_path, env, timeout):
    """Exit code (None after a time-out), wall seconds and CPU seconds of the
    command and every process it waited for."""
    start = time.monotonic()
    with log_path.open("w") as log:
        process = subprocess.Popen(
            command,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
            preexec_fn=limit_files,
        )
    expired = threading.Event()

    # A time-out stops the whole process group, so that no simulation or
    # compiler of the row runs on beside the next rows.
    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    wall = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    timed_out = expired.is_set() and os.WIFSIGNALED(status)
    return (None if timed_out else process.returncode), wall, cpu


def make_test(copy, test, log_path, jobs, env, timeout):
    # The job count lets the last rows spread over the cores that the pool
    # leaves free, and the load limit holds each make to one job while the
    # host is full. The load average lags, so the job count is also halved
    # to bound the compilers that the pool can start at once.
    command = ["make", f"-j{max(1, jobs // 2)}", f"-l{jobs}", "--output-sync=target", "-C",
               str(copy), test]
    return run_command(command, log_path, env, timeout)


def run_base(test, work, jobs, env, timeout):
    """The test on the unmutated tree, which also fills the compiler cache."""
    copy = copy_tree(f"base_{test}", work)
    log_path = work / f"base_{test}.log"
    code, wall, cpu = make_test(copy, test, log_path, jobs, env, timeout)
    if code == 0:
        remove_build(copy)
        return "passed", wall, cpu
    if code is None:
        verdict = "timeout"
    else:
        error = host_error(code, log_path.read_text(errors="replace"))
        verdict = f"host error ({error})" if error else "failed"
    print(f"base {test} {verdict}, end of {log_path.name}:\n{log_tail(log_path)}", flush=True)
    return verdict, wall, cpu


def prove_one(row, work, jobs, timeout):
    """Equivalence of the tracked tree (gold) and the mutated copy (gate)."""
    copy = make_copy(row, work)
    if copy is None:
        return "line gone", 0.0, 0.0
    config = (EQY_DIR / f"{row['id']}.eqy").read_text()
    config = config.replace("{gold}", str(ROOT)).replace("{gate}", str(copy))
    config_path = work / f"{row['id']}.eqy"
    config_path.write_text(config)
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / f"{row['id']}_eqy"), str(config_path)]
    log_path = work / f"{row['id']}_eqy.log"
    try:
        code, wall, cpu = run_command(command, log_path, dict(os.environ, TMPDIR="/tmp"), timeout)
    except OSError as error:
        return f"eqy error ({error})", 0.0, 0.0
    if code is None:
        return "eqy timeout", wall, cpu
    log = log_path.read_text(errors="replace")
    if code == 0 and "DONE (PASS" in log:
        return "equivalent", wall, cpu
    if "DONE (FAIL" in log:
        return "not equivalent", wall, cpu
    return "eqy error", wall, cpu


def run_one(row, work, jobs, env, timeout):
    copy = make_copy(row, work)
    if copy is None:
        return "line gone", 0.0, 0.0
    log_path = work / f"{row['id']}.log"
    code, wall, cpu = make_test(copy, row["test"], log_path, jobs, env, timeout)
    if code is None:
        return "timeout", wall, cpu
    log = log_path.read_text(errors="replace")
    if code == 0:
        return "survived", wall, cpu
    error = host_error(code, log)
    if error:
        print(f"{row['id']} host error, end of {log_path.name}:\n{log_tail(log_path)}", flush=True)
        return f"host error ({error})", wall, cpu
    if "Exiting due to" in log or ": error:" in log:
        return "build error", wall, cpu
    remove_build(copy)
    return "killed", wall, cpu


def run_longest_first(tasks, jobs, finished):
    """Runs the tasks on jobs threads. Each task is a dict with its name,
    expected seconds, function and the name of the task it waits for (or
    None). The longest ready task starts first, and finished(task, result)
    is called, one at a time, as each task ends."""
    condition = threading.Condition()
    queue = list(tasks)
    done = set()

    def ready():
        waiting = [task for task in queue if task["after"] is None or task["after"] in done]
        return max(waiting, key=lambda task: task["seconds"]) if waiting else None

    def worker():
        while True:
            with condition:
                task = ready()
                while task is None and queue:
                    condition.wait()
                    task = ready()
                if task is None:
                    return
                queue.remove(task)
            try:
                result = task["function"]()
            except Exception as error:  # reported as the task's verdict
                result = (f"runner error ({error})", 0.0, 0.0)
            with condition:
                finished(task, result)
                done.add(task["name"])
                condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def run(ids, units, jobs, timeout, work):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if units:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant rows selected")
        return 1
    work.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {shutil.disk_usage(work).free / 2**30:.1f} GiB free at the start", flush=True)
    env, cached = build_environment(work)
    if cached:
        subprocess.run(["ccache", "--zero-stats"], env=env, capture_output=True)
    else:
        print("ccache not found: every row compiles its testbench in full", flush=True)

    # A row with an eqy setup is proved rather than run
    proved = [row for row in rows if (EQY_DIR / f"{row['id']}.eqy").exists()]
    tested = [row for row in rows if row not in proved]
    tests = sorted({row["test"] for row in tested})
    counts = {}
    failures = 0
    bases = {}
    times = []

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

    # A row is judged only against a test that passes on the unmutated tree
    def tested_row(row):
        if bases[row["test"]] != "passed":
            return "unmutated test failed", 0.0, 0.0
        return run_one(row, work, jobs, env, timeout)

    def finished(task, result):
        verdict, wall, cpu = result
        times.append((wall, cpu, task["name"], verdict))
        if "row" in task:
            report(task["row"], verdict)
        else:
            bases[task["test"]] = verdict

    # Unmutated runs first, then the rows of each test, longest first
    tasks = [
        {
            "name": f"base {test}",
            "test": test,
            "seconds": TEST_SECONDS.get(test, DEFAULT_SECONDS),
            "after": None,
            "function": lambda test=test: run_base(test, work, jobs, env, timeout),
        }
        for test in tests
    ]
    tasks += [
        {
            "name": row["id"],
            "row": row,
            "seconds": TEST_SECONDS.get(row["test"], DEFAULT_SECONDS),
            "after": f"base {row['test']}",
            "function": lambda row=row: tested_row(row),
        }
        for row in tested
    ]
    tasks += [
        {
            "name": row["id"],
            "row": row,
            "seconds": EQY_SECONDS,
            "after": None,
            "function": lambda row=row: prove_one(row, work, EQY_JOBS, timeout),
        }
        for row in proved
    ]
    run_longest_first(tasks, jobs, finished)

    with (work / "times.txt").open("w") as handle:
        for wall, cpu, name, verdict in sorted(times, reverse=True):
            handle.write(f"{wall:8.1f} {cpu:8.1f}  {name}  {verdict}\n")
    print("Longest runs (wall s, CPU s):")
    for wall, cpu, name, _ in sorted(times, reverse=True)[:5]:
        print(f"{wall:8.0f} {cpu:8.0f}  {name}")
    if cached:
        print(cache_summary(env))
    print(f"mutants: {shutil.disk_usage(work).free / 2**30:.1f} GiB free at the end")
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
    run_parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants",
                            help="folder of the copies, logs and compiler cache")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.units, args.since)
        return 0
    return run(args.ids, args.units, args.jobs, args.timeout, args.work.resolve())


if __name__ == "__main__":
    sys.exit(main())
