#!/usr/bin/env python3
# ===========================================================================
# make_jobs_streams.py : short P-picture jobs for the back-to-back job tests
# ===========================================================================

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'jobs')
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from make_stream_cases import p_run_stream  # noqa: E402
from make_top_streams import write_case  # noqa: E402


# Name, builder
STREAMS = (
    ('p3x2_cavlc', lambda: p_run_stream(3, 2, 96, 521, False)),
    ('p3x2_cabac', lambda: p_run_stream(3, 2, 96, 522, True)),
    ('p4x3_cavlc', lambda: p_run_stream(4, 3, 12, 523, False)),
)


# ---------------------------------------------------------------------------
# Model results
# ---------------------------------------------------------------------------

def main():
    os.makedirs(CASES, exist_ok=True)
    names = sys.argv[1:]
    for name, build in STREAMS:
        if names and name not in names:
            continue
        data = build()
        decoder, frames, _, _ = write_case(os.path.join(CASES, name), data,
                                           'make_jobs_streams.py')
        print(f'{name}: {len(frames)} pictures, {len(data)} bytes, errors {decoder.errors}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
