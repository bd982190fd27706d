#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its tests.

A mutant is killed when one of its tests runs and fails (a FAILED line, a failed
assertion or the cycle watchdog). A copy that does not build, or a run that
reaches its wall-clock limit, kills nothing.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import known_reason, read_known, read_list, run_one  # noqa: E402

TEST_LINE = re.compile(r"^TEST \S+ (PASSED|FAILED)", re.M)


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith(("#", "id\t")):
                fields = line.rstrip("\n").split("\t")
                rows.append(dict(zip(["id", "unit", "class", "file", "line", "old", "new", "test"], fields)))
    return rows


def read_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.strip().partition(" ")
                    waivers[name] = reason.strip()
    return waivers


def copy_tree(root, copy):
    shutil.rmtree(copy, ignore_errors=True)
    # the header tests read the register headers of sw
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(root, folder), os.path.join(copy, folder))
    os.makedirs(os.path.join(copy, "logs"))


def prepare(row, root, build):
    copy = os.path.join(build, row["id"])
    copy_tree(root, copy)
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the line may have moved with edits above it; it must then be found exactly once
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return copy


def run_in(copy, template, filelists, duts, run, timeout):
    top_name, test, seed, args = run
    cwd = os.getcwd()
    os.chdir(copy)
    try:
        name, status, _, _, _ = run_one(
            template, filelists, duts, os.path.join(copy, "logs"), top_name, test, seed, list(args), timeout
        )
    finally:
        os.chdir(cwd)
    with open(os.path.join(copy, "logs", f"{top_name}.{name}.log")) as handle:
        ran = TEST_LINE.search(handle.read()) is not None
    return status, ran


def select_runs(row, runs):
    selected = []
    # several top:regex terms, separated by spaces, run in the order given
    for term in row["test"].split():
        top, _, pattern = term.partition(":")
        selected += [r for r in runs if r[0] == top and re.search(pattern, r[1]) and r not in selected]
    return selected


def start_mutant(row, root, build, template, runs, filelists, duts, timeout):
    """Copy, mutate and run the first selected test, which kills most mutants. Gives the copy, the
    selected runs and the first run's status and whether it ran, or why the row cannot be checked."""
    copy = prepare(row, root, build)
    if copy is None:
        return copy, [], None, "line gone"
    selected = select_runs(row, runs)
    if not selected:
        return copy, [], None, "no test"
    return copy, selected, run_in(copy, template, filelists, duts, selected[0], timeout), None


def describe(run):
    return f"{run[0]} {run[1]}.s{run[2]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--proved", default="dv/mutants/proved.txt")
    parser.add_argument("--list", default="dv/tests/tests.lst")
    parser.add_argument("--known", default="dv/tests/known_issues.lst")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--dut", action="append", default=[])
    parser.add_argument("--units", default="", help="regular expression on units to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    options = parser.parse_args()

    template = os.environ.get("LIA_SIM_TEMPLATE")
    if not template:
        sys.exit("LIA_SIM_TEMPLATE is not set")
    root = os.getcwd()
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    filelists = dict(item.split("=", 1) for item in options.filelist)
    duts = dict(item.split("=", 1) for item in options.dut)
    # a listed known issue fails without any mutant, so its failure kills nothing
    known = read_known(options.known)
    runs = [r for r in read_list(options.list) if known_reason(known, f"{r[1]}.s{r[2]}") is None]
    rows = [r for r in read_table(options.table) if re.search(options.units, r["unit"])]
    waivers = read_waivers(options.waivers)
    proved = read_waivers(options.proved)
    # each block's draw of 30 rows may waive two at most
    block_of = {r["id"]: ("cathode" if r["unit"].startswith("clct_") else "anode")
                for r in read_table(options.table)}
    for block in ("anode", "cathode"):
        if sum(1 for ident in waivers if block_of.get(ident) == block) > 2:
            sys.exit(f"at most two {block} mutants may be waived")

    results = {}
    # each kill is checked on an unmutated copy, started at the first kill by that run
    pristine = os.path.join(build, "unmutated")
    copy_tree(root, pristine)
    # A mutant that survives its first test runs its other tests side by side, so that the survivors,
    # which run every selected test, do not set the length of the whole run.
    with concurrent.futures.ProcessPoolExecutor(options.jobs) as pool:
        pending = {}
        outcomes = {}
        killers = {}
        checks = {}

        def settle(ident, status, detail, run):
            results[ident] = status
            print(f"{ident} {status} {detail}".rstrip(), flush=True)
            if run is not None:
                key = (*run[:3], tuple(run[3]))
                killers.setdefault(key, []).append(ident)
                if key not in checks:
                    checks[key] = pool.submit(run_in, pristine, template, filelists, duts, key, options.timeout)

        tests_of = {row["id"]: row["test"] for row in rows}
        for row in rows:
            job = pool.submit(start_mutant, row, root, build, template, runs, filelists, duts, options.timeout)
            pending[job] = (row["id"], None)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                ident, index = pending.pop(job)
                if index is None:
                    copy, selected, first, unchecked = job.result()
                    if unchecked:
                        settle(ident, unchecked, tests_of[ident], None)
                        continue
                    status, ran = first
                    if status == "FAILED" and ran:
                        settle(ident, "killed", describe(selected[0]), selected[0])
                        continue
                    outcomes[ident] = {"selected": selected, "results": {0: (status, ran)}}
                    for i, run in enumerate(selected[1:], start=1):
                        job = pool.submit(run_in, copy, template, filelists, duts, run, options.timeout)
                        pending[job] = (ident, i)
                else:
                    outcomes[ident]["results"][index] = job.result()
                outcome = outcomes[ident]
                if len(outcome["results"]) < len(outcome["selected"]):
                    continue
                kills = [i for i, (status, ran) in sorted(outcome["results"].items()) if status == "FAILED" and ran]
                if kills:
                    run = outcome["selected"][kills[0]]
                    settle(ident, "killed", describe(run), run)
                else:
                    built = any(ran for _, ran in outcome["results"].values())
                    settle(ident, "survived" if built else "not built", "", None)

        # a kill counts only if the same run passes on an unmutated copy
        for run, job in checks.items():
            status, ran = job.result()
            if status != "PASSED" or not ran:
                for ident in killers[run]:
                    results[ident] = "false kill"
                    print(f"{ident} false kill: {describe(run)} fails on the unmutated copy too")

    killed = sum(1 for s in results.values() if s == "killed")
    survivors = [i for i, s in results.items() if s == "survived"]
    equivalent = [i for i in survivors if i in proved]
    unwaived = [i for i in survivors if i not in proved and i not in waivers]
    # a row that selects no test, whose killing test fails unmutated, whose copy does not build or whose
    # line is gone is not checked, so it fails until the row is mended
    unwaived += [i for i, s in results.items() if s in ("no test", "false kill", "not built", "line gone")]
    for ident in survivors:
        if ident in proved:
            print(f"{ident} proved equivalent: {proved[ident]}")
        elif ident in waivers:
            print(f"{ident} survived, waived: {waivers[ident]}")
    other = sum(1 for s in results.values() if s in ("not built", "line gone"))
    print(f"{other} mutants did not build or lost their line (counted as failed)")
    print(f"{killed + len(equivalent)} passed, {len(unwaived)} failed")
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
