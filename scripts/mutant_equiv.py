#!/usr/bin/env python3
# =============================================================================
# mutant_equiv.py : equivalence proof of a surviving mutant with Yosys
# =============================================================================
"""Prove a mutant equivalent to the original module of build S.

The mutated line is applied to a copy of its file, the copy's module is
renamed, and Yosys proves the two modules equivalent with equiv_simple and
equiv_induct. Usage: mutant_equiv.py ID [ID ...]
"""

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


def prove(row):
    path = os.path.join(ROOT, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) != 1:
        return "line not found once"
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    module = re.search(r"^module\s+(\w+)", "\n".join(lines), re.M).group(1)
    mutated = "\n".join(lines).replace(f"module {module}", f"module {module}_mut", 1)
    sources, includes = file_list(os.path.join(ROOT, "rtl", "ctm_s.f"))
    work = tempfile.mkdtemp(prefix=f"ctm_equiv_{row['id']}_")
    copy = os.path.join(work, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write(mutated)
    others = [s for s in sources if os.path.abspath(s) != os.path.abspath(path)]
    inc = " ".join(f"-I {i}" for i in includes)
    script = os.path.join(work, "equiv.ys")
    with open(script, "w") as handle:
        handle.write(f"read_slang -D SYNTHESIS {inc} {' '.join(sources)} --top {module}\n")
        handle.write(f"hierarchy -top {module}\nproc\nflatten\nmemory\nasync2sync\nopt_clean\n")
        handle.write(f"rename {module} gold\ndesign -stash gold\n")
        handle.write(f"read_slang -D SYNTHESIS {inc} {' '.join(others)} {copy} --top {module}_mut\n")
        handle.write(f"hierarchy -top {module}_mut\nproc\nflatten\nmemory\nasync2sync\nopt_clean\n")
        handle.write(f"rename {module}_mut gate\ndesign -stash gate\n")
        handle.write("design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n")
        handle.write("equiv_make gold gate equiv\nhierarchy -top equiv\n")
        handle.write("equiv_simple -seq 2\nequiv_induct -seq 2\n")
        handle.write("equiv_status -assert\n")
    log = os.path.join(work, "equiv.log")
    result = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    return "equivalent" if result.returncode == 0 else f"not proven (see {log})"


def main():
    with open(TABLE) as handle:
        rows = {row["id"]: row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")}
    status = 0
    for ident in sys.argv[1:]:
        outcome = prove(rows[ident])
        print(f"{ident} {rows[ident]['file']}: {outcome}")
        status |= outcome != "equivalent"
    return status


if __name__ == "__main__":
    sys.exit(main())
