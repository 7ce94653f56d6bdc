#!/usr/bin/env python3
# =============================================================================
# mutant_equiv.py : equivalence proof of a surviving mutant with Yosys
# =============================================================================
"""Prove a mutant equivalent to the original design of build S.

The mutated line is applied to a copy of its file, and Yosys proves the
original and the mutated top equivalent with equiv_simple and equiv_induct.
The top is the mutated module, or with --level the module that instantiates
it, for a mutant whose change is hidden only there. Every other module below
the top is a black box, whose inputs must be proven equal and whose outputs
are then shared by gold and gate.
Usage: mutant_equiv.py [--level MODULE] ID [ID ...]
"""

import argparse
import csv
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")


def file_list(path):
    """Expand a .f list into source paths and include folders."""
    sources, includes = [], []
    base = os.path.dirname(path)
    with open(path) as handle:
        for line in handle:
            word = line.split("//")[0].strip()
            if not word:
                continue
            if word.startswith("+incdir+"):
                includes.append(os.path.join(base, word[len("+incdir+"):]))
            elif word.startswith("-F"):
                more, inc = file_list(os.path.join(base, word.split()[1]))
                sources += more
                includes += inc
            else:
                sources.append(os.path.join(base, word))
    return sources, includes


def squeeze(text):
    return re.sub(r"\s+", "", text)


def defined_in(sources, module):
    for source in sources:
        with open(source) as handle:
            if re.search(rf"^module\s+{module}\b", handle.read(), re.M):
                return source
    return None


def prove(row, level=None):
    path = os.path.join(ROOT, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        matches = [n for n, text in enumerate(lines) if squeeze(text) == squeeze(row["old"])]
    if len(matches) != 1:
        return "line not found once"
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    module = re.search(r"^module\s+(\w+)", "\n".join(lines), re.M).group(1)
    top = level or module
    sources, includes = file_list(os.path.join(ROOT, "rtl", "ctm_s.f"))
    if defined_in(sources, top) is None:
        return f"module {top} not found"
    if top != module:
        # A black box between the level and the mutated module would hide the change
        with open(defined_in(sources, top)) as handle:
            if not re.search(rf"^\s*{module}\b", handle.read(), re.M):
                return f"{module} is not instantiated in {top}"

    work = tempfile.mkdtemp(prefix=f"ctm_equiv_{row['id']}_")
    copy = os.path.join(work, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))
    others = [s for s in sources if os.path.abspath(s) != os.path.abspath(path)]
    inc = " ".join(f"-I {i}" for i in includes)
    # Each instance below the top is kept as a module of its own, named by its
    # path, so gold and gate share the names and the exact port widths. The
    # mutated module is flattened into the top, and all others become black
    # boxes. Only ports and register outputs are matched by name, because a
    # wire inside the top may differ where a later stage hides the change.
    prepare = (f"hierarchy -top {top}\n"
               "setattr -mod -set keep_hierarchy 1 =*\n"
               f"setattr -mod -unset keep_hierarchy ={module}$*\n"
               f"flatten\nhierarchy -top {top}\n"
               f"blackbox =* ={top} %d\nhierarchy -top {top}\n"
               "proc\nmemory\n"
               "select -set kept i:* o:* %u t:$*dff* %co:+[Q] w:* %i %u\n"
               "rename -hide w:* @kept %d\nasync2sync\nopt_clean\n")
    reads = [f"read_slang -D SYNTHESIS {inc} --keep-hierarchy {' '.join(sources)} --top {top}\n",
             f"read_slang -D SYNTHESIS {inc} --keep-hierarchy {' '.join(others)} {copy} --top {top}\n"]

    # Merging the cells of gold and gate that share their inputs leaves little
    # more than the mutated cone to SAT. The merge can also pair cells whose
    # inputs differ in a don't-care, and the $equiv it adds there cannot be
    # proven, so a failed merged run is repeated without the merge.
    for attempt, merge in enumerate((True, False)):
        script = os.path.join(work, f"equiv_{attempt}.ys")
        with open(script, "w") as handle:
            handle.write(reads[0] + prepare)
            handle.write(f"rename {top} gold\ndesign -stash gold\n")
            handle.write(reads[1] + prepare)
            handle.write(f"rename {top} gate\ndesign -stash gate\n")
            # The black boxes come along with gold, so their port directions are known
            handle.write("design -copy-from gold =*\ndesign -copy-from gate -as gate gate\n")
            handle.write("equiv_make gold gate equiv\nhierarchy -top equiv\n")
            if merge:
                handle.write("equiv_struct -fwd -icells\n")
            handle.write("equiv_simple -seq 2 -ignore-unknown-cells\n"
                         "equiv_induct -seq 2 -ignore-unknown-cells\n")
            handle.write("equiv_status -assert\n")
        log = os.path.join(work, f"equiv_{attempt}.log")
        result = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True,
                                text=True, env=dict(os.environ, TMPDIR="/tmp"))
        if result.returncode == 0:
            return "equivalent"
    return f"not proven (see {work})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--level", help="module that instantiates the mutated one")
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    with open(TABLE) as handle:
        rows = {row["id"]: row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")}
    status = 0
    for ident in args.ids:
        outcome = prove(rows[ident], args.level)
        where = f" in {args.level}" if args.level else ""
        print(f"{ident} {rows[ident]['file']}{where}: {outcome}")
        status |= outcome != "equivalent"
    return status


if __name__ == "__main__":
    sys.exit(main())
