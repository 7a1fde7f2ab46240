#!/usr/bin/env python3
# =============================================================================
# run_direct.py : build and run the MVP bench driven from model dumps
# =============================================================================
"""Builds tb_mvp_direct (dv/mvp/direct.f) into build/mvp_direct of the tree in
the working directory, once for all tests running at the same time, then runs
it with the given plusargs. The bench prints its own RESULT line."""

import fcntl
import os
import subprocess
import sys

FLAGS = [
    "--binary", "--timing", "--assert", "-O2", "--x-assign", "unique",
    "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Irtl/include", "rtl/lint/verilator.vlt",
]


def main():
    root = os.getcwd()
    mdir = os.path.join(root, "build", "mvp_direct")
    os.makedirs(mdir, exist_ok=True)
    with open(os.path.join(mdir, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        cmd = ["verilator"] + FLAGS + ["-f", "dv/mvp/direct.f", "--top-module", "tb_mvp_direct",
                                       "-Mdir", mdir, "-o", "tb_mvp_direct", "-j", "2"]
        with open(os.path.join(mdir, "build.log"), "w") as out:
            built = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode == 0
    if not built:
        print(f"ERROR: build failed, see {mdir}/build.log")
        print("RESULT: 0 passed, 1 failed")
        return 1
    binary = os.path.join(mdir, "tb_mvp_direct")
    proc = subprocess.run([binary, "+verilator+rand+reset+2", "+verilator+seed+1"] + sys.argv[1:])
    return proc.returncode


if __name__ == "__main__":
    sys.exit(main())
