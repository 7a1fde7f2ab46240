# ===========================================================================
# cavlc.py : CAVLC residual block
# ===========================================================================

from . import tables
from .bitstream import StreamError


def read_code(reader, table, limit=16):
    code = ''
    while len(code) < limit:
        code += '1' if reader.bit() else '0'
        if code in table:
            return table[code]
    raise StreamError('no matching CAVLC code')


def coeff_token_table(nc):
    if nc < 0:
        return tables.COEFF_TOKEN_CHROMA_DC
    if nc < 2:
        return tables.COEFF_TOKEN[0]
    if nc < 4:
        return tables.COEFF_TOKEN[1]
    if nc < 8:
        return tables.COEFF_TOKEN[2]
    return tables.COEFF_TOKEN[3]


def residual_block(reader, nc, max_coeff):
    """Return (TotalCoeff, levels by coefficient index 0..max_coeff-1)."""
    total, trailing = read_code(reader, coeff_token_table(nc))
    levels = [0] * max_coeff
    if total == 0:
        return 0, levels
    if total > max_coeff:
        raise StreamError('TotalCoeff above maxNumCoeff')

    # Levels, highest frequency first
    values = []
    suffix_length = 1 if total > 10 and trailing < 3 else 0
    for i in range(total):
        if i < trailing:
            values.append(-1 if reader.bit() else 1)
            continue
        prefix = 0
        while reader.bit() == 0:
            prefix += 1
            if prefix > 25:
                raise StreamError('level_prefix out of range')
        code = min(15, prefix) << suffix_length
        if suffix_length > 0 or prefix >= 14:
            size = suffix_length
            if prefix == 14 and suffix_length == 0:
                size = 4
            if prefix >= 15:
                size = prefix - 3
            if size:
                code += reader.u(size)
        if prefix >= 15 and suffix_length == 0:
            code += 15
        if prefix >= 16:
            code += (1 << (prefix - 3)) - 4096
        if i == trailing and trailing < 3:
            code += 2
        level = (code + 2) >> 1 if code % 2 == 0 else (-code - 1) >> 1
        values.append(level)
        if suffix_length == 0:
            suffix_length = 1
        if abs(level) > (3 << (suffix_length - 1)) and suffix_length < 6:
            suffix_length += 1

    # Zeros and runs
    zeros_left = 0
    if total < max_coeff:
        if nc < 0:
            zeros_left = read_code(reader, tables.TOTAL_ZEROS_CHROMA_DC[total - 1])
        else:
            zeros_left = read_code(reader, tables.TOTAL_ZEROS[total - 1])
    if total + zeros_left > max_coeff:
        raise StreamError('total_zeros out of range')
    runs = []
    for i in range(total - 1):
        run = 0
        if zeros_left > 0:
            run = read_code(reader, tables.RUN_BEFORE[min(zeros_left, 7) - 1])
            if run > zeros_left:
                raise StreamError('run_before out of range')
        runs.append(run)
        zeros_left -= run
    runs.append(zeros_left)

    index = -1
    for i in range(total - 1, -1, -1):
        index += runs[i] + 1
        levels[index] = values[i]
    return total, levels
