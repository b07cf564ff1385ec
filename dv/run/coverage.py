#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover point figures against targets
# =============================================================================

import argparse
import collections
import os
import re
import sys

# Verilator marks if, else and ?: arms as branch points, and case items and
# else-if arms as line points. All of them count as branches here.
DECISION_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
SCOPES = {"line", "function"} | DECISION_ARMS


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def design_files(list_path):
    files = []
    with open(list_path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith(("-", "+")):
                sys.exit(f"{list_path}: option not supported: {line}")
            files.append(line)
    return files


def source_lines(path):
    with open(path, errors="replace") as handle:
        return [line.split("//", 1)[0].strip() for line in handle]


def line_text(text, number):
    return text[number - 1] if 0 < number <= len(text) else "(past the end of the file)"


def read_exclusions(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t")]
            if len(fields) != 4 or not all(fields):
                sys.exit(f"{path}:{number}: expected file, source text, scope and reason")
            if fields[2] not in SCOPES:
                sys.exit(f"{path}:{number}: scope must be one of {', '.join(sorted(SCOPES))}")
            rows.append(
                {"file": fields[0], "text": fields[1], "scope": fields[2], "reason": fields[3],
                 "row": number}
            )
    return rows


def read_database(path):
    """Points of a coverage database. A point counts once however many
    instances or parameter sets share it, and is hit when any of them is."""
    points = collections.OrderedDict()
    with open(path, errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, count = raw[3:].rstrip().rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            place = (
                os.path.normpath(fields.get("f", "?")),
                int(fields.get("l", 0)),
                int(fields.get("n", 0)),
                fields.get("t", ""),
                fields.get("o", ""),
            )
            entry = points.setdefault(place, {"count": 0, "instances": 0,
                                              "span": fields.get("S", "")})
            entry["count"] += int(count)
            entry["instances"] += 1
    return points


def span_lines(line, span):
    """Source lines that a point stands for: its span, else its own line."""
    if not span:
        return [line]
    numbers = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def excluded_places(rows, files, problems):
    """Map of (file, line) to the arms it excludes (None for all) and its row.
    Rows match by source text, so they follow a line that moves."""
    places = {}
    for row in rows:
        if row["file"] not in files:
            problems.append(f"exclusion row {row['row']}: {row['file']} is not a design file")
            continue
        text = source_lines(row["file"])
        matches = [number for number, code in enumerate(text, 1) if code == row["text"]]
        if not matches:
            problems.append(f"exclusion row {row['row']}: text not found in {row['file']}")
        for number in matches:
            if row["scope"] == "function":
                last = number
                while last < len(text) and not re.match(r"endfunction\b", text[last - 1]):
                    last += 1
                for inner in range(number, last + 1):
                    places[(row["file"], inner)] = (None, row)
            elif row["scope"] == "line":
                places[(row["file"], number)] = (None, row)
            else:
                places[(row["file"], number)] = (row["scope"], row)
    return places


def is_excluded(places, path, line, arm):
    found = places.get((path, line))
    return found is not None and found[0] in (None, arm)


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--skip-list", action="append", default=[],
                        help="file list whose files are left out, counted with another block")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", required=True, help="file for the uncovered points")
    args = parser.parse_args()

    skipped = {path for skip in args.skip_list for path in design_files(skip)}
    files = [path for path in design_files(args.list) if path not in skipped]
    points = read_database(args.dat)
    problems = []
    places = excluded_places(read_exclusions(args.exclusions), files, problems)

    # Lines are hit when any point that spans them is hit, branches one by one
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    dropped = collections.Counter()
    covers = []
    for (path, line, column, kind, arm), entry in points.items():
        if kind == "user":
            covers.append((path, line, arm, entry["count"], entry["instances"]))
            continue
        if kind not in ("line", "branch") or path not in files:
            continue
        if is_excluded(places, path, line, arm):
            dropped[path] += 1
            continue
        if kind == "branch" or arm in DECISION_ARMS:
            branches[path].append((line, arm, entry["count"]))
        for number in span_lines(line, entry["span"]):
            lines[path][number] = max(lines[path].get(number, 0), entry["count"])

    table = []
    uncovered = []
    for path in files:
        text = source_lines(path)
        line_counts = lines.get(path, {})
        line_hit = sum(1 for count in line_counts.values() if count > 0)
        branch_hit = sum(1 for _, _, count in branches[path] if count > 0)
        table.append((path, line_hit, len(line_counts), branch_hit, len(branches[path]),
                      dropped[path]))
        for number, count in sorted(line_counts.items()):
            if count == 0:
                uncovered.append(f"{path}:{number}: line: {line_text(text, number)}")
        for number, arm, count in sorted(branches[path]):
            if count == 0:
                uncovered.append(f"{path}:{number}: {arm} arm: {line_text(text, number)}")

    # Report
    totals = [sum(row[index] for row in table) for index in range(1, 6)]
    print(f"{'File':30} {'Lines':>17} {'Branches':>17} {'Excluded':>9}")
    for path, line_hit, line_total, branch_hit, branch_total, count in table:
        if line_total + branch_total + count == 0:
            print(f"{path:30} {'no points':>17}")
            continue
        print(
            f"{path:30} {percent(line_hit, line_total):6.1f} % {line_hit:4}/{line_total:<4}"
            f" {percent(branch_hit, branch_total):6.1f} % {branch_hit:4}/{branch_total:<4}"
            f" {count:9}"
        )
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    print(
        f"{'Total':30} {line_figure:6.1f} % {totals[0]:4}/{totals[1]:<4}"
        f" {branch_figure:6.1f} % {totals[2]:4}/{totals[3]:<4} {totals[4]:9}"
    )

    ranked = sorted(
        (row for row in table if row[2] + row[4]),
        key=lambda row: percent(row[1] + row[3], row[2] + row[4]),
    )[:5]
    print("Lowest files: " + ", ".join(
        f"{row[0]} ({percent(row[1] + row[3], row[2] + row[4]):.1f} %)" for row in ranked))

    with open(args.uncovered, "w") as handle:
        handle.write("\n".join(uncovered) + ("\n" if uncovered else ""))
    print(f"{len(uncovered)} uncovered lines and arms, listed in {args.uncovered}")

    print("Cover points (hits summed over instances):")
    missed = []
    for path, line, name, count, instances in covers:
        print(f"  {count:10}  {path}:{line} {name} ({instances} instances)")
        if count == 0:
            missed.append(f"{path}:{line} {name}")

    if not covers:
        problems.append("no cover point in the coverage database")
    if totals[1] == 0:
        problems.append("no design file in the coverage database")
    if line_figure < args.target:
        problems.append(f"line coverage {line_figure:.1f} % is below {args.target:.0f} %")
    if branch_figure < args.target:
        problems.append(f"branch coverage {branch_figure:.1f} % is below {args.target:.0f} %")
    for point in missed:
        problems.append(f"cover point never hit: {point}")

    for problem in problems:
        print(f"FAIL   {problem}")
    print(f"coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
          f"{len(covers) - len(missed)} of {len(covers)} cover points hit")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
