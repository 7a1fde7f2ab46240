#!/usr/bin/env python3
# ===========================================================================
# decode.py : run the H.264 model on one stream
# ===========================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hvmodel.decoder import Decoder  # noqa: E402
from hvmodel.dump import DumpWriter  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('stream')
    parser.add_argument('--yuv', help='write the output pictures here')
    parser.add_argument('--dump', help='prefix of the dump files')
    parser.add_argument('--pictures', type=int, default=2,
                        help='pictures with macroblock dumps')
    parser.add_argument('--slots', type=int, default=0)
    opts = parser.parse_args()

    with open(opts.stream, 'rb') as handle:
        data = handle.read()
    dump = DumpWriter(opts.dump, os.path.basename(opts.stream), opts.pictures)
    decoder = Decoder(dump, opts.slots or None)
    frames = decoder.decode(data)
    dump.close()
    if opts.yuv:
        with open(opts.yuv, 'wb') as handle:
            for frame in frames:
                handle.write(frame.cropped())
    return 1 if decoder.errors else 0


if __name__ == '__main__':
    sys.exit(main())
