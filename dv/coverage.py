#!/usr/bin/env python3
# =============================================================================
# coverage.py : merged line, branch and cover-point figures per unit
# =============================================================================
"""Merges the coverage data that the last coverage run of run_tests.py left in
each bench folder, and prints hit, total and percent of the RTL's lines and
branches per unit and for the whole block, then the cover points of the test
plan. It fails on missing data, on a figure below the target and on a cover
point never hit, except for misses listed in dv/cover/misses.txt."""

import argparse
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

from run_tests import load_xfail, plain_benches

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
DATA_SUFFIX = ".cov.dat"
EXCLUSIONS = os.path.join(ROOT, "dv", "cover", "exclusions.txt")
MISSES = os.path.join(ROOT, "dv", "cover", "misses.txt")
COVER_DIR = "dv/cover/"
ARMS = ("if", "elsif", "else", "case")
COVER_RE = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property", re.M)


# =============================================================================
# Units
# =============================================================================

def read_flist(path, seen=None):
    files = []
    seen = seen if seen is not None else set()
    if path in seen:
        return files
    seen.add(path)
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.startswith("-f "):
                files += read_flist(line[3:].strip(), seen)
            elif line.endswith((".sv", ".svh", ".v")):
                files.append(line)
    return files


def unit_map():
    """Each RTL file belongs to the smallest unit build that lists it. Files
    of rtl/common.f form the group 'common' wherever they are instantiated."""
    common = set(read_flist("rtl/common.f"))
    builds = {}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "hv_*.f"))):
        name = os.path.basename(path)[:-2]
        builds[name] = set(read_flist(os.path.relpath(path, ROOT)))
    owner = {}
    for name, files in sorted(builds.items(), key=lambda item: len(item[1])):
        for path in files - common:
            owner.setdefault(path, name)
    for path in common:
        owner[path] = "common"
    return owner


# =============================================================================
# Data
# =============================================================================

PLAIN = plain_benches()


def script_tests(bench):
    """Tests of a bench that run a Python script rather than its binary"""
    names = set()
    spec = os.path.join(ROOT, "dv", bench, "tests.txt")
    if os.path.isfile(spec):
        for line in open(spec):
            fields = line.split("#", 1)[0].split()
            if len(fields) > 1 and fields[1] == "py":
                names.add(fields[0])
    return names


def find_data(build_root, xfail):
    """Data files of each bench that are newer than its binary, and the tests
    that ran with that binary but left no data."""
    data, stale, missing, plain = [], 0, [], []
    for mdir in sorted(glob.glob(os.path.join(build_root, "*"))):
        bench = os.path.basename(mdir)
        binary = os.path.join(mdir, f"tb_{bench}")
        if not os.path.isfile(binary):
            continue
        built = os.path.getmtime(binary)
        instrumented = any("VM_COVERAGE = 1" in open(mk, errors="replace").read()
                           for mk in glob.glob(os.path.join(mdir, "*_classes.mk")))
        if bench in PLAIN:
            continue
        scripts = script_tests(bench)
        for log in sorted(glob.glob(os.path.join(mdir, "*.log"))):
            test = os.path.basename(log)[:-4]
            if test == "build" or test in scripts or os.path.getmtime(log) < built:
                continue
            path = os.path.join(mdir, test + DATA_SUFFIX)
            if not instrumented:
                plain.append(f"{bench}/{test}")
            elif os.path.isfile(path) and os.path.getmtime(path) >= built:
                data.append(path)
            elif f"{bench}/{test}" not in xfail:
                missing.append(f"{bench}/{test}")
        for path in glob.glob(os.path.join(mdir, "*" + DATA_SUFFIX)):
            if os.path.getmtime(path) < built:
                stale += 1
    return data, stale, missing, plain


def parse_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = {}
            for part in key.split("\001")[1:]:
                name, _, value = part.partition("\002")
                fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def span(fields):
    lines = set()
    for item in filter(None, fields.get("S", "").split(",")):
        low, _, high = item.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {int(fields["l"])}


# =============================================================================
# Exclusions and known misses
# =============================================================================

def load_exclusions():
    """One exclusion a line: a file pattern, the text that the point's first
    source line contains in double quotes, then the reason."""
    rules = []
    if not os.path.isfile(EXCLUSIONS):
        return rules
    for number, line in enumerate(open(EXCLUSIONS), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        found = re.match(r'(\S+)\s+"([^"]+)"\s+(.+)', line)
        if not found:
            sys.exit(f"coverage: {EXCLUSIONS}:{number}: want FILE \"TEXT\" REASON")
        rules.append({"file": found[1], "text": found[2], "reason": found[3], "used": 0})
    return rules


def load_misses():
    """One known miss a line: a unit and 'lines' or 'branches' with the
    figure, or a cover point with 0, then the reason."""
    misses = {}
    if not os.path.isfile(MISSES):
        return misses
    for number, line in enumerate(open(MISSES), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        if fields[0].startswith("cp_") and len(fields) >= 3:
            misses[fields[0]] = (float(fields[1]), " ".join(fields[2:]))
        elif len(fields) == 4 and fields[1] in ("lines", "branches"):
            misses[(fields[0], fields[1])] = (float(fields[2]), fields[3])
        else:
            sys.exit(f"coverage: {MISSES}:{number}: want UNIT lines|branches FIGURE REASON "
                     "or COVER_POINT 0 REASON")
    return misses


# =============================================================================
# Figures
# =============================================================================

def source_line(cache, path, number):
    if path not in cache:
        full = os.path.join(ROOT, path)
        cache[path] = open(full, errors="replace").read().split("\n") if os.path.isfile(full) else []
    text = cache[path]
    return text[number - 1] if 0 < number <= len(text) else ""


def figures(points, owner, rules):
    """Lines are the source lines of Verilator's line points, hit when any
    point that lists them was hit in any instance. Branches are the arms of
    every if and case (line points of kind if, elsif, else and case) and both
    outcomes of every if without an else and every ?: (branch points)."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    detail = defaultdict(int)
    cache = {}
    for point in points:
        path = point["f"]
        if not path.startswith("rtl/") or point.get("t") not in ("line", "branch"):
            continue
        number = int(point["l"])
        text = source_line(cache, path, number)
        rule = next((r for r in rules if fnmatch.fnmatch(path, r["file"]) and r["text"] in text),
                    None)
        if rule:
            rule["used"] += 1
            continue
        kind = point.get("o", "")
        if point["t"] == "line":
            for line in span(point):
                lines[(path, line)] = max(lines[(path, line)], point["count"])
            detail[(path, number, point.get("S", str(number)))] += point["count"]
            if kind in ARMS:
                branches[(path, number, point.get("n"), kind)] += point["count"]
        else:
            branches[(path, number, point.get("n"), kind)] += point["count"]

    table = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        for unit in (owner.get(path, "other"), "total"):
            table[unit][0] += count > 0
            table[unit][1] += 1
    for (path, *_), count in branches.items():
        for unit in (owner.get(path, "other"), "total"):
            table[unit][2] += count > 0
            table[unit][3] += 1

    holes = defaultdict(list)
    for (path, number, spans), count in detail.items():
        if count == 0:
            size = len(span({"S": spans, "l": number}))
            holes[owner.get(path, "other")].append((size, path, number, spans))
    return table, holes


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cover_points(points):
    """Cover properties of dv/cover by name, summed over instances and
    tests, and the names that the files declare."""
    declared = {}
    for path in sorted(glob.glob(os.path.join(ROOT, COVER_DIR, "*.sv"))):
        unit = os.path.basename(path)[:-len("_cover.sv")]
        for name in COVER_RE.findall(open(path).read()):
            declared[name] = unit
    counts = {}
    design = defaultdict(int)
    for point in points:
        if point.get("t") != "user":
            continue
        if point["f"].startswith(COVER_DIR):
            counts[point["o"]] = counts.get(point["o"], 0) + point["count"]
        elif point["f"].startswith("rtl/"):
            design[(point["f"], point["o"])] += point["count"]
    return declared, counts, design


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"),
                        help="folder of the test run, one subfolder a bench")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--holes", type=int, default=0,
                        help="list the largest never-hit blocks of each unit below target")
    parser.add_argument("--annotate", action="store_true",
                        help="write annotated sources with verilator_coverage")
    opts = parser.parse_args()

    if not shutil.which("verilator_coverage"):
        print("coverage: verilator_coverage is not on the path")
        return 1
    for bench, reason in sorted(PLAIN.items()):
        print(f"coverage: {bench} built without coverage: {reason}")
    data, stale, missing, plain = find_data(opts.build, load_xfail())
    failures = []
    if plain:
        failures.append(f"{len(plain)} tests ran on benches built without coverage, "
                        f"for example {plain[0]}")
    if missing:
        failures.append(f"{len(missing)} tests left no coverage data: {' '.join(missing[:8])}")
    if not data:
        print(f"coverage: no coverage data in {opts.build}")
        for failure in failures:
            print(f"FAIL  {failure}")
        return 1

    os.makedirs(opts.out, exist_ok=True)
    merged = os.path.join(opts.out, "merged.dat")
    listing = os.path.join(opts.out, "inputs.txt")
    with open(listing, "w") as handle:
        handle.write("\n".join(data) + "\n")
    proc = subprocess.run(["verilator_coverage", "--write", merged] + data,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0 or not os.path.isfile(merged):
        print(proc.stdout[-2000:])
        print("coverage: verilator_coverage --write failed")
        return 1
    if opts.annotate:
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(opts.out, "annotated"),
                        "--annotate-min", "1", merged],
                       stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, cwd=ROOT)

    points = parse_points(merged)
    rules = load_exclusions()
    misses = load_misses()
    table, holes = figures(points, load_owner_checked(failures), rules)

    print(f"coverage: {len(data)} data files merged, {stale} older files left out")
    print(f"{'Unit':<12} {'Lines':>13} {'%':>6}  {'Branches':>13} {'%':>6}  Status")
    units = sorted(u for u in table if u not in ("common", "total", "other"))
    units += [u for u in ("common", "other", "total") if u in table]
    below = []
    for unit in units:
        line_hit, line_total, arm_hit, arm_total = table[unit]
        status = []
        for kind, hit, total in (("lines", line_hit, line_total),
                                 ("branches", arm_hit, arm_total)):
            figure = percent(hit, total)
            if total == 0:
                status.append(f"no {kind}")
                failures.append(f"{unit}: no {kind} in the data")
            elif figure < TARGET:
                known = misses.get((unit, kind))
                if known and figure + 0.05 >= known[0]:
                    status.append(f"{kind} known miss")
                else:
                    status.append(f"{kind} below {TARGET:.0f}%")
                    failures.append(f"{unit}: {kind} {figure:.1f}% below {TARGET:.0f}%")
                    if unit != "total":
                        below.append(unit)
        print(f"{unit:<12} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f}  "
              f"{arm_hit:>6}/{arm_total:<6} {percent(arm_hit, arm_total):>6.1f}  "
              f"{', '.join(status) or 'ok'}")

    declared, counts, design = cover_points(points)
    print()
    print(f"{'Cover point':<32} {'Unit':<10} {'Hits':>10}  Status")
    for name, unit in sorted(declared.items(), key=lambda item: (item[1], item[0])):
        if name not in counts:
            status = "not in the data"
            failures.append(f"{name}: not in the data")
        elif counts[name] > 0:
            status = "ok"
        elif name in misses:
            status = "known miss"
        else:
            status = "never hit"
            failures.append(f"{name}: never hit")
        print(f"{name:<32} {unit:<10} {counts.get(name, 0):>10}  {status}")
    unhit = sorted(f"{os.path.basename(path)}:{name}" for (path, name), count in design.items()
                   if count == 0)
    print(f"design cover properties in the RTL: {len(design)}, never hit: "
          f"{', '.join(unhit) or 'none'}")

    for rule in rules:
        print(f"exclusion: {rule['file']} \"{rule['text']}\": {rule['used']} points, "
              f"{rule['reason']}")
        if rule["used"] == 0:
            failures.append(f"exclusion {rule['file']} \"{rule['text']}\" matches no point")
    for key, (figure, reason) in sorted(misses.items(), key=str):
        name = key if isinstance(key, str) else f"{key[0]} {key[1]}"
        print(f"known miss: {name} {figure:g}: {reason}")

    if opts.holes:
        cache = {}
        for unit in sorted(set(below)):
            print(f"\nlargest never-hit blocks of {unit}:")
            for size, path, number, spans in sorted(holes[unit], reverse=True)[:opts.holes]:
                text = source_line(cache, path, number).strip()
                print(f"  {size:4} lines  {path}:{spans}  {text[:70]}")

    for failure in failures:
        print(f"FAIL  {failure}")
    print(f"coverage: {'failed' if failures else 'passed'}")
    return 1 if failures else 0


def load_owner_checked(failures):
    owner = unit_map()
    if not owner:
        failures.append("no unit builds found in rtl/hv_*.f")
    return owner


if __name__ == "__main__":
    sys.exit(main())
