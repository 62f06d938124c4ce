#!/usr/bin/env python3

import argparse
import hashlib
import sys


def shake(data, length):
    return hashlib.shake_256(data).digest(length)


def to_bytes(words):
    return b"".join(w.to_bytes(8, "little") for w in words)


def secret(entropy, first):
    return [entropy[first + j] ^ entropy[first + 4 + j] for j in range(4)]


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
    n = param[0] & 0xFFFF
    omega = (param[0] >> 16) & 0xFF
    threshold = (param[1] >> 32) & 0xFFFFFF
    dom_i = (param[3] >> 16) & 0xFF
    dom_xof = (param[3] >> 32) & 0xFF
    m = (n + 63) // 64

    seed_kem = to_bytes(secret(entropy, 24))
    sigma = to_bytes(secret(entropy, 32))
    seeds = shake(seed_kem + bytes([dom_i]), 64)
    seed_dk, seed_ek = seeds[:32], seeds[32:]

    # take the stream long enough for any rejection run of these sizes
    y, x = fixed_weight_rej(shake(seed_dk + bytes([dom_xof]), 64 * omega), n, threshold, omega)
    mask = (1 << n) - 1
    h = int.from_bytes(shake(seed_ek + bytes([dom_xof]), 8 * m), "little") & mask
    s = 0
    for shift in y:
        s ^= ((h << shift) | (h >> (n - shift))) & mask
    for bit in x:
        s ^= 1 << bit
    ek = seed_ek + s.to_bytes(8 * m, "little")
    dk = seed_dk + sigma + seed_kem
    return ek, dk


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
        ek, dk = keygen(job["param"], job["entropy"])
        errors = []
        if to_bytes(job["ek"][:4]) != ek[:32]:
            errors.append("seed_ek")
        if to_bytes(job["ek"][4:]) != ek[32:]:
            errors.append("s")
        for name, lo in (("seed_dk", 0), ("sigma", 32), ("seed_KEM", 64)):
            if to_bytes(job["dk"])[lo:lo + 32] != dk[lo:lo + 32]:
                errors.append(name)
        if errors:
            failed += 1
            print(f"job {job['name']}: {', '.join(errors)} differ")
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
