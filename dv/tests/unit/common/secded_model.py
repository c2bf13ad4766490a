"""Reference model of the Hsiao (72,64) code and the memory beat."""

import itertools

DATA_BITS = 64
CHECK_BITS = 8
GRANULES = 7


def hsiao_columns():
    """Return the check-bit column of every data bit.

    Data bits 0..55 take the weight-3 columns of 8 bits in increasing numeric order, data bits
    56..63 the rotations of 0x1F by 0..7 places toward the high bit.
    """
    weight3 = sorted(sum(1 << b for b in combo) for combo in itertools.combinations(range(8), 3))
    rotations = [((0x1F << k) | (0x1F >> (8 - k))) & 0xFF for k in range(8)]
    return weight3 + rotations


COLUMNS = hsiao_columns()


def check_bits(data):
    """Return the 8 check bits of a 64-bit word."""
    check = 0
    for bit in range(DATA_BITS):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def encode(data):
    """Return the 72-bit codeword: data in bits 0..63, check bits in 64..71."""
    return data | (check_bits(data) << DATA_BITS)


def decode(code):
    """Return (data, syndrome, corrected, uncorrectable) for a 72-bit word."""
    data = code & ((1 << DATA_BITS) - 1)
    syndrome = check_bits(data) ^ (code >> DATA_BITS)
    if syndrome == 0:
        return data, 0, False, False
    if syndrome in COLUMNS:
        return data ^ (1 << COLUMNS.index(syndrome)), syndrome, True, False
    if bin(syndrome).count("1") == 1:
        return data, syndrome, True, False
    return data, syndrome, False, True


def encode_beat(data):
    """Return the 512-bit beat of 448 data bits: check byte k at bit 448 + 8k, top byte zero."""
    beat = data
    for granule in range(GRANULES):
        word = (data >> (64 * granule)) & ((1 << 64) - 1)
        beat |= check_bits(word) << (448 + 8 * granule)
    return beat


def decode_beat(beat):
    """Return (data, corrected, uncorrectable, uncorrectable granule mask) for a beat."""
    data = 0
    corrected = False
    mask = 0
    for granule in range(GRANULES):
        word = (beat >> (64 * granule)) & ((1 << 64) - 1)
        check = (beat >> (448 + 8 * granule)) & 0xFF
        fixed, _, granule_corrected, granule_bad = decode(word | (check << 64))
        data |= fixed << (64 * granule)
        corrected |= granule_corrected
        if granule_bad:
            mask |= 1 << granule
    return data, corrected, mask != 0, mask
