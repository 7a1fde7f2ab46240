# ===========================================================================
# bitstream.py : NAL units, emulation prevention, bit reader
# ===========================================================================


class StreamError(Exception):
    """A syntax element is out of range or the data ends early."""


def split_nal_units(data):
    """Return the NAL unit payloads of an Annex B byte stream."""
    starts = []
    i = 0
    size = len(data)
    while i + 2 < size:
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            starts.append(i + 3)
            i += 3
        else:
            i += 1
    units = []
    for k, start in enumerate(starts):
        end = starts[k + 1] - 3 if k + 1 < len(starts) else size
        # Trailing zero bytes belong to the next start code
        while end > start and data[end - 1] == 0:
            end -= 1
        units.append(bytes(data[start:end]))
    return units


def unescape(payload):
    """Remove emulation_prevention_three_byte from a NAL unit payload."""
    out = bytearray()
    zeros = 0
    for byte in payload:
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


class BitReader:
    def __init__(self, rbsp, pos=0):
        self.data = rbsp
        self.pos = pos
        self.size = len(rbsp) * 8
        self.value = int.from_bytes(rbsp, 'big') if rbsp else 0

    def bit(self):
        if self.pos >= self.size:
            raise StreamError('read past the end of the NAL unit')
        value = (self.data[self.pos >> 3] >> (7 - (self.pos & 7))) & 1
        self.pos += 1
        return value

    def u(self, count):
        if count == 0:
            return 0
        if self.pos + count > self.size:
            raise StreamError('read past the end of the NAL unit')
        shift = self.size - self.pos - count
        self.pos += count
        return (self.value >> shift) & ((1 << count) - 1)

    def peek(self, count):
        avail = min(count, self.size - self.pos)
        if avail <= 0:
            return 0
        shift = self.size - self.pos - avail
        return ((self.value >> shift) & ((1 << avail) - 1)) << (count - avail)

    def ue(self):
        zeros = 0
        while self.bit() == 0:
            zeros += 1
            if zeros > 31:
                raise StreamError('exp-Golomb code longer than 32 bits')
        return (1 << zeros) - 1 + self.u(zeros)

    def se(self):
        code = self.ue()
        return (code + 1) // 2 if code & 1 else -(code // 2)

    def te(self, range_max):
        if range_max > 1:
            return self.ue()
        return 1 - self.bit()

    def byte_aligned(self):
        return self.pos & 7 == 0

    def more_rbsp_data(self):
        if self.pos >= self.size:
            return False
        last = self.size - 1
        while last >= 0 and not (self.data[last >> 3] >> (7 - (last & 7))) & 1:
            last -= 1
        return self.pos < last

    def bits_left(self):
        return self.size - self.pos

    def stop_bit(self):
        """Position of rbsp_stop_one_bit, the last bit set, or 0 without one."""
        last = self.size - 1
        while last >= 0 and not (self.data[last >> 3] >> (7 - (last & 7))) & 1:
            last -= 1
        return max(last, 0)

    def limit(self, end):
        """Ends the data at bit end, so that a later read past it fails."""
        if end < self.size:
            self.value >>= self.size - end
            self.size = end


class NalUnit:
    def __init__(self, payload):
        header = payload[0]
        self.forbidden_zero_bit = header >> 7
        self.nal_ref_idc = (header >> 5) & 3
        self.nal_unit_type = header & 31
        self.rbsp = unescape(payload[1:])
