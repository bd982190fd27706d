#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each line's fault from a fixed operator list.

Writes rows to the mutant table. Existing rows are kept; a later draw only adds
rows with new numbers. The draw is seeded, so the same sources give the same rows.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys

# units of each block by file-name prefix; the anode list is the one of the first draw
BLOCKS = {
    "alct": {
        "units": {
            "fast": ["lia_fast"],
            "input": ["lia_input"],
            "pattern": ["lia_pattern"],
            "ghost_sort": ["lia_ghost", "lia_sort"],
            "match": ["lia_ring", "lia_match", "lia_derand"],
            "readout": ["lia_readout", "lia_crc"],
            "cfg": ["lia_cfg", "lia_tap", "lia_spy"],
        },
        "per_unit": 2,
        "extra": 1,
    },
    # the cathode's own files only; lia_clct_pkg and lia_clct_reg_pkg hold no logic
    "clct": {
        "units": {
            "clct_input": ["lia_clct_input", "lia_clct_triad"],
            "clct_pattern": ["lia_clct_pattern"],
            "clct_ghost_sort": ["lia_clct_ghost_sort"],
            "clct_cfg": ["lia_clct_cfg"],
        },
        "per_unit": 3,
        "extra": 3,
    },
    # the correlator's own files; its package holds the configuration's reset values
    "corr": {
        "units": {
            "corr_input": ["lia_corr_input", "lia_corr_capture", "lia_corr_check", "lia_corr_history", "lia_corr_delay"],
            "corr_match": ["lia_corr_match", "lia_corr_merge"],
            "corr_cfg": ["lia_corr_cfg", "lia_corr_pkg", "lia_corr_reg_pkg"],
        },
        "per_unit": 4,
        "extra": 3,
    },
}

# fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    ("==", "!=", r"(?<![=!<>])==(?!=)"),
    ("!=", "==", r"!=(?!=)"),
    ("&&", "||", r"&&"),
    ("||", "&&", r"\|\|"),
    (">=", ">", r"(?<![<>=])>=(?!=)"),
    ("<", "<=", r"(?<![<>=])<(?![<=])"),
    (">", ">=", r"(?<![<>=-])>(?![>=])"),
    ("+", "-", r"(?<![+\[:])\+(?![+:])"),
    ("1'b1", "1'b0", r"1'b1"),
    ("1'b0", "1'b1", r"1'b0"),
    ("!", "", r"!(?!=)"),
    ("~", "", r"~(?![&|^])"),
    ("&", "|", r"(?<![&|])&(?![&|])"),
    ("|", "&", r"(?<![&|])\|(?![&|])"),
]

CONTROL = re.compile(
    r"state|valid|ready|count|ptr|pointer|pending|busy|phase|done|req|fire|armed|head|tail|"
    r"empty|full|load|enable|commit|shift|capture|update|start|stop|last|left|open|wait|hold",
    re.I,
)
SKIP = re.compile(
    r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|module\b|import\b|"
    r"`|end\w*\b|begin\b|assert\b|a_\w+\s*:|\.\w+\(|for\s*\()"
)
# widths of casts, such as (W + 1)'(x), are sizes rather than logic
CAST_WIDTH = re.compile(r"\([^()]*\)'\(")


def eligible_lines(path):
    rows = []
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if in_assertions:
                if stripped.startswith("`endif"):
                    in_assertions = False
                continue
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code):
                continue
            for old, new, pattern in OPERATORS:
                if operator_matches(code, pattern):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((path, number, kind))
                    break
    return rows


def operator_matches(code, pattern):
    blocked = [range(m.start(), m.end()) for m in CAST_WIDTH.finditer(code)]
    return [m for m in re.finditer(pattern, code) if not any(m.start() in span for span in blocked)]


def mutate(text, seed_words):
    code = text.split("//", 1)[0]
    for old, new, pattern in OPERATORS:
        matches = operator_matches(code, pattern)
        if matches:
            pick = int(hashlib.sha256(seed_words.encode()).hexdigest(), 16) % len(matches)
            match = matches[pick]
            return old, new, text[: match.start()] + new + text[match.end():]
    return None


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = f"/tmp/lia_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(hashlib.sha512(str(seed).encode()).digest() * 4096)
    proc = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    os.remove(source)
    return [line for line in proc.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="alct")
    parser.add_argument("--per-unit", type=int, help="lines of each class per unit, the block's own by default")
    parser.add_argument("--extra", type=int, help="further lines of each class from all units of the block")
    parser.add_argument("--kind", choices=["control", "data", "both"], default="both", help="class of the lines drawn")
    parser.add_argument("--tests", default="dv/mutants/unit_tests.txt")
    options = parser.parse_args()
    block = BLOCKS[options.block]
    units = block["units"]
    per_unit = block["per_unit"] if options.per_unit is None else options.per_unit
    extra = block["extra"] if options.extra is None else options.extra
    kinds = ("control", "data") if options.kind == "both" else (options.kind,)

    tests = {}
    with open(options.tests) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                unit, test = line.split(None, 1)
                tests[unit] = test.strip()

    note = "# deliberate test bugs: each row is one fault planted in a copy of the RTL to check that the tests catch it"
    header = "id\tunit\tclass\tfile\tline\told\tnew\ttest"
    existing = []
    if os.path.exists(options.table):
        with open(options.table) as handle:
            existing = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith(("#", "id\t"))]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    # rows that did not build have left the table, so number on from the highest id
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1

    pool = {}
    for unit, prefixes in units.items():
        for name in sorted(os.listdir(options.rtl)):
            if name.endswith(".sv") and any(name.startswith(p) for p in prefixes):
                for path, number, kind in eligible_lines(os.path.join(options.rtl, name)):
                    if (path, str(number)) not in taken:
                        pool.setdefault((unit, kind), []).append(f"{path}:{number}")

    drawn = []
    for unit in units:
        for kind in kinds:
            for item in shuf(pool.get((unit, kind), []), per_unit, f"{options.seed}-{unit}-{kind}"):
                drawn.append((unit, kind, item))
    for kind in kinds:
        rest = [
            f"{unit}|{item}"
            for (unit, k), items in pool.items()
            if k == kind
            for item in items
            if (unit, kind, item) not in drawn
        ]
        for entry in shuf(rest, extra, f"{options.seed}-all-{kind}"):
            unit, item = entry.split("|", 1)
            drawn.append((unit, kind, item))

    rows = [note, header] + existing
    for unit, kind, item in drawn:
        path, number = item.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        result = mutate(text, item)
        if result is None:
            continue
        old_op, new_op, mutated = result
        rows.append(
            "\t".join(
                [f"M{next_id:02d}", unit, kind, path, number, text.strip(), mutated.strip(), tests[unit]]
            )
        )
        next_id += 1
    with open(options.table, "w") as handle:
        handle.write("\n".join(rows) + "\n")
    print(f"{len(rows) - 2} rows in {options.table}")


if __name__ == "__main__":
    sys.exit(main())
