# Fixed-point primitives

import numpy as np

# Record units and fault types
UNIT_LNK = 1
UNIT_WIN = 2
UNIT_DAS = 3
UNIT_SEQ = 4
UNIT_CMP = 5
UNIT_REG = 6

FT_CRC = 0x01
FT_MALFORMED = 0x02
FT_LENGTH = 0x03
FT_SEQ_GAP = 0x04
FT_DEADLINE = 0x05
FT_PORTS_LOST = 0x06
FT_OVERRUN = 0x10
FT_WIN_DBE = 0x11
FT_TBL_DBE = 0x20
FT_TBL_CRC = 0x21
FT_CONFIG = 0x22
FT_TRIG_LOST = 0x30
FT_TRIG_UNEXP = 0x31
FT_EVT_WDOG = 0x32
FT_EVT_FAILED = 0x33
FT_AXI_SLVERR = 0x40
FT_AXI_DECERR = 0x41

CE_ISSUE = 0x01
CE_WINDOW = 0x02
CE_ZONES = 0x04
CE_TABLES = 0x08
CE_RANGE = 0x10


def rnd(value, bits):
    """Round half up by bits with an arithmetic shift (scalar or array)."""
    if bits <= 0:
        return value
    return (value + (1 << (bits - 1))) >> bits


def sat(value, bits):
    """Clamp to the signed range of the given width."""
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, low, high)
    return min(max(value, low), high)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def isqrt_array(value):
    """Floor square root of non-negative int64 values below 2^62."""
    value = np.asarray(value, dtype=np.int64)
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)

    # Correct the float estimate by one step either way
    root = np.where(root * root > value, root - 1, root)
    root = np.where(root * root > value, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= value, root + 1, root)
    return root


# CRC-32, reflected polynomial 0xEDB88320 (zlib crc32)
def _crc_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xEDB88320 if crc & 1 else crc >> 1
        table.append(crc)
    return table


CRC_TABLE = _crc_table()


def crc32(data, crc=0):
    crc ^= 0xFFFFFFFF
    for byte in data:
        crc = CRC_TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def table_crc(words):
    """CRC of table words loaded through TBL_DATA, 4 bytes each, LSB first."""
    data = b"".join(int(word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)
    return crc32(data)


def frame_crc(words):
    """CRC of a link frame: 112-bit words as 14 bytes each, bits 7:0 first."""
    data = b"".join(int(word).to_bytes(14, "little") for word in words)
    return crc32(data)


# Constant ROMs
RECIP = np.zeros(1024, dtype=np.int64)
for _mant in range(512, 1024):
    RECIP[_mant] = ((1 << 20) + _mant) // (2 * _mant)

LOG2ROM = np.array([int(np.floor(64 * np.log2(1 + (2 * f + 1) / 128) + 0.5)) for f in range(64)],
                   dtype=np.int64)


def aperture_gain(fnum):
    """G ROM of the aperture, (2^20 + F) div 2F for F in Q4.4."""
    return ((1 << 20) + fnum) // (2 * fnum)


def compound_recip(count):
    """RC ROM of the average excluding the brightest, (2^17 + k) div 2k."""
    return ((1 << 17) + count) // (2 * count)


def floor_log2(value):
    """Floor of log2 for positive int64 arrays."""
    value = np.asarray(value, dtype=np.int64)
    result = np.zeros(value.shape, dtype=np.int64)
    work = value.copy()
    for shift in (32, 16, 8, 4, 2, 1):
        big = work >= (1 << shift)
        result += np.where(big, shift, 0)
        work = np.where(big, work >> shift, work)
    return result


def weight(sample, apod, gain):
    """Weighted 18-bit sample of a 14-bit sample, Q0.16 apodization and Q4.12 gain."""
    first = rnd(np.asarray(sample, dtype=np.int64) * apod, 12)
    return sat(rnd(first * gain, 12), 18)


def renormalize_gain(included_weight, total_weight):
    """Gain W_tot / W_inc with 12 fraction bits, from one Newton-Raphson step on RECIP."""
    winc = np.asarray(included_weight, dtype=np.int64)
    exponent = floor_log2(winc)
    mant = np.where(exponent >= 15, winc >> np.maximum(exponent - 15, 0), winc << np.maximum(15 - exponent, 0))
    first = RECIP[mant >> 6]
    residue = mant * first - (1 << 25)
    refined = 64 * first + (((1 << 18) - first * residue) >> 19)
    product = np.int64(total_weight) * refined
    return np.minimum((product + (np.int64(1) << (exponent + 3))) >> (exponent + 4), (1 << 24) - 1)


def renormalize(total, included_weight, total_weight):
    """Beamformed value from the included sum and weights; returns (b, empty)."""
    total = np.asarray(total, dtype=np.int64)
    winc = np.asarray(included_weight, dtype=np.int64)
    empty = winc == 0
    gain = renormalize_gain(np.where(empty, 1, winc), total_weight)
    scaled = sat(rnd(total * gain, 12), 28)
    value = np.where(winc == total_weight, total, scaled)
    return np.where(empty, 0, value), empty


def log2_code(power):
    """L2 = 64 e + LOG2ROM[f] from the leading one of the power."""
    power = np.asarray(power, dtype=np.int64)
    safe = np.where(power > 0, power, 1)
    exponent = floor_log2(safe)
    frac = np.where(exponent >= 6, safe >> np.maximum(exponent - 6, 0),
                    safe << np.maximum(6 - exponent, 0)) & 63
    return np.where(power > 0, 64 * exponent + LOG2ROM[frac], 0)


def voxel_code(level, gain, offset):
    return np.clip(rnd(np.asarray(level, dtype=np.int64) * gain + offset, 16), 0, 255)
