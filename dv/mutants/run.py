#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run its tests.

A mutant is killed when one of its tests runs and fails (a FAILED line, a failed
assertion or the cycle watchdog). A copy that does not build, or a run that
reaches its wall-clock limit, kills nothing.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import (  # noqa: E402
    DURATIONS, job_pool, known_reason, read_durations, read_known, read_list, read_results, run_key, run_one,
    source_digest,
)

TEST_LINE = re.compile(r"^TEST \S+ (PASSED|FAILED)", re.M)
TIMED_OUT = "wall-clock limit of"
FOLLOWERS = 2
FOLLOWER_PRIORITY = 1e9
ORDER_HEADER = """\
# The run that first killed each mutant in the last make mutants that ran its row, written by
# dv/mutants/run.py into build/mutants/kill_order.tsv and copied here. A row starts with its recorded
# run, then runs the rest of its list in order. A row that is missing, or whose mutant or test list has
# changed since, keeps its list order, so the table changes only the order of the runs, never which
# runs a row makes.
# <id><TAB>row digest<TAB>run
"""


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
    # the header tests read the register headers of sw, and the correlator testbench binds the
    # property module of its proofs from formal
    for folder in ("rtl", "dv", "sw", "formal"):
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
    """Runs one test in a copy. Gives its status and whether the test ran to a result line, which a
    copy that does not build or a run stopped at its wall-clock limit never does."""
    top_name, test, seed, args = run
    name, status, _, _, _, _ = run_one(
        template, filelists, duts, os.path.join(copy, "logs"), top_name, test, seed, list(args), timeout, cwd=copy
    )
    with open(os.path.join(copy, "logs", f"{top_name}.{name}.log")) as handle:
        text = handle.read()
    ran = TEST_LINE.search(text) is not None and TIMED_OUT not in text
    return status, ran


def select_runs(row, runs):
    selected = []
    # several top:regex terms, separated by spaces, run in the order given
    for term in row["test"].split():
        top, _, pattern = term.partition(":")
        selected += [r for r in runs if r[0] == top and re.search(pattern, r[1]) and r not in selected]
    return selected


def row_digest(row):
    text = "\t".join(row.get(field, "") for field in ("unit", "file", "old", "new", "test"))
    return hashlib.sha256(text.encode()).hexdigest()[:16]


def read_order(path):
    order = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if line.startswith("#") or len(fields) != 3:
                    continue
                order[fields[0]] = (fields[1], fields[2])
    return order


def killer_first(row, selected, order):
    """The row's runs with its recorded killer moved to the front, when the record is of this row."""
    digest, key = order.get(row["id"], ("", ""))
    if digest != row_digest(row):
        return selected, False
    for index, run in enumerate(selected):
        if run_key(*run) == key:
            return [run] + selected[:index] + selected[index + 1:], True
    return selected, False


def write_order(path, order):
    with open(path, "w") as handle:
        handle.write(ORDER_HEADER)
        for ident in sorted(order, key=lambda name: (len(name), name)):
            handle.write("\t".join([ident, *order[ident]]) + "\n")


def describe(run):
    return f"{run[0]} {run[1]}.s{run[2]}"


def main(argv=None, reference_ready=None):
    """With reference_ready, an event that is set when the make test results of --reference are written,
    the runs that killed a mutant are checked on the unmutated copy only after it is set."""
    parser = argparse.ArgumentParser(prog="run.py")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--proved", default="dv/mutants/proved.txt")
    parser.add_argument("--list", default="dv/tests/tests.lst")
    parser.add_argument("--known", default="dv/tests/known_issues.lst")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--filelist", action="append", default=[])
    parser.add_argument("--dut", action="append", default=[])
    parser.add_argument("--block", action="append", default=[], help="NAME=FILELIST:MUTANT_PREFIX")
    parser.add_argument("--units", default="", help="regular expression on units to run")
    parser.add_argument("--rows", default="", help="regular expression on row ids to run, such as ^M9[3-9]$")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--durations", default=DURATIONS, help="measured run times, to start the longest first")
    parser.add_argument("--reference", default="", help="times.tsv of a make test run on the same sources")
    parser.add_argument("--order", default="dv/mutants/kill_order.tsv", help="recorded first killer of each row")
    parser.add_argument("--write-order", default="", help="where to write the first killers of this run")
    options = parser.parse_args(argv)
    options.block = options.block or ["anode=rtl/lia_alct.f:", "cathode=rtl/lia_clct.f:clct_"]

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
    rows = [r for r in read_table(options.table)
            if re.search(options.units, r["unit"]) and re.search(options.rows, r["id"])]
    waivers = read_waivers(options.waivers)
    proved = read_waivers(options.proved)
    # each block's draw of 30 rows may waive two at most; a unit belongs to the block of the longest
    # prefix it starts with
    prefixes = sorted(((item.partition("=")[2].partition(":")[2], item.partition("=")[0]) for item in options.block),
                      key=lambda pair: len(pair[0]), reverse=True)
    block_of = {r["id"]: next((block for prefix, block in prefixes if r["unit"].startswith(prefix)), "")
                for r in read_table(options.table)}
    for block in sorted(set(block for _, block in prefixes)):
        if sum(1 for ident in waivers if block_of.get(ident) == block) > 2:
            sys.exit(f"at most two {block} mutants may be waived")
    durations = read_durations(options.durations, 1)
    order = read_order(options.order)
    reordered = 0

    # Runs that passed in make test on these very sources need no second run on an unmutated copy. With
    # reference_ready, the results are read once make test is done.
    digest = source_digest(root)
    reference = None
    started = time.time()

    results = {}
    selected_of = {}
    outcomes = {}
    killers = {}
    first_killer = {}
    checks = {}
    pending = {}
    pristine = os.path.join(build, "unmutated")
    copy_tree(root, pristine)
    deferred = []
    with job_pool(options.jobs) as pool:

        def submit(ident, copy, index, priority):
            run = selected_of[ident][index]
            job = pool.submit(priority, run_in, copy, template, filelists, duts, run, options.timeout)
            pending[job] = (ident, index)
            outcomes[ident]["jobs"][index] = job

        def settle(ident, status, detail, run):
            results[ident] = status
            print(f"{ident} {status} {detail}".rstrip(), flush=True)
            if run is None:
                return
            key = (*run[:3], tuple(run[3]))
            killers.setdefault(key, []).append(ident)
            first_killer[ident] = run
            if reference_ready is not None and not reference_ready.is_set():
                deferred.append(key)
            else:
                check(key)

        def check(key):
            nonlocal reference
            if reference is None:
                reference = read_results(options.reference, digest) if options.reference else set()
            if key in checks or run_key(*key) in reference:
                return
            job = pool.submit(durations.get(run_key(*key)), run_in, pristine, template, filelists, duts, key,
                              options.timeout)
            checks[key] = job

        # A mutant stops at its first kill. Its first run is the first one its row selects; only when that
        # survives do the others follow, in the row's order and a few at a time, ahead of other rows' first
        # runs so that no row is left to run alone at the end. A row listed as proved or waived is expected
        # to survive, so all of its runs start at once, the longest first.
        for row in rows:
            ident = row["id"]
            copy = prepare(row, root, build)
            if copy is None:
                settle(ident, "line gone", row["test"], None)
                continue
            selected_of[ident], moved = killer_first(row, select_runs(row, runs), order)
            reordered += moved
            if not selected_of[ident]:
                settle(ident, "no test", row["test"], None)
                continue
            outcomes[ident] = {"copy": copy, "jobs": {}, "results": {}}
            count = len(selected_of[ident]) if ident in waivers or ident in proved else 1
            for index in range(count):
                submit(ident, copy, index, durations.get(run_key(*selected_of[ident][index])))

        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                ident, index = pending.pop(job)
                outcome = outcomes[ident]
                if job.cancelled() or ident in results:
                    continue
                status, ran = job.result()
                outcome["results"][index] = (status, ran)
                selected = selected_of[ident]
                if status == "FAILED" and ran:
                    # the runs not yet started are no longer needed
                    for other in outcome["jobs"].values():
                        other.cancel()
                    settle(ident, "killed", describe(selected[index]), selected[index])
                    continue
                submitted = len(outcome["jobs"])
                running = submitted - len(outcome["results"])
                for other in range(submitted, min(submitted + FOLLOWERS - running, len(selected))):
                    submit(ident, outcome["copy"], other, FOLLOWER_PRIORITY - other)
                if len(outcome["results"]) == len(selected):
                    built = any(ran for _, ran in outcome["results"].values())
                    settle(ident, "survived" if built else "not built", "", None)

        if deferred:
            reference_ready.wait()
            for key in deferred:
                check(key)

        # a kill counts only if the same run passes on an unmutated copy
        for run, job in checks.items():
            status, ran = job.result()
            if status != "PASSED" or not ran:
                for ident in killers[run]:
                    results[ident] = "false kill"
                    print(f"{ident} false kill: {describe(run)} fails on the unmutated copy too")
    reused = sum(1 for run in killers if run not in checks)
    print(f"{len(checks)} killing runs checked on the unmutated copy, {reused} taken from make test "
          f"on the same sources")
    print(f"{len(rows)} rows in {time.time() - started:.0f}s on {options.jobs} jobs, "
          f"{reordered} starting with their recorded killer from {options.order}")
    if options.write_order:
        # rows outside this run keep their entries, rows in it get the killer of this run or none, and
        # rows that have left the table lose theirs
        listed = {r["id"] for r in read_table(options.table)}
        recorded = {ident: entry for ident, entry in order.items()
                    if ident in listed and ident not in {r["id"] for r in rows}}
        for row in rows:
            run = first_killer.get(row["id"])
            if run is not None and results.get(row["id"]) == "killed":
                recorded[row["id"]] = (row_digest(row), run_key(*run))
        write_order(options.write_order, recorded)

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
