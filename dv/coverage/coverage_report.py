#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : Line and branch coverage of the shipped RTL
# ============================================================================
"""Report line and branch coverage from a merged Verilator coverage file.

The points of every instance of a module are merged, so a point counts as hit
when any instance hit it. Block points (blocks, case items, elsif arms) and
branch points (both arms of every if and of every ?:) name the source lines
they span, and a line is covered when every point spanning it was hit. Every
cover point and every covergroup bin must be hit or be excluded with a reason.
"""

import argparse
import fnmatch
import re
import shlex
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
AREAS = 20


# ============================================================================
# Input
# ============================================================================
def shipped_files(lists):
    files = []
    for name in lists:
        for line in Path(name).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("//") or not line.endswith(".sv"):
                continue
            if line.startswith("rtl/fixture/") or line in files:
                continue
            files.append(line)
    return files


def span_lines(span):
    lines = set()
    if not span:
        return lines
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = POINT.match(raw)
        if not match:
            sys.exit(f"FAIL coverage: unparsed line {number} of {path}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        kind = fields.get("t", "")
        line = int(fields.get("l", "0"))
        # A covergroup bin is named by its group, point and bin, which holds
        # no instance path, so the bins of every instance merge
        name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
        key = (fields.get("f", ""), line, fields.get("n", ""), kind, name)
        entry = points.setdefault(key, {"count": 0, "lines": span_lines(fields.get("S"))})
        entry["count"] += int(match.group(2))
    return points


def conditional_regions(source, anchor):
    regions = []
    open_lines = []
    for number, text in enumerate(source, 1):
        text = text.strip()
        if text.startswith(("`ifdef", "`ifndef")):
            open_lines.append((number, text.startswith(anchor)))
        elif text.startswith("`endif") and open_lines:
            first, wanted = open_lines.pop()
            if wanted:
                regions.append((first, number))
    return regions


def read_exclusions(path):
    """Entries of file (or glob), line range, anchor and reason.

    A range of '*' names every conditional region that opens with the anchor,
    up to its matching `endif. Otherwise the anchor must be on the first line.
    An entry "bin PATTERN reason" excludes the covergroup bins whose name
    (group.point.bin) matches the pattern.
    """
    entries = []
    bin_entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = shlex.split(raw)
        where = f"{path}:{number}"
        if fields[0] == "bin":
            if len(fields) < 3:
                sys.exit(f"FAIL coverage: {where} needs a bin pattern and a reason")
            bin_entries.append({"where": where, "pattern": fields[1],
                                "reason": " ".join(fields[2:]), "bins": []})
            continue
        if len(fields) < 4:
            sys.exit(f"FAIL coverage: {where} needs file, lines, anchor and reason")
        entry = {"where": where, "reason": " ".join(fields[3:]), "points": 0, "ranges": []}
        files = sorted(str(name) for name in Path().glob(fields[0]))
        if not files:
            sys.exit(f"FAIL coverage: {where} names no file")
        for file in files:
            source = Path(file).read_text().splitlines()
            if fields[1] == "*":
                for first, last in conditional_regions(source, fields[2]):
                    entry["ranges"].append((file, first, last))
                continue
            first, _, last = fields[1].partition("-")
            first, last = int(first), int(last or first)
            if last > len(source) or fields[2] not in source[first - 1]:
                sys.exit(f"FAIL coverage: {where} anchor '{fields[2]}' is not on line "
                         f"{first} of {file}")
            entry["ranges"].append((file, first, last))
        entry["name"] = f"{fields[0]}:{fields[1]}"
        entries.append(entry)
    return entries, bin_entries


# ============================================================================
# Tally
# ============================================================================
def excluded_by(entries, file, line):
    for entry in entries:
        for name, first, last in entry["ranges"]:
            if name == file and first <= line <= last:
                return entry
    return None


def tally(points, files, entries):
    line_status = defaultdict(dict)
    branches = defaultdict(list)
    cover_points = []
    bins = []
    for (file, line, _column, kind, comment), entry in points.items():
        if kind == "user":
            cover_points.append((file, line, comment, entry["count"]))
            continue
        if kind == "covergroup":
            bins.append((comment, file, line, entry["count"]))
            continue
        if file not in files:
            continue
        exclusion = excluded_by(entries, file, line)
        if exclusion:
            exclusion["points"] += 1
            continue
        if kind not in ("line", "branch"):
            sys.exit(f"FAIL coverage: point of unknown type '{kind}' in {file}:{line}")
        hit = entry["count"] > 0
        if kind == "branch":
            branches[file].append((line, comment, hit))
        for covered in entry["lines"]:
            line_status[file][covered] = line_status[file].get(covered, True) and hit
    return line_status, branches, cover_points, sorted(bins)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_areas(line_status, branches, files):
    areas = []
    for file in files:
        missed = defaultdict(lambda: [0, 0])
        for line, covered in line_status[file].items():
            if not covered:
                missed[line][0] += 1
        for line, _comment, hit in branches[file]:
            if not hit:
                missed[line][1] += 1
        area = None
        for line in sorted(missed):
            gap_has_cover = area and any(line_status[file].get(between)
                                         for between in range(area["last"] + 1, line))
            if area and not gap_has_cover:
                area["last"] = line
            else:
                area = {"file": file, "first": line, "last": line, "lines": 0, "branches": 0}
                areas.append(area)
            area["lines"] += missed[line][0]
            area["branches"] += missed[line][1]
    areas.sort(key=lambda area: (-(area["lines"] + area["branches"]), area["file"], area["first"]))
    return areas


# ============================================================================
# Report
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--known", action="append", default=[],
                        help="cover point or bin pattern of the known issues, reported "
                        "but not failing")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()

    files = shipped_files(args.lists)
    points = read_points(args.data)
    entries, bin_entries = read_exclusions(args.exclude)
    line_status, branches, cover_points, bins = tally(points, files, entries)

    out = []
    units = defaultdict(lambda: [0, 0, 0, 0])
    out.append(f"{'File':<44} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    for file in files:
        lines_hit = sum(line_status[file].values())
        lines_all = len(line_status[file])
        arms_hit = sum(hit for _line, _comment, hit in branches[file])
        arms_all = len(branches[file])
        unit = units[Path(file).parent.name]
        for index, value in enumerate((lines_hit, lines_all, arms_hit, arms_all)):
            unit[index] += value
        if lines_all or arms_all:
            out.append(f"{file:<44} {lines_hit:>6}/{lines_all:<6} "
                       f"{percent(lines_hit, lines_all):>6.1f} {arms_hit:>6}/{arms_all:<6} "
                       f"{percent(arms_hit, arms_all):>6.1f}")
        else:
            out.append(f"{file:<44} no coverage points")

    out.append("")
    out.append(f"{'Unit':<12} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    for name in sorted(units):
        lines_hit, lines_all, arms_hit, arms_all = units[name]
        total = [a + b for a, b in zip(total, units[name])]
        if lines_all or arms_all:
            out.append(f"{name:<12} {lines_hit:>6}/{lines_all:<6} "
                       f"{percent(lines_hit, lines_all):>6.1f} {arms_hit:>6}/{arms_all:<6} "
                       f"{percent(arms_hit, arms_all):>6.1f}")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    out.append(f"{'total':<12} {total[0]:>6}/{total[1]:<6} {line_figure:>6.1f} "
               f"{total[2]:>6}/{total[3]:<6} {branch_figure:>6.1f}")

    out.append("")
    out.append("Exclusions")
    for entry in entries:
        out.append(f"  {entry['name']} ({len(entry['ranges'])} regions, "
                   f"{entry['points']} points): {entry['reason']}")
    stale = [entry for entry in entries if entry["points"] == 0]

    out.append("")
    out.append(f"Cover points: {len(cover_points)}")
    for file, line, name, count in sorted(cover_points):
        out.append(f"  {file}:{line} {name} hit {count}")

    out.append("")
    out.append(f"Covergroup bins: {len(bins)}")
    unhit_bins = []
    for name, file, line, count in bins:
        excluded = [entry for entry in bin_entries if fnmatch.fnmatchcase(name, entry["pattern"])]
        for entry in excluded:
            entry["bins"].append(name)
        note = f" excluded, {excluded[0]['where']}" if excluded else ""
        out.append(f"  {name} hit {count}{note}")
        if count == 0 and not excluded:
            unhit_bins.append(name)
    for entry in bin_entries:
        out.append(f"  exclusion {entry['pattern']} ({len(entry['bins'])} bins): {entry['reason']}")
    stale += [entry for entry in bin_entries if not entry["bins"]]

    out.append("")
    out.append(f"Largest uncovered areas (of {AREAS})")
    for area in uncovered_areas(line_status, branches, files)[:AREAS]:
        source = Path(area["file"]).read_text().splitlines()[area["first"] - 1].strip()
        out.append(f"  {area['file']}:{area['first']}-{area['last']} "
                   f"{area['lines']} lines, {area['branches']} branches: {source[:60]}")

    text = "\n".join(out) + "\n"
    Path(args.report).write_text(text)
    print(text, end="")

    if not total[1] or not total[3]:
        print("FAIL coverage: no line or branch point of the shipped RTL in the data")
        return 1
    if stale:
        for entry in stale:
            print(f"FAIL coverage: exclusion {entry['where']} matches no point")
        return 1
    names = {point[2] for point in cover_points} | {name for name, *_ in bins}
    missing = [known for known in args.known if not fnmatch.filter(names, known)]
    if missing:
        print(f"FAIL coverage: known-issue points not in the data: {' '.join(missing)}")
        return 1
    unhit = [point[2] for point in cover_points if point[3] == 0] + unhit_bins
    for known in args.known:
        matched = fnmatch.filter(unhit, known)
        for name in matched:
            print(f"KNOWN ISSUE: {name} was not hit, as listed in the README")
        if not matched:
            print(f"NOTE: {known} is hit now and can leave the known issues")
    unhit = [name for name in unhit
             if not any(fnmatch.fnmatchcase(name, known) for known in args.known)]
    for name in unhit:
        print(f"FAIL coverage: {name} was not hit and is not excluded")
    points_missed = len([name for name in unhit if name not in unhit_bins])
    bins_missed = len([name for name in unhit if name in unhit_bins])
    summary = (f"lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
               f"goal {args.goal:g}%, cover points {len(cover_points) - points_missed} "
               f"of {len(cover_points)} hit or known, covergroup bins "
               f"{len(bins) - bins_missed} of {len(bins)} hit, excluded or known")
    if line_figure < args.goal or branch_figure < args.goal or unhit:
        print(f"FAIL coverage: {summary}")
        return 1
    print(f"PASS coverage: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
