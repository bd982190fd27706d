#!/usr/bin/env python3
"""Run the targets of CI side by side in one pool of processes, the longest jobs first."""

import argparse
import importlib.util
import os
import shlex
import sys
import threading
import time
import traceback

sys.dont_write_bytecode = True
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import run_tests  # noqa: E402

COMMAND_TIMEOUT = 7200
LOG_TAIL = 30


def load(name, path):
    spec = importlib.util.spec_from_file_location(name, os.path.join(HERE, path))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


class ThreadStreams:
    """Standard output that goes to the log of the target whose thread writes."""

    def __init__(self, default):
        self.default = default
        self.local = threading.local()

    def stream(self):
        return getattr(self.local, "stream", None) or self.default

    def write(self, text):
        return self.stream().write(text)

    def flush(self):
        self.stream().flush()


def run_command(target, log_path, timeout):
    command = ["make", "-s", "--no-print-directory", target]
    with open(log_path, "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        code, elapsed, processor = run_tests.run_measured(command, None, timeout, log)
        if code is None:
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
    return code, elapsed, processor


def command_group(pool, build, group, targets, durations, times):
    """Each make target of a group is one job of the pool; the group passes when every one passes."""
    if not targets:
        print(f"no make targets given for {group}")
        return 1
    folder = os.path.join(build, group)
    os.makedirs(folder, exist_ok=True)
    jobs = {}
    for target in targets:
        log_path = os.path.join(folder, f"{target}.log")
        jobs[target] = (pool.submit(durations.get(f"make {target}"), run_command, target, log_path,
                                    COMMAND_TIMEOUT), log_path)
    failed = 0
    for target, (job, log_path) in jobs.items():
        code, elapsed, processor = job.result()
        times.append((f"make {target}", f"{processor:.1f}", "PASSED" if code == 0 else "FAILED", f"{elapsed:.1f}"))
        with open(log_path, errors="replace") as log:
            output = log.read().split("\n", 1)[-1].rstrip()
        if code == 0:
            print(f"PASS make {target} {elapsed:.0f}s")
            if output:
                print(output)
            continue
        failed += 1
        reason = "wall-clock limit reached" if code is None else f"exit code {code}"
        print(f"FAIL make {target} {elapsed:.0f}s: {reason} (log {log_path})")
        print("\n".join(output.split("\n")[-LOG_TAIL:]))
    print(f"{group}: {len(targets) - failed} of {len(targets)} make targets passed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/ci")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--commands", action="append", default=[], metavar="TARGET=MAKE_TARGETS",
                        help="a target made of make targets, each one job")
    parser.add_argument("--test", required=True, help="arguments of run_tests.py")
    parser.add_argument("--coverage", required=True, help="arguments of coverage.py")
    parser.add_argument("--mutants", required=True, help="arguments of mutants/run.py, after make test")
    parser.add_argument("--durations", default=run_tests.DURATIONS)
    options = parser.parse_args()

    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    coverage = load("lia_coverage", os.path.join("coverage", "coverage.py"))
    mutants = load("lia_mutants", os.path.join("mutants", "run.py"))
    durations = run_tests.read_durations(options.durations, 1)
    streams = ThreadStreams(sys.stdout)
    console = sys.stdout
    sys.stdout = streams
    times = []
    tested = threading.Event()

    def test():
        try:
            return run_tests.main(shlex.split(options.test))
        finally:
            tested.set()

    targets = []
    for item in options.commands:
        name, _, words = item.partition("=")
        targets.append((name, lambda name=name, words=words: command_group(
            pool, build, name, words.split(), durations, times)))
    targets += [
        ("test", test),
        ("coverage", lambda: coverage.main(shlex.split(options.coverage))),
        ("mutants", lambda: mutants.main(shlex.split(options.mutants), tested)),
    ]
    results = {}

    def drive(name, function):
        run_tests.TARGET.name = name
        log_path = os.path.join(build, f"{name}.log")
        started = time.time()
        with open(log_path, "w", buffering=1) as log:
            streams.local.stream = log
            try:
                code = function()
            except SystemExit as stop:
                code = stop.code if isinstance(stop.code, int) else 1
                if not isinstance(stop.code, int):
                    print(stop.code)
            except Exception:
                code = 1
                print(traceback.format_exc())
            streams.local.stream = None
        elapsed = time.time() - started
        results[name] = (code == 0, elapsed)
        status = "passed" if code == 0 else "FAILED"
        console.write(f"== {name} {status} in {elapsed:.0f} s, load {load_average()}\n")
        console.flush()

    started = time.time()
    console.write(f"ci in one pool of {options.jobs} jobs, load {load_average()}\n")
    console.flush()
    with run_tests.PriorityPool(options.jobs) as pool:
        run_tests.SHARED = pool
        threads = [threading.Thread(target=drive, args=target) for target in targets]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
    sys.stdout = console
    run_tests.write_times(os.path.join(build, "times.tsv"), times)

    for name, _ in targets:
        print(f"\n==== {name}")
        with open(os.path.join(build, f"{name}.log"), errors="replace") as log:
            sys.stdout.write(log.read())
    print(f"\n{'target':<16} {'result':<8} {'wall s':>8} {'processor s':>12}")
    for name, _ in targets:
        passed, elapsed = results.get(name, (False, 0.0))
        processor = run_tests.ACCOUNT.get(name, 0.0)
        print(f"{name:<16} {'passed' if passed else 'FAILED':<8} {elapsed:>8.0f} {processor:>12.0f}")
    print(f"ci took {time.time() - started:.0f} s")
    failed = [name for name, _ in targets if not results.get(name, (False,))[0]]
    if failed:
        print(f"failed: {' '.join(failed)}")
        return 1
    return 0


def load_average():
    with open("/proc/loadavg") as handle:
        return " ".join(handle.read().split()[:3])


if __name__ == "__main__":
    sys.exit(main())
