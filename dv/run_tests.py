#!/usr/bin/env python3
"""Run the test list through the simulator command given in LIA_SIM_TEMPLATE."""

import argparse
import collections
import concurrent.futures
import contextlib
import hashlib
import heapq
import itertools
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

RESULT = re.compile(r"^TEST (\S+) (PASSED|FAILED)(.*)$", re.M)
FIGURE = re.compile(r"^FIGURE (\S+) (.+)$", re.M)
DURATIONS = "dv/coverage/durations.tsv"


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


def run_key(top, test, seed, args):
    return " ".join([top, test, str(seed)] + list(args))


def read_durations(path, column):
    """Processor seconds of each run in the last measured regression, by run key. Column 1 holds the
    simulator runs, column 2 the Verilator builds and runs."""
    durations = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if line.startswith("#") or len(fields) < 3 or not fields[column]:
                    continue
                durations[fields[0]] = float(fields[column])
    return durations


class PriorityPool:
    """Worker threads that always start the waiting job of highest priority. A job without a measured
    time has an infinite priority, because a new test may be long, and equal priorities keep the order
    of submission."""

    def __init__(self, workers):
        self.waiting = []
        self.order = itertools.count()
        self.condition = threading.Condition()
        self.closed = False
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(max(workers, 1))]
        for thread in self.threads:
            thread.start()

    def submit(self, priority, function, *args):
        future = concurrent.futures.Future()
        rank = -priority if priority is not None else float("-inf")
        with self.condition:
            heapq.heappush(self.waiting, (rank, next(self.order), future, function, args, target_name()))
            self.condition.notify()
        return future

    def work(self):
        while True:
            with self.condition:
                while not self.waiting and not self.closed:
                    self.condition.wait()
                if not self.waiting:
                    return
                _, _, future, function, args, target = heapq.heappop(self.waiting)
            if not future.set_running_or_notify_cancel():
                continue
            TARGET.name = target
            try:
                future.set_result(function(*args))
            except BaseException as error:
                future.set_exception(error)
            TARGET.name = None

    def __enter__(self):
        return self

    def __exit__(self, *exception):
        with self.condition:
            self.closed = True
            self.condition.notify_all()
        for thread in self.threads:
            thread.join()


# One pool for every runner of a process, set by dv/ci.py. Each job carries the name of the target that
# submitted it, and its processor seconds are added to that target's account.
SHARED = None
TARGET = threading.local()
ACCOUNT = collections.defaultdict(float)
ACCOUNT_LOCK = threading.Lock()


def target_name():
    return getattr(TARGET, "name", None)


def job_pool(jobs):
    """The shared pool when there is one, else a pool of this runner's own."""
    return contextlib.nullcontext(SHARED) if SHARED else PriorityPool(jobs)


SOURCE_FOLDERS = ("rtl", "dv", "sw")
# runner scripts, lists and tables, which no simulation reads
RUNNER_FOLDERS = (os.path.join("dv", "coverage"), os.path.join("dv", "mutants"))
RUNNER_FILES = (".py", ".pyc", ".log", ".lst")


def source_digest(root):
    """A digest of the files the simulations read, so that another runner can tell whether results
    were obtained on the same sources."""
    digest = hashlib.sha256()
    for folder in SOURCE_FOLDERS:
        for path, folders, files in sorted(os.walk(os.path.join(root, folder))):
            folders.sort()
            if os.path.relpath(path, root).startswith(RUNNER_FOLDERS):
                continue
            for name in sorted(files):
                if name.endswith(RUNNER_FILES):
                    continue
                full = os.path.join(path, name)
                digest.update(os.path.relpath(full, root).encode() + b"\0")
                with open(full, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def write_times(path, rows, digest=None):
    with open(path, "w") as handle:
        if digest:
            handle.write(f"# sources {digest}\n")
        for row in sorted(rows):
            handle.write("\t".join(str(field) for field in row) + "\n")


def read_results(path, digest):
    """The passing runs of a results file written on sources with the given digest."""
    passed = set()
    if not os.path.exists(path):
        return passed
    with open(path) as handle:
        if handle.readline().strip() != f"# sources {digest}":
            return passed
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 3 and fields[2] == "PASSED":
                passed.add(fields[0])
    return passed


def known_reason(known, name):
    """The known issue of a run, listed by its run name (test.sSEED) or by its test name."""
    return known.get(name, known.get(name.rsplit(".s", 1)[0]))


def run_measured(command, cwd, timeout, log):
    """Runs a command into an open log to its end or to its wall-clock limit. Gives its exit code (None
    at the limit), its wall-clock seconds and the processor seconds of it and its children, which
    stay comparable while other work shares the machine."""
    limit_reached = []

    def stop(proc):
        limit_reached.append(True)
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    start = time.time()
    proc = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    timer = threading.Timer(timeout, stop, (proc,))
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    # the run's own children may outlive it; they go with its process group
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    code = None if limit_reached else proc.returncode
    processor = usage.ru_utime + usage.ru_stime
    with ACCOUNT_LOCK:
        ACCOUNT[target_name()] += processor
    return code, time.time() - start, processor


def run_one(template, filelists, duts, build, top, test, seed, args, timeout, cwd=None):
    """Gives the run's name, status, reason, figures, wall-clock seconds and processor seconds."""
    name = f"{test}.s{seed}"
    log_path = os.path.join(build, f"{top}.{name}.log")
    filelist = filelists.get(top)
    if filelist is None:
        return name, "FAILED", f"no file list for {top}", [], 0.0, 0.0
    command = template.format(
        filelist=filelist,
        top=top,
        seed=seed,
        dut=duts.get(top, top),
        work=os.path.join(build, f"{top}.{name}.work"),
        args=" ".join([f"+TEST={test}", f"+SEED={seed}"] + args),
    )
    with open(log_path, "w") as log:
        log.write(command + "\n")
        log.flush()
        code, elapsed, processor = run_measured(shlex.split(command), cwd, timeout, log)
        if code is None:
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
            code = -1
    with open(log_path, errors="replace") as log:
        output = log.read().split("\n", 1)[-1]
    results = [m for m in RESULT.finditer(output) if m.group(1) == test]
    figures = [(m.group(1), m.group(2).strip()) for m in FIGURE.finditer(output)]
    # a run passes only with its own PASSED line, no FAILED line and a clean exit
    if code == 0 and results and all(m.group(2) == "PASSED" for m in results):
        return name, "PASSED", "", figures, elapsed, processor
    reason = next((m.group(3).strip(": ") for m in results if m.group(2) == "FAILED"), "")
    if not reason:
        reason = f"exit code {code}" if code else "no result line"
    return name, "FAILED", f"{reason} (log {log_path})", figures, elapsed, processor


def main(argv=None):
    parser = argparse.ArgumentParser(prog="run_tests.py")
    parser.add_argument("--list", default="dv/tests/tests.lst")
    parser.add_argument("--known", default="dv/tests/known_issues.lst")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--filelist", action="append", default=[], help="TOP=FILE")
    parser.add_argument("--dut", action="append", default=[], help="TOP=MODULE started from random state")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--durations", default=DURATIONS, help="measured run times, to start the longest first")
    options = parser.parse_args(argv)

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

    durations = read_durations(options.durations, 1)
    digest = source_digest(os.getcwd())

    passed = failed = expected = 0
    times = []
    started = time.time()
    with job_pool(options.jobs) as pool:
        jobs = {}
        top_of = {}
        for run in runs:
            key = run_key(*run)
            job = pool.submit(durations.get(key), run_one, template, filelists, duts, options.build, *run,
                              options.timeout)
            jobs[job] = key
            top_of[job] = run[0]
        for job in concurrent.futures.as_completed(jobs):
            name, status, reason, figures, elapsed, processor = job.result()
            times.append((jobs[job], f"{processor:.1f}", status, f"{elapsed:.1f}"))
            for figure, value in figures:
                print(f"  figure {figure} = {value} ({name})")
            issue = known_reason(known, name)
            if status == "PASSED":
                passed += 1
                note = "  (listed as a known issue, now passing)" if issue is not None else ""
                print(f"PASS {top_of[job]} {name} {elapsed:.0f}s{note}", flush=True)
            elif issue is not None:
                expected += 1
                print(f"KNOWN {top_of[job]} {name}: {reason} -- known issue: {issue}", flush=True)
            else:
                failed += 1
                print(f"FAIL {top_of[job]} {name}: {reason}", flush=True)
    # results are marked as those of the sources only when no source changed during the runs
    unchanged = digest == source_digest(os.getcwd())
    write_times(os.path.join(options.build, "times.tsv"), times, digest if unchanged else None)
    print(f"{len(runs)} runs in {time.time() - started:.0f}s on {options.jobs} jobs")
    print(f"{expected} of the failures are listed known issues")
    print(f"{passed} passed, {failed + expected} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
