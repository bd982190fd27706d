#!/usr/bin/env python3
"""Write the table of run times that the runners read to start the longest runs first."""

import argparse
import os
import sys

HEADER = """\
# Processor seconds of each run in make test (simulator) and make coverage (Verilator build and run), and
# of each make target that make ci runs as one job (lint, elab, formal and mutant proofs), taken from the
# times.tsv files of one full make ci and written by dv/coverage/durations.py. The runners use them only to
# start the longest jobs first, and a job missing here starts before all others.
# <run, build or make target><TAB>simulator or make target<TAB>verilator
"""


def read_times(path):
    times = {}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or len(fields) < 2:
                continue
            times[fields[0]] = float(fields[1])
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="build/test/times.tsv")
    parser.add_argument("--coverage", default="build/coverage/times.tsv")
    parser.add_argument("--ci", default="build/ci/times.tsv", help="times of the make targets of make ci")
    parser.add_argument("--out", default="dv/coverage/durations.tsv")
    options = parser.parse_args()

    for path in (options.test, options.coverage, options.ci):
        if not os.path.exists(path):
            sys.exit(f"{path} is missing: run make ci in full first")
    simulator = read_times(options.test)
    simulator.update(read_times(options.ci))
    verilator = read_times(options.coverage)
    with open(options.out, "w") as handle:
        handle.write(HEADER)
        for key in sorted(set(simulator) | set(verilator)):
            cells = [f"{table[key]:.0f}" if key in table else "" for table in (simulator, verilator)]
            handle.write("\t".join([key] + cells) + "\n")
    print(f"{options.out}: {len(simulator)} simulator runs and make targets, {len(verilator)} Verilator builds and runs")


if __name__ == "__main__":
    sys.exit(main())
