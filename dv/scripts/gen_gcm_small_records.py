#!/usr/bin/env python3
"""Sealed 64-byte records for the formal-size testbench, from the cryptography package (AESGCM)."""
import argparse
import random
import struct

from cryptography.hazmat.primitives.ciphers.aead import AESGCM

RECORD_BYTES = 64
SEGMENT_RECORDS = 512
SEGMENT = 16
CONTEXT = 0
EPOCH = 0
RECORDS = 6


def words_le(data):
    return [struct.unpack("<I", data[i:i + 4])[0] for i in range(0, len(data), 4)]


def words_be(data):
    return [struct.unpack(">I", data[i:i + 4])[0] for i in range(0, len(data), 4)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=64)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    key = bytes(rng.randrange(256) for _ in range(32))
    salt_receive = 0xA600_0000 | rng.randrange(1 << 16)
    lines = []
    for record in range(RECORDS):
        index = SEGMENT * SEGMENT_RECORDS + 3 * record + 1
        counter = 0x10_0000 + 17 * record
        plaintext = bytes(rng.randrange(256) for _ in range(RECORD_BYTES))
        iv = struct.pack(">IQ", salt_receive, counter)
        aad = struct.pack("<QB3xI", index, CONTEXT, EPOCH)
        sealed = AESGCM(key).encrypt(iv, plaintext, aad)
        ciphertext, tag = sealed[:RECORD_BYTES], sealed[RECORD_BYTES:]
        fields = words_be(key) + [salt_receive, counter >> 32, counter & 0xFFFF_FFFF,
                                  index >> 32, index & 0xFFFF_FFFF, CONTEXT, EPOCH]
        fields += words_le(plaintext) + words_le(ciphertext) + words_be(tag)
        lines += [f"{word:08x}" for word in fields]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_gcm_small_records: wrote {RECORDS} records of {RECORD_BYTES} bytes to {args.out}")


if __name__ == "__main__":
    main()
