#!/usr/bin/env python3
"""Write the table of run times that the runners read to start the longest runs first."""

import argparse
import os
import sys

HEADER = """\
# Processor seconds of each run in make test (simulator) and make coverage (Verilator build and run),
# taken from the times.tsv files of one full run of each and written by dv/coverage/durations.py. The
# runners use them only to start the longest runs first, and a run missing here starts before all others.
# <run or build><TAB>simulator<TAB>verilator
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
    parser.add_argument("--out", default="dv/coverage/durations.tsv")
    options = parser.parse_args()

    for path in (options.test, options.coverage):
        if not os.path.exists(path):
            sys.exit(f"{path} is missing: run make test and make coverage in full first")
    simulator = read_times(options.test)
    verilator = read_times(options.coverage)
    with open(options.out, "w") as handle:
        handle.write(HEADER)
        for key in sorted(set(simulator) | set(verilator)):
            cells = [f"{table[key]:.0f}" if key in table else "" for table in (simulator, verilator)]
            handle.write("\t".join([key] + cells) + "\n")
    print(f"{options.out}: {len(simulator)} simulator runs, {len(verilator)} Verilator builds and runs")


if __name__ == "__main__":
    sys.exit(main())
