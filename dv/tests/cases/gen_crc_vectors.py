#!/usr/bin/env python3
"""Write crc_vectors.hex, one CRC-32 and one CRC-16 step per line.

Fields: byte count, 64-bit data word (byte 0 in the low bits), CRC-32 state in
and out, CRC-16 state in and out. The CRC-32 state is the uninverted register,
the complement of what zlib.crc32 takes and returns.
"""
import binascii
import random
import sys
import zlib

MASK32 = 0xFFFFFFFF


def crc32_step(state, chunk):
    return zlib.crc32(chunk, state ^ MASK32) ^ MASK32


def main():
    out_path = sys.argv[1] if len(sys.argv) > 1 else "crc_vectors.hex"
    rng = random.Random(20261220)
    lines = []

    # Check values of both codes from their standard initial states
    check = b"123456789"
    assert crc32_step(MASK32, check) ^ MASK32 == 0xCBF43926
    assert binascii.crc_hqx(check, 0xFFFF) == 0x29B1

    for index in range(3000):
        # Every byte count, partial words over-represented for the 2-byte units
        nbytes = index % 9 if index < 900 else rng.choice([0, 1, 2, 1, 2, 3, 4, 5, 6, 7, 8, 8])
        word = rng.getrandbits(64)
        if index % 7 == 0:
            word = rng.choice([0, (1 << 64) - 1, 0x0101010101010101 << rng.randrange(8)])
        chunk = word.to_bytes(8, "little")[:nbytes]
        crc32_in = MASK32 if index % 5 == 0 else rng.getrandbits(32)
        crc16_in = 0xFFFF if index % 5 == 0 else rng.getrandbits(16)
        crc32_out = crc32_step(crc32_in, chunk)
        crc16_out = binascii.crc_hqx(chunk, crc16_in)
        lines.append(f"{nbytes:x} {word:016x} {crc32_in:08x} {crc32_out:08x} "
                     f"{crc16_in:04x} {crc16_out:04x}")

    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
