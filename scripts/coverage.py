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

def read_exclusions(path):
    ranges = collections.defaultdict(list)
    problems = []
    if not os.path.exists(path):
        return ranges, problems
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
                problems.append(f"{path}:{number}: expected file, line range and reason")
                continue
            if not os.path.exists(parts[0]):
                problems.append(f"{path}:{number}: {parts[0]} does not exist")
                continue
            first, _, last = parts[1].partition("-")
            ranges[parts[0]].append((int(first), int(last or first), parts[2]))
    return ranges, problems


def excluded(ranges, source, line, used=None):
    for first, last, reason in ranges.get(source, ()):
        if first <= line <= last:
            if used is not None:
                used.add((source, first, last))
            return True
    return False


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
    parser.add_argument("--exclusions", required=True)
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

    ranges, problems = read_exclusions(args.exclusions)
    failures += problems

    # Lines and branch arms per file
    file_lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    missed_arms = []
    used = set()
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
        for line in lines_of(point):
            if not excluded(ranges, source, line, used):
                file_lines[source][line] = file_lines[source].get(line, 0) + count
        if point.get("o") != "block" and not excluded(ranges, source, int(point["l"])):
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
    for source, entries in ranges.items():
        for first, last, _ in entries:
            if (source, first, last) not in used:
                failures.append(f"exclusion {source} {first}-{last} matches no coverage point")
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
