#!/usr/bin/env python3
"""Run the test list through the simulator command given in LIA_SIM_TEMPLATE."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

RESULT = re.compile(r"^TEST (\S+) (PASSED|FAILED)(.*)$", re.M)
FIGURE = re.compile(r"^FIGURE (\S+) (.+)$", re.M)


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected '<top> <test> <seed> [args]'")
            runs.append((words[0], words[1], int(words[2]), words[3:]))
    return runs


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def known_reason(known, name):
    """The known issue of a run, listed by its run name (test.sSEED) or by its test name."""
    return known.get(name, known.get(name.rsplit(".s", 1)[0]))


def run_one(template, filelists, duts, build, top, test, seed, args, timeout):
    name = f"{test}.s{seed}"
    log_path = os.path.join(build, f"{top}.{name}.log")
    filelist = filelists.get(top)
    if filelist is None:
        return name, "FAILED", f"no file list for {top}", [], 0.0
    command = template.format(
        filelist=filelist,
        top=top,
        seed=seed,
        dut=duts.get(top, top),
        args=" ".join([f"+TEST={test}", f"+SEED={seed}"] + args),
    )
    start = time.time()
    try:
        proc = subprocess.run(
            shlex.split(command),
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
        )
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = -1
    elapsed = time.time() - start
    with open(log_path, "w") as handle:
        handle.write(command + "\n" + output)
    results = [m for m in RESULT.finditer(output) if m.group(1) == test]
    figures = [(m.group(1), m.group(2).strip()) for m in FIGURE.finditer(output)]
    # a run passes only with its own PASSED line, no FAILED line and a clean exit
    if code == 0 and results and all(m.group(2) == "PASSED" for m in results):
        return name, "PASSED", "", figures, elapsed
    reason = next((m.group(3).strip(": ") for m in results if m.group(2) == "FAILED"), "")
    if not reason:
        reason = f"exit code {code}" if code else "no result line"
    return name, "FAILED", f"{reason} (log {log_path})", figures, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/tests.lst")
    parser.add_argument("--known", default="dv/tests/known_issues.lst")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--filelist", action="append", default=[], help="TOP=FILE")
    parser.add_argument("--dut", action="append", default=[], help="TOP=MODULE started from random state")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    options = parser.parse_args()

    template = os.environ.get("LIA_SIM_TEMPLATE")
    if not template:
        sys.exit("LIA_SIM_TEMPLATE is not set")
    filelists = dict(item.split("=", 1) for item in options.filelist)
    duts = dict(item.split("=", 1) for item in options.dut)
    os.makedirs(options.build, exist_ok=True)
    runs = [r for r in read_list(options.list) if re.search(options.only, r[1])]
    if not runs:
        sys.exit("no test selected")
    known = read_known(options.known)

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
        jobs = [
            pool.submit(run_one, template, filelists, duts, options.build, top, test, seed, args, options.timeout)
            for top, test, seed, args in runs
        ]
        for job in jobs:
            name, status, reason, figures, elapsed = job.result()
            for figure, value in figures:
                print(f"  figure {figure} = {value} ({name})")
            issue = known_reason(known, name)
            if status == "PASSED":
                passed += 1
                note = "  (listed as a known issue, now passing)" if issue is not None else ""
                print(f"PASS {name} {elapsed:.0f}s{note}")
            elif issue is not None:
                expected += 1
                print(f"KNOWN {name}: {reason} -- known issue: {issue}")
            else:
                failed += 1
                print(f"FAIL {name}: {reason}")
    print(f"{expected} of the failures are listed known issues")
    print(f"{passed} passed, {failed + expected} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
