#!/usr/bin/env python3
"""Software reference for the lookup key hash, and the vectors the testbench holds."""

import sys

CRC32_POLY = 0x04C11DB7
CRC32C_POLY = 0x1EDC6F41


def poly_mod(value, poly):
    """Remainder of a GF(2) polynomial divided by x^32 + poly."""
    divisor = (1 << 32) | poly
    while value.bit_length() > 32:
        value ^= divisor << (value.bit_length() - 33)
    return value


def key_crc(message, bits, poly):
    """Register CRC, MSB first, init all ones, no reflection, no final XOR.

    Computed as (M * x^32 + init * x^bits) mod P, the closed form of the shift register.
    """
    return poly_mod((message << 32) ^ (0xFFFFFFFF << bits), poly)


def main():
    # Check the closed form against the published CRC-32/MPEG-2 check value
    check = int.from_bytes(b"123456789", "big")
    if key_crc(check, 72, CRC32_POLY) != 0x0376E6E7:
        print("ERROR: reference does not give the CRC-32/MPEG-2 check value")
        return 1

    keys = [
        0x0000000000000000,
        0xFFFFFFFFFFFFFFFF,
        0x0000000000000001,
        0x8000000000000000,
        0x3132333435363738,
        0x0000000012345678,
        0x0000000a1fffffff,
        0x0123456789ABCDEF,
        0xDEADBEEFCAFEF00D,
    ]
    for key in keys:
        print(f"'{{64'h{key:016x}, 32'h{key_crc(key, 64, CRC32_POLY):08x}, "
              f"32'h{key_crc(key, 64, CRC32C_POLY):08x}}}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
