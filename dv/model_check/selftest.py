#!/usr/bin/env python3
# ===========================================================================
# selftest.py : round trips through the model's writer and readers
# ===========================================================================

import os
import random
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'model'))

from hvmodel.bitstream import BitReader, split_nal_units, unescape  # noqa: E402
from hvmodel.cabac import Cabad  # noqa: E402
from hvmodel.writer import BitWriter, CabacEncoder, nal_unit  # noqa: E402


def exp_golomb(rng):
    values = [rng.randrange(0, 1 << rng.randrange(1, 31)) for _ in range(2000)]
    signed = [rng.randrange(-70000, 70000) for _ in range(2000)]
    bits = BitWriter()
    for value, other in zip(values, signed):
        bits.ue(value)
        bits.se(other)
    bits.trailing()
    reader = BitReader(bits.data())
    return all(reader.ue() == v and reader.se() == s for v, s in zip(values, signed))


def emulation(rng):
    payload = bytes(rng.choice((0, 0, 0, 1, 2, 3, 255)) for _ in range(4000)) + b'\x80'
    stream = nal_unit(3, 1, payload) + nal_unit(0, 6, payload[::-1] + b'\x80')
    units = split_nal_units(stream)
    return len(units) == 2 and unescape(units[0][1:]) == payload


def arithmetic(rng):
    # Random decisions over random contexts, with bypass-free termination
    count = 20000
    contexts = [rng.randrange(0, 460) for _ in range(count)]
    values = [int(rng.random() < (0.9 if ctx % 3 else 0.3)) for ctx in contexts]
    bits = BitWriter()
    encoder = CabacEncoder(bits)
    encoder.model.init_contexts(0, 1, 30)
    for ctx, value in zip(contexts, values):
        encoder.decision(ctx, value)
    encoder.terminate(1)
    bits.align_zero()
    decoder = Cabad()
    decoder.init_contexts(0, 1, 30)
    decoder.init_engine(BitReader(bits.data()))
    decoded = [decoder.decision(ctx) for ctx in contexts]
    return decoded == values and decoder.terminate() == 1


def main():
    rng = random.Random(1)
    checks = (('exp-Golomb', exp_golomb), ('emulation prevention', emulation),
              ('arithmetic coding', arithmetic))
    passed = failed = 0
    for name, check in checks:
        if check(rng):
            passed += 1
        else:
            failed += 1
            print(f'{name}: round trip differs')
    print(f'RESULT: {passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
