#!/usr/bin/env python3
"""Run one simulation on one core: sim_run.py WORK SIM_ARGUMENT...

A plain poppy sim uses every core it sees. While the other cores are busy with other runs,
a short run then takes up to three times the processor time of the same run on one core.
The batch mode with a single row on one core runs the same simulation, so every run goes
through it. WORK keeps the batch's files, with the row's output of a run that the runner
stopped at its wall-clock limit.
"""

import os
import re
import shutil
import subprocess
import sys

# the runners hold the wall-clock limits, so the batch's own are set beyond them
LIMIT_SECONDS = 86400
RECORD = re.compile(r"^0 V EXIT status=(\d+)$")


def main(argv):
    if len(argv) < 2:
        sys.exit("usage: sim_run.py WORK SIM_ARGUMENT...")
    work, arguments = argv[0], argv[1:]

    # a row is one line of words
    for argument in arguments:
        if not argument or any(character.isspace() for character in argument):
            sys.exit(f"sim_run.py: argument {argument!r} cannot stand in a batch row")

    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    lanes = os.path.join(work, "lanes")
    out = os.path.join(work, "out")
    with open(lanes, "w") as handle:
        handle.write(" ".join(arguments) + "\n")

    batch = subprocess.run(
        ["poppy", "batch", "--plain", "--lanes", lanes, "--out", out, "-j", "1",
         "--timeout", str(LIMIT_SECONDS), "--compile-timeout", str(LIMIT_SECONDS)],
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace",
    )

    # row output, then its messages
    for name in ("stdout", "stderr"):
        path = os.path.join(out, "rows", "0", name)
        if os.path.exists(path):
            with open(path, errors="replace") as handle:
                sys.stdout.write(handle.read())
    sys.stdout.flush()

    # exit status of the row, anything else fails
    records = []
    path = os.path.join(out, "records.txt")
    if os.path.exists(path):
        with open(path) as handle:
            records = [line.strip() for line in handle if line.strip()]
    match = RECORD.match(records[0]) if len(records) == 1 else None
    status = int(match.group(1)) if match else None
    if status is None or (status == 0 and batch.returncode != 0):
        sys.stdout.write(batch.stdout)
        print(f"sim_run.py: batch exit code {batch.returncode}, records {records or 'missing'}")
        return 125
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
