#!/usr/bin/env python3
# =============================================================================
# summarize.py : per-unit coverage table from merged Verilator data
# =============================================================================
import argparse
import collections
import fnmatch
import os
import re
import sys


# -----------------------------------------------------------------------------
# Data file
# -----------------------------------------------------------------------------
def read_points(path, root):
    points = collections.defaultdict(int)
    info = {}
    scopes = set()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text.rstrip("\n").rsplit(" ", 1)
            fields = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            source = os.path.normpath(os.path.join(root, fields.get("f", "")))
            source = os.path.relpath(source, root)
            key = (source, int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("t", ""), fields.get("o", ""))
            points[key] += int(count)
            info[key] = fields
            if source.startswith("rtl/"):
                scopes.add(fields.get("h", ""))
    return points, info, scopes


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                sys.exit(f"{path}:{number}: exclusion without a reason")
            target = parts[0]
            span = None
            if ":" in target:
                target, lines = target.split(":", 1)
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            rules.append({"pattern": target, "span": span, "reason": parts[1],
                          "where": f"{path}:{number}", "used": 0})
    return rules


def excluded(rules, source, line):
    for rule in rules:
        if not fnmatch.fnmatch(source, rule["pattern"]):
            continue
        if rule["span"] and not rule["span"][0] <= line <= rule["span"][1]:
            continue
        rule["used"] += 1
        return True
    return False


# -----------------------------------------------------------------------------
# Required units, counters and cover points
# -----------------------------------------------------------------------------
def read_required(path):
    units = set()
    scopes = set()
    counters = set()
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            kind, _, name = text.partition(" ")
            if kind == "unit":
                units.add(name.strip())
            elif kind == "scope":
                scopes.add(name.strip())
            elif kind == "counter":
                counters.add(name.strip())
            else:
                sys.exit(f"{path}:{number}: unknown entry {kind}")
    return units, scopes, counters


def scan_covers(root):
    found = {}
    pattern = re.compile(r"`CTM_COVER\(\s*(\w+)")
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        for name in sorted(names):
            if not name.endswith((".sv", ".svh")):
                continue
            path = os.path.join(folder, name)
            with open(path, encoding="utf-8", errors="replace") as handle:
                for number, text in enumerate(handle, 1):
                    match = pattern.search(text)
                    if match:
                        found[(os.path.relpath(path, root), match.group(1))] = number
    return found


# -----------------------------------------------------------------------------
# Testbench counters from passing logs
# -----------------------------------------------------------------------------
def read_counters(logs):
    counters = {}
    for name in sorted(os.listdir(logs)):
        if not name.endswith(".log"):
            continue
        verdict = os.path.join(logs, name[:-4] + ".verdict")
        if not os.path.exists(verdict) or not open(verdict).read().startswith("PASS"):
            continue
        test = name[:-4]
        for text in open(os.path.join(logs, name), errors="replace"):
            match = re.match(r"^coverage: (.+?)\s+(\d+) clocks$", text.strip())
            if match:
                counters[f"{test}: {match.group(1)}"] = int(match.group(2))
            match = re.match(r"^race coverage: (.*)$", text.strip())
            if match:
                for item in match.group(1).split(","):
                    label, _, value = item.strip().rpartition(" ")
                    counters[f"{test}: {label}"] = int(value)
    return counters


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--required", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--missed", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    points, info, scopes = read_points(args.data, args.root)
    rules = read_exclusions(args.exclusions)
    required_units, required_scopes, required_counters = read_required(args.required)
    rtl_covers = scan_covers(args.root)
    counters = read_counters(args.logs)

    # Sort the data
    line_hits = collections.defaultdict(int)
    branch_hits = {}
    covers = collections.defaultdict(int)
    cover_lines = {}
    excluded_lines = set()
    for key, count in points.items():
        source, line, _, kind, name = key
        if not source.startswith("rtl/"):
            continue
        if kind == "user":
            covers[(source, name)] += count
            cover_lines[(source, name)] = line
            continue
        if kind == "line":
            for number in span_lines(info[key].get("S", str(line))):
                if excluded(rules, source, number):
                    excluded_lines.add((source, number))
                    continue
                line_hits[(source, number)] += count
        if kind == "branch" or (kind == "line" and name == "case"):
            if excluded(rules, source, line):
                continue
            branch_hits[key] = count

    # Tables by unit and by file
    units = collections.defaultdict(lambda: [0] * 7)
    files = collections.defaultdict(lambda: [0] * 7)
    for (source, _), count in line_hits.items():
        for row in (units[source.split("/")[1]], files[source]):
            row[1] += 1
            row[0] += count > 0
    for (source, *_), count in branch_hits.items():
        for row in (units[source.split("/")[1]], files[source]):
            row[3] += 1
            row[2] += count > 0
    for (source, name), line in rtl_covers.items():
        count = covers.get((source, name), 0)
        for row in (units[source.split("/")[1]], files[source]):
            row[5] += 1
            row[4] += count > 0
    for source, _ in excluded_lines:
        units[source.split("/")[1]][6] += 1
        files[source][6] += 1

    def print_table(title, width, rows):
        print(title)
        print(f"{'':<{width}} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"
              f" {'covers':>9} {'excl':>6}")
        for name in sorted(rows):
            line_hit, line_total, branch_hit, branch_total, cover_hit, cover_total, skipped = rows[name]
            cover_text = f"{cover_hit}/{cover_total}" if cover_total else "-"
            print(f"{name:<{width}} {line_hit:>6}/{line_total:<6}"
                  f" {percent(line_hit, line_total):>6.1f}"
                  f" {branch_hit:>6}/{branch_total:<6}"
                  f" {percent(branch_hit, branch_total):>6.1f}"
                  f" {cover_text:>9} {skipped:>6}")

    print_table("Coverage by unit (source lines in procedural code; branches are if/else, "
                "case and ?: arms)", 10, {f"rtl/{unit}": row for unit, row in units.items()})
    line_hit = sum(row[0] for row in units.values())
    line_total = sum(row[1] for row in units.values())
    branch_hit = sum(row[2] for row in units.values())
    branch_total = sum(row[3] for row in units.values())
    print(f"{'total':<10} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f}"
          f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>6.1f}")
    print()
    print_table("Coverage by file", 34, files)

    print()
    print("Exclusions")
    for rule in rules:
        state = "" if rule["used"] else "  (matches nothing)"
        span = f":{rule['span'][0]}-{rule['span'][1]}" if rule["span"] else ""
        print(f"  {rule['pattern']}{span}{state}")

    # Cover points
    print()
    print("Cover points")
    cover_hit = 0
    cover_total = 0
    missed = []
    absent = []
    for (source, name), line in sorted(rtl_covers.items()):
        cover_total += 1
        if (source, name) not in covers:
            absent.append(f"{name} ({source}:{line})")
            print(f"  {'NONE':<4} {'-':>10}  {name} ({source}:{line})")
            continue
        count = covers[(source, name)]
        cover_hit += count > 0
        if not count:
            missed.append(name)
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name} ({source}:{line})")
    for (source, name), count in sorted(covers.items()):
        if (source, name) not in rtl_covers:
            print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name} "
                  f"({source}:{cover_lines[(source, name)]}, not found in the source)")
    for name in sorted(required_counters - set(counters)):
        cover_total += 1
        absent.append(name)
        print(f"  {'NONE':<4} {'-':>10}  {name}")
    for name, count in sorted(counters.items()):
        cover_total += 1
        cover_hit += count > 0
        if not count:
            missed.append(name)
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name}")

    with open(args.missed, "w", encoding="utf-8") as handle:
        for (source, number), count in sorted(line_hits.items()):
            if count == 0:
                handle.write(f"line   {source}:{number}\n")
        for (source, line, _, kind, name), count in sorted(branch_hits.items()):
            if count == 0:
                handle.write(f"branch {source}:{line} {name}\n")

    # Verdict
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print()
    print(f"coverage: line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
          f"cover points {cover_hit} of {cover_total} (target {args.target:.0f}%)")

    # A cover point listed in known.txt is a known issue. It is reported as
    # missed and does not fail the run. Any other miss fails it.
    known_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known.txt")
    known = set()
    if os.path.exists(known_path):
        with open(known_path, encoding="utf-8") as handle:
            known = {line.split()[0] for line in handle
                     if line.strip() and not line.startswith("#")}
    unlisted = sorted(set(name for name in missed if name not in known))
    if missed:
        print(f"coverage: missed cover points listed as known issues: "
              f"{', '.join(sorted(set(missed) - set(unlisted))) or 'none'}")
    if unlisted:
        print(f"coverage: missed cover points not listed: {', '.join(unlisted)}")
    missing_units = sorted(required_units - set(units))
    if missing_units:
        print(f"coverage: units without data: {', '.join(missing_units)}")
    missing_scopes = sorted(scope for scope in required_scopes
                            if not any(name.startswith(scope + ".") for name in scopes))
    if missing_scopes:
        print(f"coverage: design scopes without data: {', '.join(missing_scopes)}")
    extra_units = sorted(set(units) - required_units)
    if extra_units:
        print(f"coverage: units not in the required list: {', '.join(extra_units)}")
    if absent:
        print(f"coverage: cover points without data: {', '.join(absent)}")
    met = (line_percent >= args.target and branch_percent >= args.target and not unlisted
           and not missing_units and not missing_scopes and not extra_units and not absent)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
