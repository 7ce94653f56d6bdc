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
    return points, info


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
    parser.add_argument("--logs", required=True)
    parser.add_argument("--missed", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    points, info = read_points(args.data, args.root)
    rules = read_exclusions(args.exclusions)

    line_hits = collections.defaultdict(int)
    branch_hits = {}
    covers = collections.defaultdict(int)
    excluded_lines = set()
    for key, count in points.items():
        source, line, _, kind, name = key
        if not source.startswith("rtl/"):
            continue
        if kind == "user":
            covers[(source, line, name)] += count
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

    units = sorted({source.split("/")[1] for source, _ in line_hits})
    table = {unit: [0, 0, 0, 0, 0] for unit in units}
    for (source, _), count in line_hits.items():
        row = table[source.split("/")[1]]
        row[1] += 1
        row[0] += count > 0
    for (source, *_), count in branch_hits.items():
        row = table.setdefault(source.split("/")[1], [0, 0, 0, 0, 0])
        row[3] += 1
        row[2] += count > 0
    for source, _ in excluded_lines:
        table.setdefault(source.split("/")[1], [0, 0, 0, 0, 0])[4] += 1

    print("Coverage by unit (source lines in procedural code; branches are if/else, case and ?: arms)")
    print(f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excl':>6}")
    for unit in sorted(table):
        line_hit, line_total, branch_hit, branch_total, skipped = table[unit]
        print(f"rtl/{unit:<6} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f}"
              f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>6.1f}"
              f" {skipped:>6}")
    line_hit = sum(row[0] for row in table.values())
    line_total = sum(row[1] for row in table.values())
    branch_hit = sum(row[2] for row in table.values())
    branch_total = sum(row[3] for row in table.values())
    print(f"{'total':<10} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f}"
          f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>6.1f}")

    print()
    print("Exclusions")
    for rule in rules:
        state = "" if rule["used"] else "  (matches nothing)"
        span = f":{rule['span'][0]}-{rule['span'][1]}" if rule["span"] else ""
        print(f"  {rule['pattern']}{span}{state}")

    print()
    print("Cover points")
    cover_hit = 0
    cover_total = 0
    for (source, line, name), count in sorted(covers.items()):
        cover_total += 1
        cover_hit += count > 0
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name} ({source}:{line})")
    for name, count in sorted(read_counters(args.logs).items()):
        cover_total += 1
        cover_hit += count > 0
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name}")

    with open(args.missed, "w", encoding="utf-8") as handle:
        for (source, number), count in sorted(line_hits.items()):
            if count == 0:
                handle.write(f"line   {source}:{number}\n")
        for (source, line, _, kind, name), count in sorted(branch_hits.items()):
            if count == 0:
                handle.write(f"branch {source}:{line} {name}\n")

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print()
    print(f"coverage: line {line_percent:.1f}%, branch {branch_percent:.1f}%, "
          f"cover points {cover_hit} of {cover_total} (target {args.target:.0f}%)")
    # A cover point listed in known.txt is a known issue: it is reported as
    # missed and does not fail the run. Any other miss fails it.
    known_path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known.txt")
    known = set()
    if os.path.exists(known_path):
        with open(known_path, encoding="utf-8") as handle:
            known = {line.split()[0] for line in handle
                     if line.strip() and not line.startswith("#")}
    missed = [name for (_, _, name), count in covers.items() if count == 0]
    missed += [name for name, count in read_counters(args.logs).items() if count == 0]
    unlisted = [name for name in missed if name not in known]
    if missed:
        print(f"coverage: missed cover points listed as known issues: "
              f"{', '.join(sorted(set(missed) - set(unlisted))) or 'none'}")
    met = (line_percent >= args.target and branch_percent >= args.target and not unlisted)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
