#!/usr/bin/env python3
# ===========================================================================
# check_stream.py : compare the model's decode with the reference pictures
# ===========================================================================

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))

from hvmodel.decoder import Decoder  # noqa: E402


def main():
    name = sys.argv[1]
    # Streams with deliberate errors name how many the model must report
    expected_errors = int(sys.argv[2]) if len(sys.argv) > 2 else 0
    base = os.path.join(ROOT, 'dv', 'tests', 'cases', name)
    with open(base + '.h264', 'rb') as handle:
        stream = handle.read()
    with open(base + '.yuv', 'rb') as handle:
        reference = handle.read()

    decoder = Decoder()
    frames = decoder.decode(stream)
    passed = failed = 0
    offset = 0
    for number, frame in enumerate(frames):
        data = frame.cropped()
        expected = reference[offset:offset + len(data)]
        offset += len(data)
        if data == expected:
            passed += 1
            continue
        failed += 1
        wrong = sum(1 for a, b in zip(data, expected) if a != b)
        print(f'picture {number} (POC {frame.poc}): {wrong} samples differ')
    if offset != len(reference):
        failed += 1
        print(f'output holds {offset} bytes, reference {len(reference)}')
    for text in decoder.errors:
        print(f'decode error: {text}')
    if len(decoder.errors) != expected_errors:
        failed += 1
        print(f'{len(decoder.errors)} decode errors, {expected_errors} expected')
    print(f'{name}: {len(frames)} pictures compared')
    print(f'RESULT: {passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
