#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""draw UNIT: draw the unit's share of lines of UNIT with shuf (half control, half data) and
append rows to dv/mutants/mutants.tsv. Rows already in the table stay.
run: apply every row of an enabled unit (dv/mutants/units.txt) to a copy of
the tree and run its catching test. A mutant is killed when the test fails
inside the simulator, including by its cycle watchdog; a build error or a
wall-clock time-out is no kill and counts as a failure of this run. The
mutants build with the coverage flags of make test, so that the object cache
holds every file that the mutant leaves unchanged."""

import argparse
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.txt")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Fault operators, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"\+ 1", "- 1"), (r"- 1", "+ 1"),
    (r">=", ">"), (r"(?<![<=!])<(?![<=])", "<="), (r"(?<![-=>])>(?![>=])", ">="),
    (r"'0", "'1"), (r"'1", "'0"), (r"(?<![&|])&(?![&])", "|"),
    (r"(?<=[\s(])!(?=[\w(])", ""), (r"(?<=[\s(])~(?=[\w(])", ""),
    (r"\+", "-"), (r"\^", "&"),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|drain|grant|full|empty|"
                     r"count|pending|ack|req)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|"
                  r"parameter|typedef|logic\s|end\b|begin\b|else\s*$|default|for\s*\()")


def read_units():
    units = {}
    with open(UNITS) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if len(line) >= 5:
                units[line[0]] = {"files": line[1], "test": line[2],
                                  "count": int(line[3]),
                                  "enabled": line[4] == "on"}
    return units


def read_table():
    rows = []
    if os.path.isfile(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("id\t") or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def mutate(text):
    for pattern, repl in OPERATORS:
        new, count = re.subn(pattern, repl, text, count=1)
        if count and new != text:
            return new
    return None


def candidates(paths):
    """Lines of reset branches are left out: reset values are the reset
    tests' concern, and a one-line fault there mostly changes nothing."""
    control, data = [], []
    for path in paths:
        with open(os.path.join(ROOT, path)) as handle:
            depth = 0
            for number, text in enumerate(handle, 1):
                body = text.split("//", 1)[0]
                if depth > 0:
                    depth += len(re.findall(r"\bbegin\b", body)) - len(re.findall(r"\bend\b", body))
                    continue
                if re.search(r"if\s*\(\s*!\s*rst_n", body):
                    depth = max(1, len(re.findall(r"\bbegin\b", body)))
                    continue
                if (not body.strip() or SKIP.match(body) or "HV_" in body or "rst_n" in body
                        or "unused" in body):
                    continue
                if mutate(body) is None:
                    continue
                (control if CONTROL.search(body) else data).append((path, number))
    return control, data


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    lines = "\n".join(f"{p}:{n}" for p, n in items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True).stdout
    with tempfile.NamedTemporaryFile() as rnd:
        rnd.write(source)
        rnd.flush()
        out = subprocess.run(["shuf", "-n", str(count), "--random-source", rnd.name],
                             input=lines, capture_output=True, text=True).stdout
    picked = []
    for line in out.split():
        path, _, number = line.rpartition(":")
        picked.append((path, int(number)))
    return picked


def draw(unit, seed, control_count=None, count=None):
    units = read_units()
    spec = units[unit]
    count = spec["count"] if count is None else count
    paths = sorted(subprocess.run(
        ["bash", "-c", f"ls {spec['files']}"], cwd=ROOT, capture_output=True,
        text=True).stdout.split())
    rows = read_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    control, data = candidates(paths)
    control = [c for c in control if c not in taken]
    data = [d for d in data if d not in taken]
    half = (count + 1) // 2 if control_count is None else control_count
    picks = [("control", p) for p in shuf(control, half, seed)]
    picks += [("data", p) for p in shuf(data, count - len(picks), seed + 1)]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for kind, (path, number) in picks:
        with open(os.path.join(ROOT, path)) as handle:
            old = handle.readlines()[number - 1].rstrip("\n")
        rows.append({"id": next_id, "unit": unit, "file": path, "line": number,
                     "class": kind, "old": old.strip(),
                     "new": mutate(old.split("//", 1)[0]).strip(),
                     "test": spec["test"]})
        next_id += 1
    write_table(rows)


def run_one(row, jobs_per):
    work = tempfile.mkdtemp(prefix="hv_mutant_")
    try:
        for item in ("rtl", "dv", "formal"):
            shutil.copytree(os.path.join(ROOT, item), os.path.join(work, item),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            # A line that moved is found again by its text, if it is unique
            matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(matches) != 1:
                return row, "line gone"
            number = matches[0]
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
        bench = row["test"].split("/")[0]
        proc = subprocess.run(
            [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), bench,
             "--rtl", work, "--build", os.path.join(work, "build"),
             "--only", row["test"], "--jobs", str(jobs_per), "--timeout", "600",
             "--coverage"],
            capture_output=True, text=True)
        out = proc.stdout
        if "no tests found" in out:
            return row, "catching test missing"
        if "build failed" in out:
            return row, "does not build"
        if "timeout" in out:
            return row, "time-out (no kill)"
        if proc.returncode != 0:
            return row, "killed"
        return row, "survived"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def read_waivers():
    waived = {}
    if os.path.isfile(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    waived[key] = reason
    if len(waived) > 2:
        raise SystemExit("more than two waived mutants")
    return waived


def run(jobs, only="", test=""):
    units = read_units()
    waived = read_waivers()
    rows = [r for r in read_table() if units.get(r["unit"], {}).get("enabled")]
    if only:
        rows = [r for r in rows if r["id"] in only.split(",")]
    if test:
        rows = [dict(r, test=test) for r in rows]
    if not rows:
        print("mutants: no unit has its share enabled yet, none run")
        return 0
    bad = 0
    with cf.ThreadPoolExecutor(max_workers=max(1, jobs // 2)) as pool:
        for row, verdict in pool.map(lambda r: run_one(r, 2), rows):
            if verdict == "survived" and str(row["id"]) in waived:
                verdict = "survived, waived: " + waived[str(row["id"])]
            ok = verdict == "killed" or verdict.startswith("survived, waived")
            bad += 0 if ok else 1
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} "
                  f"{row['class']:<7} {verdict}", flush=True)
    print(f"mutants: {len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("unit")
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("--control", type=int, default=None,
                        help="control lines of the share, so the table stays half control")
    p_draw.add_argument("--count", type=int, default=None,
                        help="rows to add, in place of the unit's share, after a row's line is gone")
    p_run = sub.add_parser("run")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p_run.add_argument("--only", default="", help="comma-separated row ids")
    p_run.add_argument("--test", default="",
                       help="run the rows against this test in place of their own")
    opts = parser.parse_args()
    if opts.cmd == "draw":
        draw(opts.unit, opts.seed, opts.control, opts.count)
        return 0
    return run(opts.jobs, opts.only, opts.test)


if __name__ == "__main__":
    sys.exit(main())
