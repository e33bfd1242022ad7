#!/usr/bin/env python3
"""RTL line and branch coverage per build and unit, and the cover points of the test plan."""
import collections
import fnmatch
import pathlib
import re
import sys

TARGET = 90.0
ARMS = {"if", "else", "elsif", "case", "default"}

root, build = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
exclusions = root / "dv/tests/cases/coverage_exclusions"

# Data files of each build: the top-level runs and the unit testbenches of the same configuration
SOURCES = {
    "calendar": ["dv_tb/*.dat", "dv_unit_book/coverage.dat", "dv_unit_syst/calendar/coverage.dat",
                 "dv_unit_regs/calendar/coverage.dat"],
    "ratio": ["dv_tb_ratio/*.dat", "dv_unit_syst/ratio/coverage.dat",
              "dv_unit_regs/ratio/coverage.dat"],
}
LISTS = {"calendar": "dv/tests/cases/calendar.list", "ratio": "dv/tests/cases/ratio.list"}


def points(path):
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            yield fields, int(match.group(2))


def assertion_blocks():
    """Line ranges of the assertion block at the end of every RTL file."""
    blocks = []
    for path in sorted((root / "rtl").rglob("*.sv")):
        first = None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.strip() == "`ifndef SYNTHESIS":
                first = number
            elif text.strip().startswith("`endif") and first:
                blocks.append((str(path.relative_to(root)), first, number))
                first = None
    return blocks


def read_exclusions():
    code, cover = [], []
    for number, text in enumerate(exclusions.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        words = text.split(None, 3)
        if words[0] == "cover" and len(words) == 4:
            cover.append([words[1], words[2], words[3], 0])
        elif words[0] == "assertions" and len(words) > 1:
            code += [[file, first, last, text, 0] for file, first, last in assertion_blocks()]
        elif re.match(r"^rtl/\S+:\d+(-\d+)?$", words[0]) and len(words) > 1:
            file, lines = words[0].split(":")
            first, _, last = lines.partition("-")
            code.append([file, int(first), int(last or first), text, 0])
        else:
            sys.exit(f"coverage_exclusions:{number}: not understood: {text}")
    return code, cover


code_excluded, cover_excluded = read_exclusions()
failed = False

for name, patterns in SOURCES.items():
    rtl = {line for line in (root / f"rtl/rft_{name}.f").read_text().split() if not line.startswith("+")}
    runs = sum(1 for line in (root / LISTS[name]).read_text().splitlines()
               if line.strip() and not line.startswith("#"))
    files = []
    for pattern in patterns:
        found = sorted(build.glob(pattern))
        if not found or (pattern.endswith("*.dat") and len(found) != runs):
            print(f"FAIL coverage {name}: {len(found)} data files for {pattern}")
            failed = True
        files += found

    # Instances of one module are merged: a point is hit when any instance in any run hit it
    code = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for path in files:
        for fields, count in points(path):
            if fields.get("t") == "covergroup":
                cover[fields["h"]] += count
                continue
            file = pathlib.Path(fields.get("f", ""))
            file = str(file.relative_to(root)) if file.is_relative_to(root) else str(file)
            if file not in rtl:
                continue
            kind = "branch" if fields["t"] == "branch" or fields.get("o") in ARMS else "line"
            key = (kind, file, int(fields["l"]), fields.get("n"), fields.get("o"))
            code[key] += count

    # Exclusions, each with its reason in dv/tests/cases/coverage_exclusions
    kept = {}
    for key, count in code.items():
        rule = next((r for r in code_excluded if r[0] == key[1] and r[1] <= key[2] <= r[2]), None)
        if rule:
            rule[4] += 1
        else:
            kept[key] = count

    totals = collections.defaultdict(lambda: [0, 0])
    units = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    for (kind, file, *_), count in kept.items():
        parts = file.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        for table in (totals, units[unit]):
            table[kind][0] += count > 0
            table[kind][1] += 1

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    print(f"== {name} build: {len(files)} data files")
    print(f"{'unit':<8} {'lines':>17} {'branches':>17}")
    for unit in sorted(units):
        row = units[unit]
        print(f"{unit:<8} {row['line'][0]:>6}/{row['line'][1]:<5} {percent(row['line']):5.1f}%"
              f" {row['branch'][0]:>6}/{row['branch'][1]:<5} {percent(row['branch']):5.1f}%")
    for kind, label in (("line", "lines"), ("branch", "branches")):
        print(f"{name} {label}: {totals[kind][0]}/{totals[kind][1]} {percent(totals[kind]):.1f}%"
              f" (target {TARGET:.0f}%)")
        if percent(totals[kind]) < TARGET:
            failed = True

    with open(build / f"uncovered-{name}.txt", "w") as out:
        for (kind, file, line, column, arm), count in sorted(kept.items(), key=lambda k: k[0][1:3]):
            if count == 0:
                out.write(f"{file}:{line} {kind} {arm}\n")

    # Cover points of the test plan
    hit = excluded = 0
    for bin_name, count in sorted(cover.items()):
        rule = next((r for r in cover_excluded if r[0] == name and fnmatch.fnmatch(bin_name, r[1])),
                    None)
        if rule:
            rule[3] += 1
            excluded += 1
        elif count:
            hit += 1
        else:
            print(f"HOLE {name} {bin_name}")
    print(f"{name} cover points: {hit}/{len(cover) - excluded} bins hit, {excluded} excluded")
    if not cover:
        print(f"FAIL coverage {name}: no cover points in the data")
        failed = True

# An exclusion that matches nothing is out of date
matched = collections.defaultdict(int)
for rule in code_excluded:
    matched[rule[3]] += rule[4]
for text, count in matched.items():
    if count == 0:
        print(f"FAIL stale exclusion: {text}")
        failed = True
for build_name, pattern, reason, count in cover_excluded:
    if count == 0:
        print(f"FAIL stale exclusion: cover {build_name} {pattern}")
        failed = True

sys.exit(1 if failed else 0)
