#!/usr/bin/env python3

import argparse
import hashlib
import sys


def shake(data, domain, first, length):
    data = bytes([domain]) + data if first else data + bytes([domain])
    return hashlib.shake_256(data).digest(length)


def to_bytes(words):
    return b"".join(w.to_bytes(8, "little") for w in words)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class Layout:
    """Byte layout of parameter-block words w12 to w15."""

    def __init__(self, param, n):
        w12, w13, w14, w15 = param[12:16]
        self.first_i = bool(field(w12, 48, 1))
        self.first_xof = bool(field(w12, 49, 1))
        self.seed_bytes = field(w13, 48, 6)
        self.salt_bytes = field(w13, 56, 5)
        self.ek_bytes = field(w13, 32, 16)
        self.dk_bytes = field(w14, 48, 16)
        self.offsets = {"seed_ek": field(w13, 0, 16), "s": field(w13, 16, 16),
                        "seed_dk": field(w14, 0, 16), "sigma": field(w14, 16, 16),
                        "seed_kem": field(w14, 32, 16)}
        self.s_bytes = (n + 7) // 8


def draw(entropy, first, length):
    """Share 0 xor share 1 of a secret of length bytes, and the words it took."""
    count = (length + 7) // 8
    share0 = to_bytes(entropy[first:first + count])
    share1 = to_bytes(entropy[first + count + 1:first + 2 * count + 1])
    return bytes(a ^ b for a, b in zip(share0, share1))[:length], 2 * count + 1


def fixed_weight_rej(stream, n, threshold, omega):
    y, x = [], []
    for pos in range(0, len(stream) - 2, 3):
        v = int.from_bytes(stream[pos:pos + 3], "little")
        if v >= threshold:
            continue
        target = y if len(y) < omega else x
        if v % n not in target:
            target.append(v % n)
        if len(x) == omega:
            return y, x
    raise ValueError("XOF stream too short")


def keygen(param, entropy):
    """ek fields and dk fields (shares recombined) of a key generation."""
    n = param[0] & 0xFFFF
    omega = (param[0] >> 16) & 0xFF
    threshold = (param[1] >> 32) & 0xFFFFFF
    dom_i = (param[3] >> 16) & 0xFF
    dom_xof = (param[3] >> 32) & 0xFF
    m = (n + 63) // 64
    lay = Layout(param, n)

    seed_kem, used = draw(entropy, 24, lay.seed_bytes)
    sigma, _ = draw(entropy, 24 + used, lay.seed_bytes)
    seeds = shake(seed_kem, dom_i, lay.first_i, 2 * lay.seed_bytes)
    seed_dk, seed_ek = seeds[:lay.seed_bytes], seeds[lay.seed_bytes:]

    # take the stream long enough for any rejection run of these sizes
    stream = shake(seed_dk, dom_xof, lay.first_xof, 64 * omega)
    y, x = fixed_weight_rej(stream, n, threshold, omega)
    mask = (1 << n) - 1
    h = int.from_bytes(shake(seed_ek, dom_xof, lay.first_xof, 8 * m), "little") & mask
    s = 0
    for shift in y:
        s ^= ((h << shift) | (h >> (n - shift))) & mask
    for bit in x:
        s ^= 1 << bit
    ek = {"seed_ek": seed_ek, "s": s.to_bytes(lay.s_bytes, "little")}
    dk = {"seed_dk": seed_dk, "sigma": sigma, "seed_kem": seed_kem}
    return lay, ek, dk


def compare(lay, buffer, fields):
    """Names of the fields that differ from the buffer bytes at their offsets."""
    return [name for name, value in fields.items()
            if buffer[lay.offsets[name]:lay.offsets[name] + len(value)] != value]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()

    jobs = []
    with open(args.dump) as f:
        for line in f:
            fields = line.split()
            if fields[0] == "job":
                jobs.append({"name": " ".join(fields[1:]), "param": [], "entropy": [], "ek": [],
                             "dk": []})
            elif fields[0] == "dk":
                jobs[-1]["dk"].append(int(fields[1], 16) ^ int(fields[2], 16))
            else:
                jobs[-1][fields[0]].append(int(fields[1], 16))

    failed = 0
    for job in jobs:
        lay, ek, dk = keygen(job["param"], job["entropy"])
        errors = []
        if len(job["ek"]) * 8 < lay.ek_bytes or len(job["dk"]) * 8 < lay.dk_bytes:
            errors.append("buffers short in the dump")
        else:
            errors += compare(lay, to_bytes(job["ek"]), ek)
            errors += compare(lay, to_bytes(job["dk"]), dk)
        if errors:
            failed += 1
            print(f"job {job['name']}: {', '.join(errors)} differ")
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
