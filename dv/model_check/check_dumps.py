#!/usr/bin/env python3
# ===========================================================================
# check_dumps.py : committed dumps against a fresh run of the model
# ===========================================================================

import filecmp
import glob
import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases')


def main():
    # Regenerate into a copy of the cases folder, then compare file by file
    with tempfile.TemporaryDirectory() as scratch:
        tree = os.path.join(scratch, 'dv')
        shutil.copytree(os.path.join(ROOT, 'dv', 'model'), os.path.join(tree, 'model'))
        shutil.copytree(os.path.join(ROOT, 'dv', 'gen'), os.path.join(tree, 'gen'))
        copy = os.path.join(tree, 'tests', 'cases')
        os.makedirs(copy)
        for stream in glob.glob(os.path.join(CASES, '*.h264')) + \
                glob.glob(os.path.join(CASES, '*.framemd5')):
            shutil.copy(stream, copy)
        subprocess.run([sys.executable, os.path.join(tree, 'gen', 'make_dumps.py')],
                       check=True, stdout=subprocess.DEVNULL)
        passed = failed = 0
        for fresh in sorted(glob.glob(os.path.join(copy, '*.txt'))):
            name = os.path.basename(fresh)
            committed = os.path.join(CASES, name)
            if os.path.isfile(committed) and filecmp.cmp(fresh, committed, shallow=False):
                passed += 1
            else:
                failed += 1
                print(f'{name}: differs from a fresh run of the model')
    print(f'RESULT: {passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
