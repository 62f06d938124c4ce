#!/usr/bin/env python3

import argparse
import hashlib
import sys

RESEED_WORDS = 24


def shake(data, domain, first, length):
    data = bytes([domain]) + data if first else data + bytes([domain])
    return hashlib.shake_256(data).digest(length)


def words_to_bytes(words):
    return b"".join(w.to_bytes(8, "little") for w in words)


def draw_secret(entropy, first, length):
    count = (length + 7) // 8
    words = [entropy[first + j] ^ entropy[first + count + 1 + j] for j in range(count)]
    return words_to_bytes(words)[:length], 2 * count + 1


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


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
    first_i, first_xof = bits(param[12], 48, 1), bits(param[12], 49, 1)
    seed_bytes = bits(param[13], 48, 6)
    offsets = {"seed_ek": bits(param[13], 0, 16), "s": bits(param[13], 16, 16),
               "seed_dk": bits(param[14], 0, 16), "sigma": bits(param[14], 16, 16),
               "seed_kem": bits(param[14], 32, 16)}
    sizes = {"ek": bits(param[13], 32, 16), "dk": bits(param[14], 48, 16)}

    seed_kem, used = draw_secret(entropy, RESEED_WORDS, seed_bytes)
    sigma, _ = draw_secret(entropy, RESEED_WORDS + used, seed_bytes)
    seeds = shake(seed_kem, dom_i, first_i, 2 * seed_bytes)
    seed_dk, seed_ek = seeds[:seed_bytes], seeds[seed_bytes:]

    stream = shake(seed_dk, dom_xof, first_xof, 3 * 64 * omega)
    y, x = sample_support(stream, n, threshold, omega)

    h = int.from_bytes(shake(seed_ek, dom_xof, first_xof, 8 * m), "little") & ((1 << n) - 1)
    mask = (1 << n) - 1
    s = sum(1 << i for i in x)
    for p in y:
        s ^= ((h << p) | (h >> (n - p))) & mask

    expected = {"ek": {"seed_ek": seed_ek, "s": s.to_bytes((n + 7) // 8, "little")},
                "dk": {"seed_dk": seed_dk, "sigma": sigma, "seed_kem": seed_kem}}
    buffers = {"ek": words_to_bytes(ek), "dk": words_to_bytes(dk)}

    errors = 0
    for buffer, fields in expected.items():
        if len(buffers[buffer]) < sizes[buffer]:
            print(f"{buffer} has {len(buffers[buffer])} bytes in the dump, the layout gives "
                  f"{sizes[buffer]}")
            errors += 1
            continue
        for name, want in fields.items():
            got = buffers[buffer][offsets[name]:offsets[name] + len(want)]
            if got != want:
                errors += 1
                first = next(i for i in range(len(want)) if got[i] != want[i])
                print(f"{name} differs first at byte {first}: 0x{got[first]:02x}, "
                      f"expected 0x{want[first]:02x}")
    if errors:
        print(f"FAIL keygen check: {errors} mismatches")
        sys.exit(1)
    print(f"PASS keygen check: ek and dk fields of {len(buffers['ek'])} and {len(buffers['dk'])} "
          f"bytes match")


if __name__ == "__main__":
    main()
