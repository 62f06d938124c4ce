#!/usr/bin/env python3

import argparse
import hashlib
import sys

RESEED_WORDS = 24


def shake(data, length):
    return hashlib.shake_256(data).digest(length)


def words_to_bytes(words):
    return b"".join(w.to_bytes(8, "little") for w in words)


def draw_secret(entropy, first):
    return [entropy[first + j] ^ entropy[first + 4 + j] for j in range(4)]


def sample_support(stream, n, threshold, omega):
    y, x = [], []
    pos = 0
    while len(x) < omega:
        if pos + 3 > len(stream):
            raise ValueError("XOF stream too short")
        v = int.from_bytes(stream[pos:pos + 3], "little")
        pos += 3
        if v >= threshold:
            continue
        idx = v % n
        target = y if len(y) < omega else x
        if idx not in target:
            target.append(idx)
    return y, x


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()

    param, entropy, ek, dk = [], [], [], []
    with open(args.dump) as f:
        for line in f:
            fields = line.split()
            if fields[0] == "param":
                param.append(int(fields[1], 16))
            elif fields[0] == "entropy":
                entropy.append(int(fields[1], 16))
            elif fields[0] == "ek":
                ek.append(int(fields[1], 16))
            elif fields[0] == "dk":
                dk.append(int(fields[1], 16) ^ int(fields[2], 16))

    n = param[0] & 0xFFFF
    omega = (param[0] >> 16) & 0xFF
    threshold = (param[1] >> 32) & 0xFFFFFF
    dom_i = (param[3] >> 16) & 0xFF
    dom_xof = (param[3] >> 32) & 0xFF
    m = (n + 63) // 64

    seed_kem = draw_secret(entropy, RESEED_WORDS)
    sigma = draw_secret(entropy, RESEED_WORDS + 8)
    seeds = shake(words_to_bytes(seed_kem) + bytes([dom_i]), 64)
    seed_dk, seed_ek = seeds[:32], seeds[32:]

    stream = shake(seed_dk + bytes([dom_xof]), 3 * 64 * omega)
    y, x = sample_support(stream, n, threshold, omega)

    h = int.from_bytes(shake(seed_ek + bytes([dom_xof]), 8 * m), "little") & ((1 << n) - 1)
    mask = (1 << n) - 1
    s = sum(1 << i for i in x)
    for p in y:
        s ^= ((h << p) | (h >> (n - p))) & mask

    expected_ek = [int.from_bytes(seed_ek[8 * j:8 * j + 8], "little") for j in range(4)]
    expected_ek += [(s >> (64 * j)) & ((1 << 64) - 1) for j in range(m)]
    expected_dk = [int.from_bytes(seed_dk[8 * j:8 * j + 8], "little") for j in range(4)]
    expected_dk += sigma + seed_kem

    errors = 0
    if len(ek) != len(expected_ek):
        print(f"ek has {len(ek)} words, expected {len(expected_ek)}")
        errors += 1
    for i, (got, want) in enumerate(zip(ek, expected_ek)):
        if got != want:
            errors += 1
            if errors < 10:
                print(f"ek word {i}: 0x{got:016x}, expected 0x{want:016x}")
    for i, (got, want) in enumerate(zip(dk, expected_dk)):
        if got != want:
            errors += 1
            print(f"dk word {i} (share xor): 0x{got:016x}, expected 0x{want:016x}")
    if errors:
        print(f"FAIL keygen check: {errors} mismatches")
        sys.exit(1)
    print(f"PASS keygen check: ek of {len(ek)} words and dk recombined match")


if __name__ == "__main__":
    main()
