#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Draw lines with shuf, apply one operator per line to a copy, run the test."""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import mutant_equiv

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
KNOWN = os.path.join(ROOT, "dv", "mutants", "known.txt")
LONG_RUN_BENCHES = {"sch"}
# A known.txt line "ID proved equivalent [in MODULE] ..." names a proof to make again
PROVED = re.compile(r"^(M\d+)\s+proved equivalent(?:\s+in\s+(\w+))?")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver", "result"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=(?!=)", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<=[\s(])!(?=[a-z(])", ""),
    (r"\|(?![|=])", "&"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|full|empty|busy|stall|grant|take|accept|drain|last|first)\b")
# Reset polarity and loop headers give faults that say nothing about a test
LOOP = re.compile(r"^\s*for\s*\(")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|module|endmodule|logic\s|assert|\w+\s*:\s*assert)")


def candidate_lines(path):
    lines = []
    depth = 0
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            # Continuation lines of an assertion or cover macro belong to the check
            code = text.split("//")[0]
            if depth > 0 or "CTM_ASSERT" in text or "CTM_COVER" in text:
                depth += code.count("(") - code.count(")")
                depth = max(depth, 0)
                continue
            if SKIP.search(text) or LOOP.search(text) or "rst_ni" in text or "|->" in text \
                    or "|=>" in text:
                continue
            code = text.split("//")[0]
            for pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    lines.append((number, text.rstrip("\n")))
                    break
    return lines


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def shuf(items, seed):
    source = f"/tmp/ctm_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    data = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=data,
                         capture_output=True, text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n")
        handle.write("# the RTL, never to the product. Columns are tab separated.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in FIELDS})


def changed_lines(ref, rel):
    # Lines of rel added or changed since commit ref, from a zero-context diff
    diff = subprocess.run(["git", "diff", "-U0", ref, "--", rel], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(hunk.group(1)), int(hunk.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for spec in args.unit:
        unit, count, test = spec.split(":")
        count = int(count)
        files = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl", unit)) if f.endswith(".sv"))
        pool = {"control": [], "data": []}
        for name in files:
            rel = os.path.join("rtl", unit, name)
            fresh = changed_lines(args.since, rel) if args.since else None
            for number, text in candidate_lines(os.path.join(ROOT, rel)):
                if fresh is not None and number not in fresh:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                pool[kind].append(f"{rel}:{number}")
        want = {"control": (count + 1) // 2, "data": count // 2}
        for kind in ("control", "data"):
            picked = 0
            for entry in shuf(pool[kind], args.seed + next_id):
                if picked == want[kind]:
                    break
                rel, number = entry.rsplit(":", 1)
                if (rel, number) in taken:
                    continue
                with open(os.path.join(ROOT, rel)) as handle:
                    text = handle.read().splitlines()[int(number) - 1]
                new = mutate(text)
                if new is None or new == text:
                    continue
                rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": number,
                             "kind": kind, "old": text.strip(), "new": new.strip(), "test": test,
                             "result": "not run"})
                taken.add((rel, number))
                next_id += 1
                picked += 1
    write_table(rows)


def squeeze(text):
    return re.sub(r"\s+", "", text)


def run_one(row, build, proofs):
    outcome, cpu = run_test(row, build)
    proof_time = None
    if outcome == "survived" and not row["waiver"] and row["id"] in proofs:
        # A listed proof is made again on every run, so a stale one fails
        verdict, proof_time = mutant_equiv.prove(row, proofs[row["id"]],
                                                 build=os.path.join(build, "mutants"))
        outcome = "proved equivalent" if verdict == "equivalent" else "proof " + verdict
    return outcome, cpu, proof_time


def run_test(row, build):
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in ("rtl", "dv", "scripts", "lint", "syn", "Makefile"):
        source = os.path.join(ROOT, part)
        target = os.path.join(work, part)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("build*"))
        else:
            shutil.copy(source, target)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or squeeze(lines[index]) != squeeze(row["old"]):
        # A line moved by later edits is found again by its text when that text
        # occurs once in the file, then by its text with spaces ignored;
        # otherwise the line is gone.
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            matches = [number for number, text in enumerate(lines)
                       if squeeze(text) == squeeze(row["old"])]
        if len(matches) != 1:
            return "line gone", 0
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    listing = os.path.join(work, "test.list")
    with open(listing, "w") as handle:
        handle.write(row["test"].replace(",", " ") + "\n")
    # A unit bench's build takes most of its CPU time, so mutant benches
    # compile at -O0, except those whose run is longer than their build
    parts = row["test"].split(",")
    cflags = "-O1" if parts[0] == "unit" and parts[1] in LONG_RUN_BENCHES else "-O0"
    env = dict(os.environ, BUILD=os.path.join(work, "build"), TEST_BUILD_JOBS="2", TEST_SLOTS="1",
               UNIT_CFLAGS=cflags)
    result = subprocess.run([os.path.join(work, "scripts", "run_tests.sh"), listing],
                            cwd=work, env=env, capture_output=True, text=True)
    cpu = sum(int(match) for match in
              re.findall(r"^(?:PASS|FAIL|KNOWN|BUILD) .* (\d+) cpu", result.stdout, re.M))
    return judge(work, result), cpu


def judge(work, result):
    logs = os.path.join(work, "build", "logs")
    text = ""
    if os.path.isdir(logs):
        for name in os.listdir(logs):
            with open(os.path.join(logs, name), errors="replace") as handle:
                text += handle.read()
    # Only the testbench can kill: a failed check, an assertion or the
    # cycle watchdog. A build error or a wall-clock time-out decides nothing.
    if "%Error: Exiting due to" in text or "TIMEOUT after" in text:
        return "no build or time-out"
    if "TEST FAILED" in text or ("%Error" in text and "Assertion failed" in text):
        return "killed"
    # A fault that closes a combinational loop stops the simulation at run
    # time, after the build has passed, so the test fails on the fault itself
    if "%Error-DIDNOTCONVERGE" in text:
        return "killed"
    if result.returncode == 0:
        return "survived"
    return "no build or time-out"


def cost_rank(row, order):
    # Top-level tests build the whole design, and the unit tests follow their
    # place in the test list, which names the longest first
    words = row["test"].split(",")
    name = " ".join(words[:2]) if words[0] == "unit" else " ".join(words[:4])
    return (0 if words[0] == "top" else 1, order.get(name, len(order)))


def list_order():
    order = {}
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for text in handle:
            words = text.split()
            if not words or words[0].startswith("#"):
                continue
            name = " ".join(words[:2]) if words[0] == "unit" else " ".join(words[:4])
            order.setdefault(name, len(order))
    return order


def read_known():
    """Identifiers listed in known.txt, and the level of each listed proof."""
    known, proofs = set(), {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                if not line.strip() or line.startswith("#"):
                    continue
                known.add(line.split()[0])
                match = PROVED.match(line)
                if match:
                    proofs[match.group(1)] = match.group(2)
    return known, proofs


def run(args):
    rows = read_table()
    build = os.environ.get("BUILD", os.path.join(ROOT, "build"))
    chosen = [row for row in rows if not args.only or row["id"] in args.only]
    jobs = int(os.environ.get("MUTANT_JOBS", str(max(1, (os.cpu_count() or 2) // 2))))
    known, proofs = read_known()
    order = list_order()
    started = time.time()
    queue = sorted(chosen, key=lambda row: cost_rank(row, order))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        finished = dict(zip((row["id"] for row in queue),
                            pool.map(lambda row: run_one(row, build, proofs), queue)))

    # Result lines in table order
    counts = {"killed": 0, "proved": 0, "waived": 0, "listed": 0, "undecided": 0}
    unlisted = []
    cpu_total = 0
    for row in chosen:
        outcome, cpu, proof_time = finished[row["id"]]
        row["result"] = outcome
        cpu_total += cpu
        note = ""
        if outcome == "killed":
            counts["killed"] += 1
        elif outcome == "proved equivalent":
            counts["proved"] += 1
        elif outcome == "survived" and row["waiver"]:
            counts["waived"] += 1
            note = f" (waived: {row['waiver']})"
        elif outcome == "survived" and row["id"] in known:
            counts["listed"] += 1
            note = " (listed as a known issue)"
        elif outcome == "survived":
            unlisted.append(row["id"])
            note = " (not listed)"
        else:
            counts["undecided"] += 1
        if proof_time is not None:
            note += f", eqy {proof_time} s"
        print(f"{row['id']} {row['unit']:6s} {row['file']}:{row['line']} {outcome}{note}, "
              f"{cpu} cpu")
    outcome_by_id = {row["id"]: row["result"] for row in chosen}
    current = read_table()
    for row in current:
        row["result"] = outcome_by_id.get(row["id"], row["result"])
    write_table(current)

    waivers = sum(1 for row in current if row["waiver"])
    print(f"mutants: {len(chosen)} of the table's {len(current)} rows run in "
          f"{time.time() - started:.0f} s with {jobs} at once, {cpu_total} CPU seconds")
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['listed']} survived (listed), "
          f"{counts['undecided']} not decided, {len(current)} in the table")
    if unlisted:
        print(f"mutants: survived and not listed: {', '.join(unlisted)}")
    if waivers > 2:
        print(f"mutants: {waivers} rows of the table are waived, at most two may be")
    return 0 if not unlisted and counts["undecided"] == 0 and waivers <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--since", help="draw only lines changed since this commit")
    draw_parser.add_argument("unit", nargs="+", help="unit:count:test (test as a list line with commas)")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("only", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
