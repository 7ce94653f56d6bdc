#!/usr/bin/env python3
# =============================================================================
# report.py : per-unit area, macros and worst paths from make synth
# =============================================================================

import os
import re
import sys
from collections import defaultdict
from functools import lru_cache
from pathlib import Path

PERIOD_PS = 2604.0
WORST_PER_UNIT = 3
TOPS = {"d": "ctm_top_d", "s": "ctm_top_s", "pnr": "ctm_top_d"}

# Flops, latches and clock gates of the ASAP7 sequential library
SEQUENTIAL = ("DFF", "SDF", "DHL", "DLL", "ICG", "ASYNC_DFF")


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def unit_of_levels(levels):
    # The first instance below the core (or the top, for the bank groups)
    # names the unit. Generate scopes such as g_ing[0] are skipped.
    names = [level.replace("\\", "").split(".")[-1] for level in levels]
    names = [name for name in names if name.startswith("u_")]
    if not names:
        return "top"
    if names[0] == "u_core":
        return names[1][2:] if len(names) > 1 else "core"
    return names[0][2:]


def unit_of_module(name):
    if "$" not in name:
        return "top"
    return unit_of_levels(name.split("$", 1)[1].split(".")[1:])


def unit_of_pin(path):
    # Levels are split by '/', the last two being cell and pin
    return unit_of_levels(path.split("/")[:-2])


# -----------------------------------------------------------------------------
# Yosys statistics
# -----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def macro_area(macro):
    # The statistics print large areas with three digits, so macro areas are
    # taken from the platform's library
    lib = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / \
        f"platforms/asap7/lib/NLDM/{macro}.lib"
    if not lib.is_file():
        fail(f"missing {lib}")
    area = re.search(r"^\s*area\s*:\s*([0-9.]+)", lib.read_text(), re.MULTILINE)
    if not area:
        fail(f"no area in {lib}")
    return float(area.group(1))


def read_stat(path):
    modules = {}
    name = None
    for line in path.read_text().splitlines():
        header = re.match(r"=== (.+) ===$", line.strip())
        if header:
            name = header.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {"cells": 0, "area": 0.0, "macros": defaultdict(int),
                             "macro_area": 0.0, "flops": 0, "flop_area": 0.0}
            continue
        if name is None:
            continue
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            modules[name]["cells"] = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith("fake"):
            modules[name]["macros"][fields[2]] += int(fields[0])
            modules[name]["macro_area"] += int(fields[0]) * macro_area(fields[2])
        elif len(fields) == 3 and fields[2].startswith(SEQUENTIAL):
            modules[name]["flops"] += int(fields[0])
            modules[name]["flop_area"] += float(fields[1])
        area = re.match(r"\s*Chip area for module '\\?(.+)': ([0-9.eE+]+)", line)
        if area:
            modules[name]["area"] = float(area.group(2))
    if not modules or all(module["cells"] == 0 for module in modules.values()):
        fail(f"no cell counts in {path}")
    return modules


# -----------------------------------------------------------------------------
# OpenSTA endpoints
# -----------------------------------------------------------------------------
def read_timing(path, allow_empty=False):
    paths = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3:
            fail(f"unparsed line in {path}: {line}")
        paths.append((float(fields[0]), fields[1], fields[2]))
    if not paths and not allow_empty:
        fail(f"no paths in {path}")
    return paths


def read_summary(path):
    # report_tns then report_wns: "tns max -1.00" and "wns max -1.00"
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("tns", "wns") and fields[1] == "max":
            values[fields[0]] = float(fields[2])
    if set(values) != {"tns", "wns"}:
        fail(f"unparsed {path}")
    return values


def read_checks(path):
    # One line per check: name, worst slack or "none", failing endpoints
    checks = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[0] not in ("setup", "hold", "recovery", "removal"):
            fail(f"unparsed line in {path}: {line}")
        worst = None if fields[1] == "none" else float(fields[1])
        checks.append((fields[0], worst, int(fields[2])))
    if len(checks) != 4:
        fail(f"unparsed {path}")
    return checks


def checks_line(checks):
    return ", ".join(f"{name} {'none' if worst is None else f'{worst:.0f} ps'} ({failing} failing)"
                     for name, worst, failing in checks)


def read_time(path):
    fields = path.read_text().split()
    if len(fields) < 2:
        fail(f"unparsed {path}")
    return float(fields[-2]), int(fields[-1]) / 1024 / 1024


def report_build(work, build):
    stat_path = work / f"reports/asap7/ctm_{build}/base/synth_stat.txt"
    timing_path = work / "timing.rpt"
    checks_path = work / "timing.rpt.checks"
    for path in (stat_path, timing_path, checks_path, work / "synth.time", work / "sta.time"):
        if not path.is_file():
            fail(f"missing {path}")

    modules = read_stat(stat_path)
    paths = read_timing(timing_path)
    synth_seconds, synth_gib = read_time(work / "synth.time")
    sta_seconds, sta_gib = read_time(work / "sta.time")

    units = defaultdict(lambda: {"instances": 0, "cells": 0, "area": 0.0, "flops": 0,
                                 "macros": defaultdict(int)})
    for name, module in modules.items():
        unit_name = unit_of_module(name)
        unit = units[unit_name]
        base = name.split("$")[0]
        if base == f"ctm_{unit_name}" or (unit_name == "top" and base.startswith("ctm_top")):
            unit["instances"] += 1
        unit["cells"] += module["cells"]
        unit["area"] += module["area"]
        unit["flops"] += module["flops"]
        for macro, count in module["macros"].items():
            unit["macros"][macro] += count

    by_unit = defaultdict(list)
    for slack, start, end in paths:
        by_unit[unit_of_pin(end)].append((slack, start, end))

    total_cells = sum(unit["cells"] for unit in units.values())
    total_area = sum(unit["area"] for unit in units.values())
    failing = sum(1 for slack, _, _ in paths if slack < 0)
    worst = min(slack for slack, _, _ in paths)
    print(f"== Build {build.upper()} ({TOPS[build]})")
    print(f"cells {total_cells}, area {total_area:.0f} um2, endpoints {len(paths)}, "
          f"worst slack {worst:.0f} ps, failing endpoints {failing} "
          f"(clock {PERIOD_PS:.0f} ps, slow corner)")
    print("checks: " + checks_line(read_checks(checks_path)))
    print(f"synthesis {synth_seconds / 60:.1f} min, {synth_gib:.1f} GiB; "
          f"timing {sta_seconds / 60:.1f} min, {sta_gib:.1f} GiB")

    print(f"{'unit':<10} {'inst':>4} {'cells':>9} {'flops':>8} {'area um2':>11} "
          f"{'worst ps':>9} {'failing':>8}  macros")
    all_macros = defaultdict(int)
    for name in sorted(units, key=lambda unit: -units[unit]["area"]):
        unit = units[name]
        unit_paths = by_unit.get(name, [])
        unit_worst = min((slack for slack, _, _ in unit_paths), default=float("nan"))
        unit_failing = sum(1 for slack, _, _ in unit_paths if slack < 0)
        macros = ", ".join(f"{count} {macro}" for macro, count in sorted(unit["macros"].items()))
        for macro, count in unit["macros"].items():
            all_macros[macro] += count
        print(f"{name:<10} {unit['instances']:>4} {unit['cells']:>9} {unit['flops']:>8} "
              f"{unit['area']:>11.0f} {unit_worst:>9.0f} {unit_failing:>8}  {macros}")
    print("macros: " + (", ".join(f"{count} {macro}" for macro, count in
                                  sorted(all_macros.items())) or "none"))

    # Bits of one bus and tiles of one RAM count as one path
    print("worst paths per unit (slack ps, start, end)")
    for name in sorted(by_unit, key=lambda unit: min(path[0] for path in by_unit[unit])):
        shown = set()
        for slack, start, end in sorted(by_unit[name]):
            key = (re.sub(r"\[\d+\]", "[]", start), re.sub(r"\[\d+\]", "[]", end))
            if key in shown:
                continue
            shown.add(key)
            print(f"  {name:<10} {slack:>8.0f}  {start}  ->  {end}")
            if len(shown) == WORST_PER_UNIT:
                break
    report_buffered(work)
    print()


def report_buffered(work):
    timing_path = work / "timing_buffered.rpt"
    summary_path = work / "timing_buffered.rpt.summary"
    checks_path = work / "timing_buffered.rpt.checks"
    for path in (timing_path, summary_path, checks_path, work / "repair.time"):
        if not path.is_file():
            fail(f"missing {path}")
    paths = read_timing(timing_path, allow_empty=True)
    summary = read_summary(summary_path)
    seconds, gib = read_time(work / "repair.time")
    print(f"after buffering (repair_design, wire-load estimate): worst slack "
          f"{min(summary['wns'], 0.0):.0f} ps, failing endpoints {len(paths)}, "
          f"total negative slack {summary['tns'] / 1000:.0f} ns "
          f"({seconds / 60:.1f} min, {gib:.1f} GiB)")
    print("checks after buffering: " + checks_line(read_checks(checks_path)))
    by_unit = defaultdict(list)
    for slack, start, end in paths:
        by_unit[unit_of_pin(end)].append((slack, start, end))
    for name in sorted(by_unit, key=lambda unit: min(path[0] for path in by_unit[unit])):
        unit_paths = sorted(by_unit[name])
        slack, start, end = unit_paths[0]
        print(f"  {name:<10} {slack:>8.0f} {len(unit_paths):>7}  {start}  ->  {end}")


# -----------------------------------------------------------------------------
# Units run alone
# -----------------------------------------------------------------------------
def report_units(run_home, labels):
    print("== Units of build PnR alone (syn/unit.sdc, clock "
          f"{PERIOD_PS:.0f} ps, slow corner)")
    width = max([len(label) - 5 for label in labels] + [4])
    print(f"{'unit':<{width}} {'cells':>8} {'area um2':>9} {'flops':>7} {'flop um2':>8} "
          f"{'macros':>6} {'macro um2':>9} {'logic':>8} {'logic um2':>9} "
          f"{'worst ps':>8} {'failing':>7} {'buffered':>9} {'failing':>7}")
    for label in labels:
        work = run_home / label
        stats = list(work.glob("reports/asap7/*/base/synth_stat.txt"))
        for path in [work / name for name in ("timing.rpt", "timing_buffered.rpt",
                                              "timing_buffered.rpt.summary")]:
            if not path.is_file():
                fail(f"missing {path}")
        if len(stats) != 1:
            fail(f"no single synth_stat.txt in {work}")
        module = list(read_stat(stats[0]).values())[0]
        paths = read_timing(work / "timing.rpt")
        buffered = read_timing(work / "timing_buffered.rpt", allow_empty=True)
        summary = read_summary(work / "timing_buffered.rpt.summary")
        macros = sum(module["macros"].values())
        logic = module["cells"] - module["flops"] - macros
        logic_area = module["area"] - module["flop_area"] - module["macro_area"]
        worst = min(slack for slack, _, _ in paths)
        failing = sum(1 for slack, _, _ in paths if slack < 0)
        after = f"{summary['wns']:.0f}" if buffered else "met"
        print(f"{label[5:]:<{width}} {module['cells']:>8} {module['area']:>9.0f} "
              f"{module['flops']:>7} {module['flop_area']:>8.0f} {macros:>6} "
              f"{module['macro_area']:>9.0f} {logic:>8} {logic_area:>9.0f} "
              f"{worst:>8.0f} {failing:>7} {after:>9} {len(buffered):>7}")
        for slack, start, end in sorted(paths)[:1] + sorted(buffered)[:1]:
            print(f"  {slack:>8.0f}  {start}  ->  {end}")


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "--units":
        report_units(Path(sys.argv[2]), sys.argv[3:])
        return
    if len(sys.argv) < 3:
        fail("usage: report.py RUN_FOLDER BUILD... or report.py --units RUN_FOLDER LABEL...")
    run_home = Path(sys.argv[1])
    for build in sys.argv[2:]:
        report_build(run_home / build, build)


if __name__ == "__main__":
    main()
