#!/usr/bin/env python3
"""Line, branch and cover point coverage of the RTL, from the test list run under Verilator."""

import argparse
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import (  # noqa: E402
    DURATIONS, RESULT, job_pool, known_reason, read_durations, read_known, read_list, run_key, run_measured,
    write_times,
)

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_PATTERN = "rtl/*.sv"
# Each block's figures are taken over the files of its RTL file list, common units in every block that
# lists them. These are the blocks when the Makefile names none (NAME=FILELIST:MUTANT_PREFIX).
BLOCKS = ("anode=rtl/lia_alct.f:", "cathode=rtl/lia_clct.f:clct_")
GAPS_SHOWN = 20
BRANCH_ARMS = ("case", "elsif")

BUILD_OPTIONS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "--coverage-line",
    "--coverage-user",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # Fully unrolled loops of the small cathode builds gave single C++ files that took the compiler
    # over 20 minutes; a lower unroll count keeps every build to a few minutes.
    "--unroll-count",
    "16",
    # The generated model compiles with -O1 rather than the default -Os. The cathode testbench then
    # builds in a fifth less processor time and runs as fast.
    "-MAKEFLAGS",
    "OPT_FAST=-O1",
]
# the Verilator runtime, the same in every build, is compiled once through ccache when it is installed
OBJCACHE = ["-MAKEFLAGS", "OBJCACHE=" + os.path.join(os.path.dirname(os.path.abspath(__file__)), "objcache.sh")]


class Exclusion:
    def __init__(self, number, files, first, last, start, end, reason, text):
        self.number = number
        self.files = files
        self.first = first
        self.last = last
        self.start = start
        self.end = end
        self.reason = reason
        self.text = text
        self.lines = set()
        self.excluded_lines = set()
        self.branches = set()


EXCLUSION_RANGE = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(.*)$")
EXCLUSION_REGION = re.compile(r"^(\S+)\s+/(.+?)/(?:\.\./(.+?)/)?\s+(.*)$")


def read_exclusions(path, root, problems):
    exclusions = []
    if not os.path.exists(path):
        problems.append(f"exclusion file {path} is missing")
        return exclusions
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = EXCLUSION_RANGE.match(text)
            region = None if match else EXCLUSION_REGION.match(text)
            if match:
                pattern, first, last, reason = match.groups()
                first = int(first)
                last = int(last) if last else first
                start = end = None
                if last < first:
                    problems.append(f"{where}: range ends before it starts")
                    continue
            elif region:
                pattern, start, end, reason = region.groups()
                first = last = None
                try:
                    start = re.compile(start)
                    end = re.compile(end) if end else None
                except re.error as error:
                    problems.append(f"{where}: bad expression: {error}")
                    continue
            else:
                problems.append(f"{where}: unparsed exclusion: {text}")
                continue
            if len(reason.split()) < 3:
                problems.append(f"{where}: an exclusion needs a written reason")
                continue
            files = sorted(
                os.path.relpath(name, root) for name in glob.glob(os.path.join(root, pattern))
            )
            if not files:
                problems.append(f"{where}: no file matches {pattern}")
                continue
            exclusions.append(Exclusion(where, files, first, last, start, end, reason, text))
    return exclusions


def resolve_exclusions(exclusions, root, problems):
    """Turn each exclusion into the set of (file, line) it covers."""
    for exclusion in exclusions:
        for name in exclusion.files:
            with open(os.path.join(root, name), errors="replace") as handle:
                source = handle.read().split("\n")
            if exclusion.first is not None:
                for line in range(exclusion.first, min(exclusion.last, len(source)) + 1):
                    exclusion.lines.add((name, line))
                continue
            inside = False
            for index, text in enumerate(source, 1):
                if not inside and exclusion.start.search(text):
                    exclusion.lines.add((name, index))
                    inside = exclusion.end is not None
                elif inside:
                    exclusion.lines.add((name, index))
                    if exclusion.end.search(text):
                        inside = False
            if inside:
                problems.append(f"{exclusion.number}: region in {name} has no end")


def split_defines(args):
    """Macro definitions of a run go to its build, the other arguments to the binary."""
    defines = tuple(arg for arg in args if arg.startswith("+define+"))
    rest = [arg for arg in args if not arg.startswith("+define+")]
    return defines, rest


def defined_macros(args):
    """Names of the macros that a run's arguments define."""
    return {define[len("+define+"):].split("=", 1)[0] for define in split_defines(args)[0]}


def variant_name(top, defines):
    if not defines:
        return top
    words = [re.sub(r"[^A-Za-z0-9]+", "_", define[len("+define+"):]) for define in defines]
    return "__".join([top] + words)


def build_one(root, build, variant, timeout):
    top, defines, filelist = variant
    name = variant_name(top, defines)
    folder = os.path.join(build, f"obj_{name}")
    command = (
        ["verilator"]
        + BUILD_OPTIONS
        + (OBJCACHE if shutil.which("ccache") else [])
        + list(defines)
        + ["-F", filelist, "--top-module", top, "--Mdir", folder, "-o", f"V{top}", "-j", "1"]
    )
    log_path = os.path.join(build, f"build_{name}.log")
    with open(log_path, "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        code, elapsed, processor = run_measured(command, root, timeout, log)
    binary = os.path.join(folder, f"V{top}")
    if code == 0 and os.path.exists(binary):
        return name, binary, [], elapsed, processor, log_path
    if code is None:
        return name, None, [f"build stopped after the limit of {timeout} s"], elapsed, processor, log_path
    with open(log_path, errors="replace") as log:
        errors = [line.rstrip() for line in log if line.startswith("%Error")]
    if not errors:
        errors = [f"exit code {code} without an %Error line"]
    return name, None, errors, elapsed, processor, log_path


def run_one(root, build, binary, top, test, seed, args, timeout):
    name = f"{test}.s{seed}"
    data_path = os.path.join(build, "data", f"{top}.{name}.dat")
    log_path = os.path.join(build, "logs", f"{top}.{name}.log")
    if os.path.exists(data_path):
        os.remove(data_path)
    # Random initial values before reset, as in the simulator runs. Verilator cannot limit them to the
    # device under test, so testbench variables without an initializer start random too.
    command = [binary, f"+TEST={test}", f"+SEED={seed}"] + args + [
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        f"+verilator+coverage+file+{data_path}",
    ]
    with open(log_path, "w") as log:
        log.write(shlex.join(command) + "\n")
        log.flush()
        code, elapsed, processor = run_measured(command, root, timeout, log)
        if code is None:
            log.write(f"\nwall-clock limit of {timeout} s reached\n")
            code = -1
    with open(log_path, errors="replace") as log:
        output = log.read().split("\n", 1)[-1]
    results = [m for m in RESULT.finditer(output) if m.group(1) == test]
    if code == 0 and results and all(m.group(2) == "PASSED" for m in results):
        if not os.path.exists(data_path):
            return top, name, "FAILED", f"no coverage data written (log {log_path})", elapsed, processor, None
        return top, name, "PASSED", "", elapsed, processor, data_path
    reason = next((m.group(3).strip(": ") for m in results if m.group(2) == "FAILED"), "")
    if not reason:
        reason = f"exit code {code}" if code else "no result line"
    return top, name, "FAILED", f"{reason} (log {log_path})", elapsed, processor, None


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, _, value = item.partition("\x02")
            fields[name] = value
    return fields


def span_lines(fields):
    spec = fields.get("S")
    if not spec:
        return [int(fields["l"])]
    lines = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, root, problems):
    """Sum the points of every instance into one point per source location."""
    points = collections.Counter()
    spans = {}
    point_line = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = point_line.match(line)
            if not match:
                problems.append(f"{path}:{number}: unparsed coverage line")
                continue
            fields = parse_point(match.group(1))
            if "f" not in fields or "l" not in fields or "t" not in fields:
                problems.append(f"{path}:{number}: coverage point without file, line or type")
                continue
            name = fields["f"]
            # paths are as Verilator saw them from the repository root
            if os.path.isabs(name) and name.startswith(root + os.sep):
                name = os.path.relpath(name, root)
            name = os.path.normpath(name)
            kind = fields["t"]
            if kind == "covergroup":
                label = fields.get("h", fields.get("bin", "?"))
            elif kind == "user":
                label = fields.get("o", fields.get("h", "?"))
            else:
                label = fields.get("o", "")
            key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, label)
            points[key] += int(match.group(2))
            spans[key] = span_lines(fields)
    return points, spans


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def contiguous_gaps(missed, instrumented):
    """Join unhit lines of a file into regions, skipping lines that carry no point."""
    regions = []
    for name in sorted(missed):
        lines = sorted(missed[name])
        known = sorted(instrumented[name])
        position = {line: index for index, line in enumerate(known)}
        first = previous = lines[0]
        count = 1
        for line in lines[1:]:
            if position[line] == position[previous] + 1:
                previous = line
                count += 1
                continue
            regions.append((count, name, first, previous))
            first = previous = line
            count = 1
        regions.append((count, name, first, previous))
    regions.sort(key=lambda region: (-region[0], region[1], region[2]))
    return regions


def source_text(root, name, line, cache={}):
    if name not in cache:
        try:
            with open(os.path.join(root, name), errors="replace") as handle:
                cache[name] = handle.read().split("\n")
        except OSError:
            cache[name] = []
    lines = cache[name]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def build_and_run(root, build, runs, filelists, known, jobs, build_timeout, timeout, durations, problems, times):
    """One build per testbench and set of macro definitions. Builds and runs share one pool, a build with
    its runs counted behind it, and the runs of a build start as soon as it is done, the longest first,
    so that the cores do not wait for the slowest build or the last long run."""
    started = time.time()
    by_variant = collections.OrderedDict()
    for top, test, seed, args in runs:
        defines, rest = split_defines(args)
        by_variant.setdefault((top, defines), []).append((test, seed, rest, run_key(top, test, seed, args)))
    data_files = []
    counts = collections.Counter()
    measured = []

    def weight(variant):
        """Seconds of the build and of every run behind it, or None while any of them is unmeasured."""
        top, defines = variant
        parts = [durations.get(f"build {variant_name(top, defines)}")]
        parts += [durations.get(key) for _, _, _, key in by_variant[variant]]
        return None if None in parts else sum(parts)

    # A build compiles one file at a time and takes one place in the pool like a run, so that the pool
    # never starts more processes than cores.
    with job_pool(jobs) as pool:
        builds = {}
        for top, defines in by_variant:
            if top not in filelists:
                problems.append(f"no file list for {top}")
                counts["skipped"] += len(by_variant[(top, defines)])
                continue
            variant = (top, defines, filelists[top])
            job = pool.submit(weight((top, defines)), build_one, root, build, variant, build_timeout)
            builds[job] = (top, defines)

        run_futures = {}
        for future in concurrent.futures.as_completed(builds):
            name, binary, errors, elapsed, processor, log_path = future.result()
            variant_runs = by_variant[builds[future]]
            measured.append((f"build {name}", f"{processor:.1f}", "BUILT" if binary else "FAILED", f"{elapsed:.1f}"))
            if not binary:
                problems.append(f"{name} does not build under Verilator (log {log_path})")
                print(f"BUILD FAILED {name} {elapsed:.0f}s", flush=True)
                for line in errors[:10]:
                    print(f"  {line}")
                for test, seed, _, _ in variant_runs:
                    counts["skipped"] += 1
                    print(f"NOT RUN {name} {test}.s{seed}: {name} was not built")
                continue
            print(f"BUILT {name} {elapsed:.0f}s", flush=True)
            for test, seed, rest, key in variant_runs:
                job = pool.submit(durations.get(key), run_one, root, build, binary, name, test, seed, rest, timeout)
                run_futures[job] = key
        times["builds"] = time.time() - started

        for future in concurrent.futures.as_completed(run_futures):
            top, name, status, reason, elapsed, processor, data_path = future.result()
            measured.append((run_futures[future], f"{processor:.1f}", status, f"{elapsed:.1f}"))
            issue = known_reason(known, name)
            if status == "PASSED":
                counts["passed"] += 1
                data_files.append(data_path)
                print(f"PASS {top} {name} {elapsed:.0f}s", flush=True)
            elif issue is not None:
                counts["expected"] += 1
                print(f"KNOWN {top} {name}: {reason} -- known issue: {issue}", flush=True)
            else:
                counts["failed"] += 1
                print(f"FAIL {top} {name}: {reason}", flush=True)
    times["builds and runs"] = time.time() - started
    write_times(os.path.join(build, "times.tsv"), measured)

    failed, expected, skipped = counts["failed"], counts["expected"], counts["skipped"]
    print(f"{counts['passed']} passed, {failed + expected} failed ({expected} known issues), {skipped} not run")
    if failed:
        problems.append(f"{failed} tests failed under Verilator")
    if skipped:
        problems.append(f"{skipped} tests were not run because their testbench did not build")
    return data_files


def merge(root, build, data_files, problems):
    """Merge the runs, then write the lcov file and the annotated sources for browsing."""
    merged = os.path.join(build, "merged.dat")
    commands = [
        ["verilator_coverage", "--write", merged] + sorted(data_files),
        ["verilator_coverage", "--write-info", os.path.join(build, "coverage.info"), merged],
        ["verilator_coverage", "--annotate", os.path.join(build, "annotated"), merged],
    ]
    for command in commands:
        proc = subprocess.run(command, cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if proc.returncode != 0:
            problems.append(f"{shlex.join(command[:2])} failed: {proc.stdout.strip()[-400:]}")
            return None
    return merged


def measure(points, spans, exclusions, problems):
    """Line and branch points of the RTL after exclusions, and the testbench cover points."""
    excluded_by = {}
    for exclusion in exclusions:
        for place in exclusion.lines:
            excluded_by.setdefault(place, exclusion)
    line_counts = {}
    branch_points = {}
    cover_points = {}
    for key, count in points.items():
        name, line, column, kind, label = key
        if kind in ("user", "covergroup"):
            if not fnmatch.fnmatch(name, RTL_PATTERN):
                cover_points[key] = count
            continue
        if not fnmatch.fnmatch(name, RTL_PATTERN):
            continue
        if kind not in ("line", "branch"):
            problems.append(f"unknown coverage point type {kind} at {name}:{line}")
            continue
        line_counts.setdefault(name, {})
        branch_points.setdefault(name, {})
        # Verilator files case items and else-if arms as line points, yet each is an arm of a decision
        if kind == "branch" or label in BRANCH_ARMS:
            exclusion = excluded_by.get((name, line))
            if exclusion:
                exclusion.branches.add((name, line, column, label))
            else:
                branch_points[name][(line, column, label)] = count
        for covered in spans[key]:
            exclusion = excluded_by.get((name, covered))
            if exclusion:
                exclusion.excluded_lines.add((name, covered))
                continue
            line_counts[name][covered] = max(line_counts[name].get(covered, 0), count)
    return line_counts, branch_points, cover_points


def report_files(line_counts, branch_points, report, problems):
    report.append(f"{'file':<28} {'lines':>19} {'branches':>19}")
    total = [0, 0, 0, 0]
    missed = {}
    for name in sorted(line_counts):
        lines = line_counts[name]
        branches = branch_points[name]
        line_hit = sum(1 for count in lines.values() if count)
        branch_hit = sum(1 for count in branches.values() if count)
        total[0] += line_hit
        total[1] += len(lines)
        total[2] += branch_hit
        total[3] += len(branches)
        unhit = {line for line, count in lines.items() if not count}
        if unhit:
            missed[name] = unhit
        report.append(
            f"{os.path.basename(name):<28} {line_hit:>5}/{len(lines):<5} {percent(line_hit, len(lines)):6.1f}%"
            f" {branch_hit:>5}/{len(branches):<5} {percent(branch_hit, len(branches)):6.1f}%"
        )
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    report.append(
        f"{'total':<28} {total[0]:>5}/{total[1]:<5} {line_total:6.1f}%"
        f" {total[2]:>5}/{total[3]:<5} {branch_total:6.1f}%"
    )
    report.append(f"targets: {LINE_TARGET:.0f}% of lines and {BRANCH_TARGET:.0f}% of branches")
    if total[1] == 0 or total[3] == 0:
        problems.append("no RTL line or branch point was measured")
    if line_total < LINE_TARGET:
        problems.append(f"line coverage {line_total:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_total < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_total:.1f}% is below {BRANCH_TARGET:.0f}%")
    return missed


def block_files(root, filelist):
    """The RTL files that a block's file list names, following nested lists."""
    files = set()
    folder = os.path.dirname(os.path.join(root, filelist))
    with open(os.path.join(root, filelist)) as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if word.endswith(".sv") and not word.startswith(("-", "+")):
            files.add(os.path.relpath(os.path.normpath(os.path.join(folder, word)), root))
        if word in ("-F", "-f") and index + 1 < len(words):
            nested = os.path.relpath(os.path.normpath(os.path.join(folder, words[index + 1])), root)
            files |= block_files(root, nested)
    return files


def read_blocks(items):
    """Blocks given as NAME=FILELIST:MUTANT_PREFIX; coverage takes the name and the file list."""
    blocks = []
    for item in items:
        name, _, rest = item.partition("=")
        blocks.append((name, rest.split(":", 1)[0]))
    return blocks


def report_blocks(root, blocks, line_counts, branch_points, report, problems):
    """Figures of each block over its own files and the common units it uses."""
    report.append("")
    report.append(f"{'block':<28} {'lines':>19} {'branches':>19}")
    for block, filelist in blocks:
        if not os.path.exists(os.path.join(root, filelist)):
            problems.append(f"file list {filelist} of the {block} block is missing")
            continue
        files = block_files(root, filelist)
        measured = [name for name in files if name in line_counts]
        others = set().union(*(block_files(root, other) for name, other in blocks if name != block))
        # a block is measured once a file of its own carries points
        if not any(name not in others for name in measured):
            report.append(f"{block:<28} not measured, no run reached a file of its own")
            continue
        line_hit = line_total = branch_hit = branch_total = 0
        for name in measured:
            line_hit += sum(1 for count in line_counts[name].values() if count)
            line_total += len(line_counts[name])
            branch_hit += sum(1 for count in branch_points[name].values() if count)
            branch_total += len(branch_points[name])
        lines = percent(line_hit, line_total)
        branches = percent(branch_hit, branch_total)
        report.append(
            f"{block:<28} {line_hit:>5}/{line_total:<5} {lines:6.1f}%"
            f" {branch_hit:>5}/{branch_total:<5} {branches:6.1f}%"
        )
        unmeasured = sorted(os.path.basename(name) for name in files if name not in line_counts)
        if unmeasured:
            report.append(f"  without points: {' '.join(unmeasured)}")
        if lines < LINE_TARGET:
            problems.append(f"{block} line coverage {lines:.1f}% is below {LINE_TARGET:.0f}%")
        if branches < BRANCH_TARGET:
            problems.append(f"{block} branch coverage {branches:.1f}% is below {BRANCH_TARGET:.0f}%")


def report_unmeasured(root, line_counts, report):
    silent = sorted(
        os.path.relpath(name, root)
        for name in glob.glob(os.path.join(root, RTL_PATTERN))
        if os.path.relpath(name, root) not in line_counts
    )
    report.append("")
    report.append("RTL files without a coverage point (wiring only, or in no testbench that ran)")
    report.append("  " + (" ".join(os.path.basename(name) for name in silent) if silent else "none"))


def report_exclusions(exclusions, line_counts, report, problems):
    report.append("")
    report.append("exclusions (lines, branches, reason)")
    for exclusion in exclusions:
        lines = len(exclusion.excluded_lines)
        branches = len(exclusion.branches)
        measured = any(name in line_counts for name in exclusion.files)
        note = "" if measured else "  (file not measured)"
        report.append(f"  {exclusion.number}: {lines:>4} {branches:>4}  {exclusion.reason}{note}")
        # an exclusion in a measured file that removes nothing is out of date
        if measured and lines == 0 and branches == 0:
            problems.append(f"{exclusion.number}: exclusion matches no coverage point ({exclusion.text})")
    if not exclusions:
        report.append("  none")


def report_gaps(root, line_counts, missed, report):
    instrumented = {name: set(lines) for name, lines in line_counts.items()}
    regions = contiguous_gaps(missed, instrumented)
    report.append("")
    report.append(f"largest unhit regions ({len(regions)} in all)")
    for count, name, first, last in regions[:GAPS_SHOWN]:
        span = f"{first}-{last}" if last != first else f"{first}"
        report.append(f"  {name}:{span:<10} {count:>3} lines  {source_text(root, name, first)[:60]}")


def report_cover_points(root, cover_points, filelists, report, problems):
    report.append("")
    report.append("cover points (hits, location, name)")
    for key in sorted(cover_points, key=lambda k: (k[0], k[1], k[2], k[4])):
        name, line, _, _, label = key
        count = cover_points[key]
        report.append(f"  {count:>9}  {name}:{line}  {label}")
        if not count:
            problems.append(f"cover point {label} ({name}:{line}) was never hit")
    if not cover_points:
        report.append("  none found")
        problems.append("the testbenches hold no cover property or covergroup, so no cover point can be checked")
    sources = set()
    for filelist in filelists.values():
        sources.update(testbench_sources(root, filelist))
    for source in sorted(sources):
        with open(os.path.join(root, source), errors="replace") as handle:
            if re.search(r"\bbinsof\b", handle.read()):
                problems.append(f"{source} uses binsof, which Verilator ignores, so its cross bins would be miscounted")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="coverage.py")
    parser.add_argument("--list", default="dv/tests/tests.lst")
    parser.add_argument("--known", default="dv/tests/known_issues.lst")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--filelist", action="append", default=[], help="TOP=FILE")
    parser.add_argument("--block", action="append", default=[], help="NAME=FILELIST:MUTANT_PREFIX")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--leave-out", action="append", default=[], metavar="TOP",
                        help="testbench whose runs coverage does not build or run")
    parser.add_argument("--leave-out-define", action="append", default=[], metavar="MACRO",
                        help="macro whose definition in a run's arguments leaves the run out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of a run in seconds")
    parser.add_argument("--build-timeout", type=int, default=1500, help="wall-clock limit of a build in seconds")
    parser.add_argument("--report-only", action="store_true", help="report the last merged data again")
    parser.add_argument("--durations", default=DURATIONS, help="measured run times, to start the longest first")
    options = parser.parse_args(argv)

    root = os.getcwd()
    build = os.path.abspath(options.build)
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(build, folder), exist_ok=True)
    problems = []
    filelists = dict(item.split("=", 1) for item in options.filelist)
    exclusions = read_exclusions(options.exclusions, root, problems)
    times = {}

    if options.report_only:
        merged = os.path.join(build, "merged.dat")
        if not os.path.exists(merged):
            problems.append(f"no merged data in {build}")
            return finish(problems, times)
    else:
        # ONLY selects a run by its test name or by its testbench
        runs = [r for r in read_list(options.list) if re.search(options.only, r[1]) or re.search(options.only, r[0])]
        left_out = collections.Counter(r[0] for r in runs if r[0] in options.leave_out)
        runs = [r for r in runs if r[0] not in options.leave_out]
        for top in options.leave_out:
            print(f"LEFT OUT {top}: {left_out[top]} runs of the test list not built or run")
        for macro in options.leave_out_define:
            kept = [r for r in runs if macro not in defined_macros(r[3])]
            print(f"LEFT OUT +define+{macro}: {len(runs) - len(kept)} runs of the test list not built or run")
            runs = kept
        if not runs:
            sys.exit("no test selected")
        known = read_known(options.known)

        durations = read_durations(options.durations, 2)
        os.environ["CCACHE_DIR"] = os.path.join(build, "ccache")
        print("runtime objects " + ("shared through ccache" if shutil.which("ccache") else "built in every build"))
        data_files = build_and_run(root, build, runs, filelists, known, options.jobs, options.build_timeout,
                                   options.timeout, durations, problems, times)
        if not data_files:
            problems.append("no passing run wrote coverage data")
            return finish(problems, times)
        with job_pool(1) as pool:
            merged = pool.submit(float("inf"), merge, root, build, data_files, problems).result()
        if not merged:
            return finish(problems, times)

    points, spans = read_points(merged, root, problems)
    resolve_exclusions(exclusions, root, problems)
    line_counts, branch_points, cover_points = measure(points, spans, exclusions, problems)

    report = []
    missed = report_files(line_counts, branch_points, report, problems)
    report_blocks(root, read_blocks(options.block or BLOCKS), line_counts, branch_points, report, problems)
    report_unmeasured(root, line_counts, report)
    report_exclusions(exclusions, line_counts, report, problems)
    report_gaps(root, line_counts, missed, report)
    report_cover_points(root, cover_points, filelists, report, problems)
    text = "\n".join(report)
    print(text)
    with open(os.path.join(build, "report.txt"), "w") as handle:
        handle.write(text + "\n")
    return finish(problems, times)


def testbench_sources(root, filelist):
    """Testbench files named by a file list and the headers beside them, outside rtl/."""
    sources = set()
    folder = os.path.dirname(os.path.join(root, filelist))
    with open(os.path.join(root, filelist)) as handle:
        for word in handle.read().split():
            if word.startswith(("-", "+")) or not word.endswith((".sv", ".svh")):
                continue
            path = os.path.relpath(os.path.normpath(os.path.join(folder, word)), root)
            if not path.startswith("rtl/") and os.path.exists(os.path.join(root, path)):
                sources.add(path)
    for path in list(sources):
        for header in glob.glob(os.path.join(root, os.path.dirname(path), "*.svh")):
            sources.add(os.path.relpath(header, root))
    return sources


def finish(problems, times):
    print(", ".join(f"{step} {seconds:.0f}s" for step, seconds in times.items()))
    for problem in problems:
        print(f"ERROR {problem}")
    print("coverage FAILED" if problems else "coverage PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
