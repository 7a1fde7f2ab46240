#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the testbenches listed in dv/*/tests.txt
# =============================================================================
"""Each testbench folder dv/NAME holds build.f (Verilator arguments and files,
paths from the repository root), top module tb_NAME and tests.txt, one test a
line: a name, then plusargs, or 'py' and a script with its arguments. Tests
after a line '[regress]' run only with --regress (make regress). A test
passes when it exits 0 and prints 'RESULT: N passed, 0 failed' with N above 0.
dv/xfail.txt lists known failing tests as 'NAME/TEST CHECKS reason', CHECKS
one check name or several joined by commas. Such a test is reported as an
expected failure only when every check that failed is one of its named
checks, each printed as 'FAIL ...: [CHECK] text' or 'ERROR ...: [CHECK]
text', and the run ended through its own result line. Any other failure of
a listed test fails the run."""

import argparse
import itertools
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RESULT_RE = re.compile(r"^RESULT: (\d+) passed, (\d+) failed", re.M)
FAIL_RE = re.compile(r"^(?:FAIL|ERROR)(?: \[[^\]]*\])?: (?:\[([\w.-]+)\] )?", re.M)
# The end of a failing run: the result line's $fatal and the $stop after it
END_LINES = (re.compile(r"%Fatal: .*: test failed$"), re.compile(r"%Error: .*: Verilog \$stop$"))

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2", "--x-assign", "unique",
    "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl/include", "rtl/lint/verilator.vlt",
]

# Line, branch and cover-point data of the RTL, one file per test
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/cover/coverage.vlt"]
COVERAGE_FILE = "{test}.cov.dat"
coverage = False


def plain_benches():
    """Benches that dv/cover/plain.txt keeps out of the coverage build, each
    with its reason"""
    path = os.path.join(ROOT, "dv", "cover", "plain.txt")
    names = {}
    if os.path.isfile(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                bench, _, reason = line.partition(" ")
                names[bench] = reason
    return names


def load_tests(bench_filter, regress=False):
    benches = []
    for name in sorted(os.listdir(os.path.join(ROOT, "dv"))):
        folder = os.path.join(ROOT, "dv", name)
        spec = os.path.join(folder, "tests.txt")
        if not os.path.isfile(spec):
            continue
        if bench_filter and name not in bench_filter:
            continue
        tests = []
        in_regress = False
        with open(spec) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line == "[regress]":
                    in_regress = True
                elif line and (regress or not in_regress):
                    fields = line.split()
                    tests.append((fields[0], fields[1:]))
        benches.append((name, tests))
    return benches


def load_xfail():
    """Known failing tests: NAME/TEST to the set of check names and the reason"""
    xfail = {}
    path = os.path.join(ROOT, "dv", "xfail.txt")
    if os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    fields = line.split(None, 2)
                    if len(fields) < 3:
                        sys.exit(f"dv/xfail.txt: no check name or reason in '{line}'")
                    xfail[fields[0]] = (set(fields[1].split(",")), fields[2])
    return xfail


def unexcused(text, code, checks):
    """Why a failing run of a listed test is not its known failure, or ''"""
    if code == "timeout":
        return "timed out"
    found = RESULT_RE.findall(text)
    if not found:
        return "no RESULT line"
    failed = int(found[-1][1])
    tags = FAIL_RE.findall(text)
    other = sorted({tag or "unnamed" for tag in tags} - checks)
    if other:
        return "failed checks not listed: " + ", ".join(other)
    if failed == 0 or len(tags) < failed:
        return f"{failed} failed checks, {len(tags)} printed"
    for line in text.splitlines():
        if ("%Error" in line or "%Fatal" in line) and not any(p.search(line) for p in END_LINES):
            return "simulator error: " + line.strip()
    return ""


def build(name, build_root, rtl_root, jobs):
    needs_sv = os.path.isfile(os.path.join(ROOT, "dv", name, "build.f"))
    if not needs_sv:
        return True, ""
    mdir = os.path.join(build_root, name)
    os.makedirs(mdir, exist_ok=True)
    instrument = coverage and name not in plain_benches()
    cmd = ["verilator"] + VERILATOR_FLAGS + (COVERAGE_FLAGS if instrument else []) + [
        "-f", f"dv/{name}/build.f", "--top-module", f"tb_{name}",
        "-Mdir", mdir, "-o", f"tb_{name}", "-j", str(jobs), "--output-groups", "0"]
    env = dict(os.environ, HV_RTL=rtl_root)
    # Mutant builds share the object cache of the unchanged files
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_NOHASHDIR="1",
                   CCACHE_DIR=env.get("CCACHE_DIR", os.path.join(ROOT, "build", "ccache")))
    log = os.path.join(mdir, "build.log")
    with open(log, "w") as out:
        proc = subprocess.run(cmd, cwd=rtl_root, stdout=out,
                              stderr=subprocess.STDOUT, env=env)
    return proc.returncode == 0, log


def run_one(name, test, args, build_root, rtl_root, seed, timeout):
    mdir = os.path.join(build_root, name)
    os.makedirs(mdir, exist_ok=True)
    # Benches write their vector files under build/ of the tree they run in
    os.makedirs(os.path.join(rtl_root, "build"), exist_ok=True)
    log = os.path.join(mdir, f"{test}.log")
    if args and args[0] == "py":
        cmd = [sys.executable] + args[1:]
    else:
        cmd = [os.path.join(mdir, f"tb_{name}"),
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+seed={seed}"] + args
        if coverage:
            data = os.path.join(mdir, COVERAGE_FILE.format(test=test))
            if os.path.exists(data):
                os.remove(data)
            cmd.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        with open(log, "w") as out:
            proc = subprocess.run(cmd, cwd=rtl_root, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    text = open(log, errors="replace").read()
    found = RESULT_RE.findall(text)
    ok = (code == 0 and found and int(found[-1][0]) > 0
          and int(found[-1][1]) == 0 and "%Error" not in text)
    detail = f"exit {code}, " + (f"{found[-1][0]} passed, {found[-1][1]} failed"
                                 if found else "no RESULT line")
    return name, test, bool(ok), detail, time.time() - start, code, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--rtl", default=ROOT,
                        help="tree to build from, used by the mutant flow")
    parser.add_argument("--only", default="", help="run one test, BENCH/TEST")
    parser.add_argument("--regress", action="store_true",
                        help="also run the tests of the [regress] sections")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3000)
    parser.add_argument("--build-only", action="store_true",
                        help="build the benches and run no test")
    parser.add_argument("--no-build", action="store_true",
                        help="run the tests on the benches built before")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage, a data file per test")
    opts = parser.parse_args()
    global coverage
    coverage = opts.coverage

    benches = load_tests(opts.benches, opts.regress or bool(opts.only))
    if opts.only:
        bench, _, test = opts.only.partition("/")
        benches = [(b, [t for t in ts if t[0] == test]) for b, ts in benches if b == bench]
    xfail = load_xfail() if not opts.only else {}
    if not benches or not any(ts for _, ts in benches):
        print("no tests found")
        print("0 passed, 1 failed")
        return 1

    failed, passed, expected = [], 0, []
    lock = threading.Lock()
    work = queue.PriorityQueue()
    order = itertools.count()

    # Builds go first, the top-level bench before the others, and each
    # bench's tests are queued when its build is done. The top-level tests
    # are the longest, so they run first, those with the largest cycle
    # watchdog ahead.
    def watchdog(args):
        found = [int(a.split("=", 1)[1]) for a in args if a.startswith("+watchdog=")]
        return found[0] if found else 0

    def test_rank(bench, args):
        return (1, bench != "top", -watchdog(args))

    for bench, tests in benches:
        work.put(((0, bench != "top", 0), next(order), "build", (bench, tests)))
    remaining = [len(benches) + sum(len(t) for _, t in benches)]

    def report(key, ok, detail, secs, code=None, text=""):
        nonlocal passed
        why = unexcused(text, code, xfail[key][0]) if not ok and key in xfail else ""
        if ok:
            passed += 1
            tag = "XPASS" if key in xfail else "PASS "
        elif key in xfail and not why:
            expected.append(key)
            tag = "XFAIL"
        else:
            failed.append(key)
            tag = "FAIL "
            if why:
                detail += f", not its listed failure: {why}"
        print(f"{tag} {key}: {detail} ({secs:.0f} s)", flush=True)

    def worker():
        nonlocal passed
        while True:
            with lock:
                if remaining[0] == 0:
                    return
            try:
                _, _, kind, item = work.get(timeout=1)
            except queue.Empty:
                continue
            if kind == "build":
                bench, tests = item
                if opts.no_build:
                    ok, log = True, ""
                else:
                    ok, log = build(bench, opts.build, opts.rtl,
                                    max(2, opts.jobs // 2) if bench == "top" else 2)
                with lock:
                    remaining[0] -= 1
                    if opts.build_only:
                        remaining[0] -= len(tests)
                        if ok:
                            passed += 1
                        else:
                            failed.append(bench)
                        print(f"{'BUILT' if ok else 'FAIL '} {bench}: {log}", flush=True)
                    elif not ok:
                        for test, _ in tests:
                            report(f"{bench}/{test}", False, f"build failed, see {log}", 0)
                            remaining[0] -= 1
                    else:
                        for test, args in tests:
                            work.put((test_rank(bench, args), next(order), "test",
                                      (bench, test, args)))
            else:
                bench, test, args = item
                result = run_one(bench, test, args, opts.build, opts.rtl, opts.seed,
                                 opts.timeout)
                with lock:
                    report(f"{result[0]}/{result[1]}", *result[2:])
                    remaining[0] -= 1

    threads = [threading.Thread(target=worker) for _ in range(max(1, opts.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    for key in expected:
        print(f"known issue: {key}: {xfail[key][1]}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
