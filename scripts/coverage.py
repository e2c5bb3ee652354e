#!/usr/bin/env python3

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
COVER_LABEL = re.compile(r"(\w+)\s*:\s*cover\s+property\b")


# COVERAGE DATA

def read_points(path):
    """Points of a merged .dat, with the counts of all instances added up."""
    points = collections.Counter()
    with open(path, encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            fields.pop("h", None)
            fields.pop("page", None)
            points[tuple(sorted(fields.items()))] += int(count)
    return points


def lines_of(point):
    lines = {int(point["l"])}
    for part in point.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# EXCLUSIONS
# Verilator drops every point between its coverage_off and coverage_on pragmas; the comment
# lines right above coverage_off give the reason.

PRAGMA_OFF = re.compile(r"^\s*//\s*verilator\s+coverage_off\b")
PRAGMA_ON = re.compile(r"^\s*//\s*verilator\s+coverage_on\b")
COMMENT = re.compile(r"^\s*//\s?(.*)$")


def read_exclusions(root):
    exclusions = []
    problems = []
    for path in sorted(glob.glob(os.path.join(root, "**", "*.sv"), recursive=True)):
        with open(path) as source:
            lines = source.read().splitlines()
        start = None
        reason = ""
        for number, text in enumerate(lines, 1):
            if PRAGMA_OFF.match(text):
                if start is not None:
                    problems.append(f"{path}:{number}: coverage_off inside the region from {start}")
                start = number
                above = []
                for previous in reversed(lines[:number - 1]):
                    comment = COMMENT.match(previous)
                    if not comment or PRAGMA_ON.match(previous):
                        break
                    above.insert(0, comment.group(1).strip())
                reason = " ".join(above)
                if not reason:
                    problems.append(f"{path}:{number}: coverage_off without a reason above it")
            elif PRAGMA_ON.match(text):
                if start is None:
                    problems.append(f"{path}:{number}: coverage_on without coverage_off")
                    continue
                exclusions.append((path, start + 1, number - 1, reason))
                start = None
        if start is not None:
            problems.append(f"{path}:{start}: coverage_off without coverage_on")
    return exclusions, problems


def excluded(exclusions, source, line):
    return any(path == source and first <= line <= last for path, first, last, _ in exclusions)


# ATTRIBUTION

def unit_of(source):
    if not source.startswith("rtl/") or source.startswith("rtl/macros/"):
        return None
    parts = source.split("/")
    if len(parts) == 2:
        return "lib" if parts[1] == "hfh_pkg.sv" else "top"
    return "lib" if parts[1] == "lib" else parts[1]


def missed_ranges(lines):
    """Runs of missed lines, merged across lines that carry no coverage point."""
    runs = []
    current = None
    for line in sorted(lines):
        if lines[line]:
            current = None
        elif current:
            current[1] = line
            current[2] += 1
        else:
            current = [line, line, 1]
            runs.append(current)
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# REPORT

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--sources", required=True)
    parser.add_argument("--covers", required=True)
    args = parser.parse_args()

    units = args.units.split()
    found = sorted(glob.glob(os.path.join(args.dir, "dat", "*.dat")))
    runs = [path for path in found if not path.endswith(".census.dat")]
    censuses = [path for path in found if path.endswith(".census.dat")]
    merged = os.path.join(args.dir, "merged.dat")
    failures = []

    # Merge and annotate with the standard tool
    if runs:
        subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.dir, "annotated"),
                        "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--write-info",
                        os.path.join(args.dir, "merged.info"), merged], check=True)
        points = read_points(merged)
    else:
        points = collections.Counter()
        failures.append("no test run wrote coverage data")

    # A census run only names the points of a unit that has no passing run, so none counts as hit
    for census in censuses:
        for key in read_points(census):
            points[key] += 0

    exclusions, problems = read_exclusions(args.sources)
    failures += problems

    # Lines and branch arms per file
    file_lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed_arms = []
    stale_points = set()
    user = collections.Counter()
    for key, count in points.items():
        point = dict(key)
        source = point.get("f", "")
        if point.get("t") == "user":
            user[point["o"]] += count
            continue
        unit = unit_of(source)
        if unit is None or point.get("t") not in ("line", "branch"):
            continue
        # A build older than its sources can still hold points inside a region
        if excluded(exclusions, source, int(point["l"])):
            stale_points.add((source, int(point["l"])))
            continue
        for line in lines_of(point):
            if not excluded(exclusions, source, line):
                file_lines[source][line] = file_lines[source].get(line, 0) + count
        if point.get("o") != "block":
            branches[source][0] += 1
            branches[source][1] += count > 0
            if not count:
                missed_arms.append((source, int(point["l"]), point["o"]))

    # Per-unit figures
    rows = collections.OrderedDict((unit, [0, 0, 0, 0]) for unit in units + ["lib"])
    for source, lines in file_lines.items():
        row = rows.setdefault(unit_of(source), [0, 0, 0, 0])
        row[0] += len(lines)
        row[1] += sum(1 for count in lines.values() if count)
    for source, (total, hit) in branches.items():
        row = rows.setdefault(unit_of(source), [0, 0, 0, 0])
        row[2] += total
        row[3] += hit

    # Cover points named in the bind modules
    expected = collections.OrderedDict()
    for path in sorted(glob.glob(os.path.join(args.covers, "*.sv"))):
        for name in COVER_LABEL.findall(open(path).read()):
            expected[name] = os.path.basename(path)
    cover_rows = collections.defaultdict(lambda: [0, 0])
    for name, path in expected.items():
        unit = path.replace("_cover.sv", "")
        cover_rows[unit][0] += 1
        cover_rows[unit][1] += user.get(name, 0) > 0

    status = {}
    for unit in units + ["top"]:
        path = os.path.join(args.dir, "status", unit)
        status[unit] = open(path).read().strip() if os.path.exists(path) else "not run"

    report = []
    report.append(f"{'unit':<10} {'tests':<22} {'lines':>16} {'branches':>16} {'covers':>8}")
    totals = [0, 0, 0, 0]
    for unit, (lines, lines_hit, arms, arms_hit) in rows.items():
        totals = [a + b for a, b in zip(totals, (lines, lines_hit, arms, arms_hit))]
        covers = cover_rows.get(unit, [0, 0])
        flag = "" if percent(lines_hit, lines) >= TARGET and percent(arms_hit, arms) >= TARGET \
            else "  below target"
        report.append(
            f"{unit:<10} {status.get(unit, '-'):<22} "
            f"{lines_hit:>5}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
            f"{arms_hit:>5}/{arms:<5} {percent(arms_hit, arms):5.1f}% "
            f"{covers[1]:>3}/{covers[0]:<3}{flag}")
    line_total = percent(totals[1], totals[0])
    branch_total = percent(totals[3], totals[2])
    report.append(f"{'total':<10} {'':<22} {totals[1]:>5}/{totals[0]:<5} {line_total:5.1f}% "
                  f"{totals[3]:>5}/{totals[2]:<5} {branch_total:5.1f}% "
                  f"{sum(hit for _, hit in cover_rows.values()):>3}/{len(expected):<3}")
    report.append(f"top-level suite: {status['top']}")

    # Cover points
    report.append("")
    missed = [name for name in expected if user.get(name, 0) == 0]
    for name in expected:
        state = "not built" if name not in user else f"{user[name]}"
        report.append(f"  {name:<40} {state}")

    # Exclusions
    report.append("")
    report.append(f"exclusions ({len(exclusions)}):")
    for path, first, last, reason in exclusions:
        report.append(f"  {path}:{first}-{last} {reason}")
    if stale_points:
        report.append(f"  {len(stale_points)} points of builds older than their pragmas were dropped "
                      "as excluded")

    # Uncovered areas, largest first
    areas = []
    for source, lines in sorted(file_lines.items()):
        for first, last, size in missed_ranges(lines):
            areas.append((size, source, first, last))
    with open(os.path.join(args.dir, "uncovered.txt"), "w") as listing:
        for size, source, first, last in sorted(areas, key=lambda area: (-area[0], area[1])):
            listing.write(f"{source}:{first}-{last} {size} lines\n")
        for source, line, arm in sorted(set(missed_arms)):
            listing.write(f"{source}:{line} {arm} arm never taken\n")
    report.append("")
    report.append("largest uncovered areas per unit (all in uncovered.txt):")
    for unit in rows:
        mine = sorted((area for area in areas if unit_of(area[1]) == unit),
                      key=lambda area: -area[0])[:3]
        if mine:
            report.append(f"  {unit}: " + ", ".join(
                f"{source.split('/')[-1]}:{first}-{last}" for _, source, first, last in mine))

    # Verdict
    if line_total < TARGET or branch_total < TARGET:
        failures.append(f"RTL coverage {line_total:.1f}% of lines and {branch_total:.1f}% of "
                        f"branches, target {TARGET:.0f}%")
    if missed:
        failures.append(f"{len(missed)} of {len(expected)} cover points never hit")
    for unit, text in status.items():
        if not text.startswith("pass") and not (unit == "top" and text == "not built"):
            failures.append(f"{unit}: {text}")

    text = "\n".join(report)
    with open(os.path.join(args.dir, "report.txt"), "w") as out:
        out.write(text + "\n")
    print(text)
    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
