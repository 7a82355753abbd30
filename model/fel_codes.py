import numpy as np

GF_POLY = 0x11D

CRC16_POLY = 0x1021
CRC16_INIT = 0xFFFF
CRC8_POLY = 0x07
CRC8_INIT = 0xFF


# galois field tables

GF_EXP = [0] * 512
GF_LOG = [0] * 256
_value = 1
for _power in range(255):
    GF_EXP[_power] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= GF_POLY
for _power in range(255, 512):
    GF_EXP[_power] = GF_EXP[_power - 255]


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


GF_MUL = np.zeros((256, 256), dtype=np.uint8)
for _a in range(1, 256):
    for _b in range(1, 256):
        GF_MUL[_a, _b] = GF_EXP[GF_LOG[_a] + GF_LOG[_b]]
GF_LOG_NP = np.array(GF_LOG, dtype=np.int32)


# crc

def _crc16_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC16_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


def _crc8_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = ((crc << 1) ^ CRC8_POLY) if crc & 0x80 else (crc << 1)
            crc &= 0xFF
        table.append(crc)
    return table


CRC16_TABLE = _crc16_table()
CRC8_TABLE = _crc8_table()


def crc16(data, crc=CRC16_INIT):
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ CRC16_TABLE[(crc >> 8) ^ byte]
    return crc


def crc8(data, crc=CRC8_INIT):
    for byte in data:
        crc = CRC8_TABLE[crc ^ byte]
    return crc


# reed-solomon, systematic, generator roots alpha^0 upwards

def rs_generator(parity_symbols):
    poly = [1]
    for power in range(parity_symbols):
        root = GF_EXP[power]
        product = poly + [0]
        for index, coefficient in enumerate(poly):
            product[index + 1] ^= gf_mul(coefficient, root)
        poly = product
    return poly


def rs_remainder(data, generator):
    parity_symbols = len(generator) - 1
    work = list(data) + [0] * parity_symbols
    for index in range(len(data)):
        factor = work[index]
        if factor:
            for offset in range(1, len(generator)):
                work[index + offset] ^= gf_mul(generator[offset], factor)
    return work[len(data):]


class RsEncoder:
    def __init__(self, n, k):
        self.n = n
        self.k = k
        self.generator = rs_generator(n - k)
        self.table = np.zeros((k, 256, n - k), dtype=np.uint8)
        for position in range(k):
            unit = [0] * k
            unit[position] = 1
            basis = rs_remainder(unit, self.generator)
            for value in range(256):
                self.table[position, value] = [gf_mul(value, b) for b in basis]

    def parity(self, data):
        data = np.asarray(data, dtype=np.uint8)
        flat = data.reshape(-1, self.k)
        result = np.zeros((flat.shape[0], self.n - self.k), dtype=np.uint8)
        for position in range(self.k):
            result ^= self.table[position][flat[:, position]]
        return result.reshape(data.shape[:-1] + (self.n - self.k,))

    def encode(self, data):
        data = list(data)
        return data + rs_remainder(data, self.generator)


def rs_syndromes(codeword, count):
    n = len(codeword)
    result = []
    for power in range(count):
        value = 0
        for index, symbol in enumerate(codeword):
            value ^= gf_mul(symbol, GF_EXP[(power * (n - 1 - index)) % 255])
        result.append(value)
    return result


UP_RS = RsEncoder(17, 13)
DL_RS = RsEncoder(8, 6)

DL_OK = 0
DL_CORRECTED = 1
DL_UNCORRECTABLE = 2


def dl_decode(codes):
    codes = np.array(codes, dtype=np.uint8).reshape(-1, 8)
    s0 = np.bitwise_xor.reduce(codes, axis=1)
    s1 = np.zeros(codes.shape[0], dtype=np.uint8)
    for index in range(8):
        s1 ^= GF_MUL[codes[:, index], GF_EXP[7 - index]]
    status = np.full(codes.shape[0], DL_UNCORRECTABLE, dtype=np.uint8)
    clean = (s0 == 0) & (s1 == 0)
    status[clean] = DL_OK
    both = (s0 != 0) & (s1 != 0)
    degree = (GF_LOG_NP[s1] - GF_LOG_NP[s0]) % 255
    fixable = both & (degree <= 7)
    status[fixable] = DL_CORRECTED
    rows = np.nonzero(fixable)[0]
    corrected = codes.copy()
    corrected[rows, 7 - degree[rows]] ^= s0[rows]
    return corrected, status


# self-synchronizing scramblers, bits taken msb first

class Scrambler:
    # out[i] = in[i] ^ out[i - short] ^ out[i - long]

    def __init__(self, short, long, state):
        self.short = short
        self.long = long
        self.mask = (1 << long) - 1
        self.state = state & self.mask

    def run(self, value, bits):
        out = 0
        done = 0
        state = self.state
        while done < bits:
            size = min(self.short, bits - done)
            chunk_mask = (1 << size) - 1
            chunk = (value >> (bits - done - size)) & chunk_mask
            chunk ^= (state >> (self.short - size)) & chunk_mask
            chunk ^= (state >> (self.long - size)) & chunk_mask
            state = ((state << size) | chunk) & self.mask
            out = (out << size) | chunk
            done += size
        self.state = state
        return out


class Descrambler:
    # out[i] = in[i] ^ in[i - short] ^ in[i - long]

    def __init__(self, short, long, state):
        self.short = short
        self.long = long
        self.mask = (1 << long) - 1
        self.state = state & self.mask

    def run(self, value, bits):
        history = (self.state << bits) | value
        out = value ^ (history >> self.short) ^ (history >> self.long)
        self.state = history & self.mask
        return out & ((1 << bits) - 1)


def up_scrambler():
    return Scrambler(39, 58, (1 << 58) - 1)


def up_descrambler():
    return Descrambler(39, 58, (1 << 58) - 1)


def dl_scrambler(state=0):
    return Scrambler(18, 23, state)


def dl_descrambler(state=0):
    return Descrambler(18, 23, state)
