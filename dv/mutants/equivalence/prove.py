#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the RTL with eqy.

Each <id>.eqy in this folder compares the original module (rtl/) with a copy
that carries the mutant's line (mutant/). The copy is made from the mutant
table at run time. Any result other than a proof fails.
"""

import argparse
import glob
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
from run import read_table  # noqa: E402


def mutate(row, root, work):
    source = os.path.join(root, row["file"])
    with open(source) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    os.makedirs(os.path.join(work, "mutant"), exist_ok=True)
    with open(os.path.join(work, "mutant", os.path.basename(row["file"])), "w") as handle:
        handle.writelines(lines)
    # a proof may read a harness of its own from dv beside the RTL
    for folder in ("rtl", "dv"):
        link = os.path.join(work, folder)
        if not os.path.islink(link):
            os.symlink(os.path.join(root, folder), link)
    return True


def prove(row, root, build, timeout, jobs):
    work = os.path.join(build, row["id"])
    os.makedirs(work, exist_ok=True)
    if not mutate(row, root, work):
        return "line gone"
    config = os.path.join(HERE, row["id"] + ".eqy")
    try:
        result = subprocess.run(
            ["eqy", "-f", "-j", str(jobs), "-d", "proof", config],
            cwd=work,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout)
    passed = os.path.exists(os.path.join(work, "proof", "PASS"))
    if result.returncode == 0 and passed and "DONE (PASS, rc=0)" in result.stdout:
        return "proved"
    return "not proved, see " + os.path.join(work, "eqy.log")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutant-proofs")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=4, help="processes of each proof")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    options = parser.parse_args()

    root = os.getcwd()
    build = os.path.abspath(options.build)
    rows = {row["id"]: row for row in read_table(options.table)}
    configs = sorted(glob.glob(os.path.join(HERE, "*.eqy")))
    configs = [c for c in configs if re.search(options.only, os.path.basename(c)[: -len(".eqy")])]
    if not configs:
        sys.exit("no proofs found")

    failed = 0
    for config in configs:
        ident = os.path.splitext(os.path.basename(config))[0]
        start = time.time()
        status = prove(rows[ident], root, build, options.timeout, options.jobs) if ident in rows else "not in table"
        failed += status != "proved"
        print(f"{ident} {status} {time.time() - start:.0f} s", flush=True)
    print(f"{len(configs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
