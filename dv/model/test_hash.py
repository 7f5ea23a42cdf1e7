import random

import pytest

from cvy_tables import KEY_W, crc16_bits, hash0, hash1


def poly_remainder(key, width, poly, init):
    """CRC as a polynomial remainder: (init * x^width + key * x^16) mod P,
    by long division over GF(2), independent of the shift-register form."""
    dividend = (init << width) ^ (key << 16)
    divisor = (1 << 16) | poly
    for bit in range(width + 15, 15, -1):
        if dividend >> bit & 1:
            dividend ^= divisor << (bit - 16)
    return dividend


def crc16_bytes(data, poly, init):
    value = int.from_bytes(data, "big")
    return crc16_bits(value, 8 * len(data), poly, init)


def test_catalogue_check_values():
    # CRC-16/IBM-3740 (CCITT-FALSE) and CRC-16/UMTS over "123456789"
    assert crc16_bytes(b"123456789", 0x1021, 0xFFFF) == 0x29B1
    assert crc16_bytes(b"123456789", 0x8005, 0x0000) == 0xFEE8


@pytest.mark.parametrize("seed", range(4))
def test_hashes_against_long_division(seed):
    rng = random.Random(seed)
    keys = [rng.getrandbits(KEY_W) for _ in range(500)]
    keys += [0, (1 << KEY_W) - 1] + [1 << bit for bit in range(KEY_W)]
    for key in keys:
        assert hash0(key) == poly_remainder(key, KEY_W, 0x1021, 0xFFFF) & 0x7FF
        assert hash1(key) == poly_remainder(key, KEY_W, 0x8005, 0x0000) & 0x7FF


def test_hash_spread():
    rng = random.Random(7)
    rows0 = {hash0(rng.getrandbits(KEY_W)) for _ in range(4000)}
    rows1 = {hash1(rng.getrandbits(KEY_W)) for _ in range(4000)}
    assert len(rows0) > 1500 and len(rows1) > 1500
