#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, or run every row of it against its test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("le-to-lt", r"<=(?!\s*[^;]*;\s*$)", "<"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|hole|grant|full|empty)\b|&&|\|\||==|!=")
SKIP = re.compile(r"^\s*(//|\*|/\*|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|"
                  r"genvar|function|assert|assume|cover|else\s*\$|for\s*\()")
RESET = re.compile(r"\brst_n\b")


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as table:
        for text in table:
            if text.startswith("#") or not text.strip() or text.startswith("id\t"):
                continue
            fields = text.rstrip("\n").split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as table:
        table.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[name]) for name in COLUMNS) + "\n")


def candidates(unit):
    found = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        in_assertions = False
        with open(path) as source:
            for number, text in enumerate(source, 1):
                if "ASSERTIONS" in text:
                    in_assertions = True
                if in_assertions or SKIP.match(text) or RESET.search(text) or not text.strip():
                    continue
                code = text.split("//")[0]
                for operator, pattern, _ in OPERATORS:
                    if mutate(code, operator) is not None:
                        kind = "control" if CONTROL.search(code) else "data"
                        found.append(f"{path}:{number}:{kind}")
                        break
    return found


def outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def mutate(text, operator):
    for name, pattern, replacement in OPERATORS:
        if name == operator:
            code, sep, comment = text.partition("//")
            for found in re.finditer(pattern, code):
                if outside_brackets(code, found.start()):
                    changed = code[:found.start()] + replacement + code[found.end():]
                    return changed + sep + comment
    return None


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.unit) if tuple(entry.split(":")[:2]) not in taken]
    drawn = []
    for kind, count in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        lines = "\n".join(entry for entry in pool if entry.endswith(":" + kind))
        shuffled = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=/dev/zero"] if args.seed is None else
            ["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.seed})"],
            input=lines, capture_output=True, text=True, check=True).stdout.split()
        drawn += shuffled
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for entry in drawn:
        path, number, kind = entry.split(":")
        with open(path) as source:
            text = source.readlines()[int(number) - 1].rstrip("\n")
        for operator, pattern, _ in OPERATORS:
            new = mutate(text, operator)
            if new is not None:
                rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number, "class": kind,
                             "operator": operator, "old": text.strip(), "new": new.strip(),
                             "test": f"unit-{args.unit}", "waiver": ""})
                next_id += 1
                break
    write_table(rows)
    print(f"drew {len(drawn)} rows for {args.unit}")


def run_one(row, root, timeout):
    copy = os.path.join(root, f"m{row['id']}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as source:
        lines = source.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved: take the nearest line with the same text, or call it gone
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row, "line-gone"
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as source:
        source.writelines(lines)
    try:
        result = subprocess.run(["make", "-C", copy, row["test"], "SEEDS=1", "JOBS=1", "CXX_OPT=-O0"],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    if not os.path.exists(os.path.join(copy, "build", "unit", row["test"][len("unit-"):], "sim")):
        return row, "no-build"
    return row, ("survived" if result.returncode == 0 else "killed")


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: table empty, no unit has joined yet")
        return 0
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    root = os.path.abspath("build/mutants")
    os.makedirs(root, exist_ok=True)
    failed = 0
    waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, root, args.timeout), rows))
    for row, outcome in results:
        note = ""
        if outcome != "killed":
            if row["waiver"] and outcome == "survived":
                waived += 1
                note = f" (waived: {row['waiver']})"
            else:
                failed += 1
        print(f"mutant {row['id']:>3} {row['unit']:<10} {row['operator']:<14} {outcome}{note}")
    if waived > 2:
        print("mutants: more than two waivers")
        failed += 1
    print(f"mutants: {len(rows)} rows, {failed} not killed and not waived")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", default=None)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--ids", default="", help="comma-separated rows to run, all when empty")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
