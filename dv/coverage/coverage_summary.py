#!/usr/bin/env python3
"""Line, branch and cover point summary of a merged Verilator coverage file."""

import argparse
import os
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")

# a whole line, every branch arm on it, both, or one arm
KINDS = ("line", "branch", "all", "if", "else", "cond_then", "cond_else")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = RECORD.match(text)
            if not match:
                sys.exit(f"coverage: {path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or ":" not in parts[0] or parts[1] not in KINDS \
                    or not parts[2] or not parts[3]:
                sys.exit(f"coverage: {path}:{number}: expected 'file:line | kind | source text | reason', "
                         f"kind one of {', '.join(KINDS)}")
            source, _, line = parts[0].rpartition(":")
            entries.append({"file": source, "line": int(line), "kind": parts[1], "text": parts[2],
                            "reason": parts[3], "where": f"{path}:{number}"})
    return entries


def locate(entry, root):
    """Line the exclusion applies to: its own number if the text is still there, else the one line holding the text."""
    try:
        with open(os.path.join(root, entry["file"]), encoding="utf-8") as source:
            lines = source.read().splitlines()
    except OSError:
        return None, "file not found"
    if 0 < entry["line"] <= len(lines) and entry["text"] in lines[entry["line"] - 1]:
        return entry["line"], None
    found = [index + 1 for index, text in enumerate(lines) if entry["text"] in text]
    if len(found) == 1:
        return found[0], None
    return None, "text not found" if not found else f"text on {len(found)} lines"


def module_of(point):
    """Module of a point without the suffix of its parameter specialization."""
    return point.get("page", "").split("/")[-1].split("__")[0]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--bind", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the list of missed points")
    parser.add_argument("--known-misses", help="cover points missed for a listed reason, 'module.name reason' lines")
    parser.add_argument("--tests", nargs="*", default=[], help="coverage files of single tests, to name the tests that hit each cover point")
    args = parser.parse_args()

    points = read_points(args.data)
    status = 0

    # merge the copies made for each module specialization
    merged = defaultdict(int)
    specialized = defaultdict(lambda: [0, 0])
    covers = defaultdict(int)
    for point in points:
        kind = point.get("t")
        source = point.get("f", "")
        if kind in ("line", "branch") and source.startswith(args.rtl):
            key = (kind, source, int(point["l"]), point.get("n", ""), point.get("o", ""))
            merged[key] += point["count"]
            specialized[kind][0] += point["count"] > 0
            specialized[kind][1] += 1
        elif kind == "user" and (source == args.bind or source.startswith(args.rtl)):
            covers[(source, module_of(point), point.get("o", ""))] += point["count"]
    if not merged:
        sys.exit(f"coverage: no line or branch points of {args.rtl} in {args.data}")

    # exclusions
    excluded = {}
    print("exclusions:")
    for entry in read_exclusions(args.exclusions):
        line, problem = locate(entry, args.root)
        if line is None:
            print(f"  STALE {entry['file']}:{entry['line']} ({problem}), not applied: {entry['reason']}")
            continue
        keys = [key for key in merged if key[1] == entry["file"] and key[2] == line
                and (entry["kind"] in (key[0], "all") or (key[0] == "branch" and key[4] == entry["kind"]))]
        hit = [key for key in keys if merged[key] > 0]
        print(f"  {entry['file']}:{line} {entry['kind']}, {len(keys)} points: {entry['reason']}")
        if not keys:
            print(f"    no {entry['kind']} point on that line, nothing excluded")
        if hit:
            print(f"    ERROR: {len(hit)} excluded points were hit, so the code is reachable")
            status = 1
        for key in keys:
            excluded[key] = entry
    print()

    # per file
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = []
    for key, count in sorted(merged.items(), key=lambda item: (item[0][1], item[0][2])):
        kind, source = key[0], key[1]
        if key in excluded:
            table[source]["excluded"] += 1
            continue
        table[source][kind][1] += 1
        if count:
            table[source][kind][0] += 1
        else:
            missed.append(key)
    total = {"line": [0, 0], "branch": [0, 0]}
    width = max(len(source) for source in table)
    print(f"{'file':<{width}}  {'line':>16}  {'branch':>16}  excluded")
    for source in sorted(table):
        row = table[source]
        cells = []
        for kind in ("line", "branch"):
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:>5}/{count:<5} {percent(hit, count):5.1f}%" if count else f"{'-':>16}")
        print(f"{source:<{width}}  {cells[0]:>16}  {cells[1]:>16}  {row['excluded']:>8}")
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    print(f"{'total':<{width}}  {total['line'][0]:>5}/{total['line'][1]:<5} {line_figure:5.1f}%"
          f"  {total['branch'][0]:>5}/{total['branch'][1]:<5} {branch_figure:5.1f}%  {len(excluded):>8}")
    for kind in ("line", "branch"):
        hit, count = specialized[kind]
        print(f"  {kind} points counted per module specialization, no exclusions: "
              f"{hit}/{count} {percent(hit, count):.1f}%")
    print()

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as listing:
            for kind, source, line, column, comment in missed:
                listing.write(f"{source}:{line} {kind} {comment} (column {column})\n")

    # cover points, and the tests that hit each
    hit_by = defaultdict(list)
    for path in args.tests:
        test = os.path.splitext(os.path.basename(path))[0]
        for point in read_points(path):
            if point.get("t") == "user" and point["count"] > 0:
                hit_by[(module_of(point), point.get("o", ""))].append(test)
    names = sorted(covers, key=lambda key: (key[1], key[2]))
    hit_names = [key for key in names if covers[key] > 0]
    missed_names = [key for key in names if covers[key] == 0]
    print(f"cover points: {len(hit_names)} of {len(names)} hit")
    for source, module, name in names:
        state = "hit " if covers[(source, module, name)] else "MISS"
        tests = sorted(set(hit_by[(module, name)]))
        print(f"  {state} {module}.{name} {covers[(source, module, name)]}" + (f" ({' '.join(tests)})" if tests else ""))
    if not names:
        print("  ERROR: no cover points in the data")
        status = 1
    print()

    print(f"coverage: line {line_figure:.1f}%, branch {branch_figure:.1f}% (target {args.target:.0f}%)")
    known = {}
    if args.known_misses:
        with open(args.known_misses) as listing:
            for line in listing:
                if line.strip() and not line.startswith("#"):
                    point, _, reason = line.strip().partition(" ")
                    known[point] = reason
    unexplained = []
    for _, module, name in missed_names:
        point = f"{module}.{name}"
        if point in known:
            print(f"coverage: known miss {point}: {known[point]}")
        else:
            unexplained.append(point)
    if unexplained:
        print("coverage: missed cover points: " + " ".join(unexplained))
    if line_figure < args.target or branch_figure < args.target or unexplained:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
