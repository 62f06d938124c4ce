#!/usr/bin/env python3
"""Keccak-p model of the mask generator, written from the Keccak reference.

The permutation is generic over the lane width, so the same code gives
Keccak-f[1600], which is checked against hashlib before any vector is written.
"""

import argparse
import hashlib
import random
import sys

INSTANCES = 6
RATE_LANES = 16
SEED_WORDS = 24
ROUNDS_PER_STEP = 4
ROUNDS_PER_PERM = 20
WARM_STEPS = 5
TAG_LANE = 24
TAG_BASE = 0x5A00


def round_constant_bit(t):
    """rc(t) from the linear feedback register x^8 + x^6 + x^5 + x^4 + 1."""
    if t % 255 == 0:
        return 1
    r = [1, 0, 0, 0, 0, 0, 0, 0]
    for _ in range(t % 255):
        r = [0] + r
        r[0] ^= r[8]
        r[4] ^= r[8]
        r[5] ^= r[8]
        r[6] ^= r[8]
        r = r[:8]
    return r[0]


def round_constant(ir, log_w):
    value = 0
    for j in range(log_w + 1):
        if round_constant_bit(j + 7 * ir):
            value |= 1 << ((1 << j) - 1)
    return value


def rho_offsets(w):
    offsets = [[0] * 5 for _ in range(5)]
    x, y = 1, 0
    for t in range(24):
        offsets[x][y] = ((t + 1) * (t + 2) // 2) % w
        x, y = y, (2 * x + 3 * y) % 5
    return offsets


def rotl(value, amount, w):
    amount %= w
    mask = (1 << w) - 1
    return ((value << amount) | (value >> (w - amount))) & mask if amount else value


def keccak_round(a, ir, w):
    """One round on a[x][y]; lane index in the flat state is x + 5y."""
    log_w = w.bit_length() - 1
    mask = (1 << w) - 1
    c = [a[x][0] ^ a[x][1] ^ a[x][2] ^ a[x][3] ^ a[x][4] for x in range(5)]
    d = [c[(x - 1) % 5] ^ rotl(c[(x + 1) % 5], 1, w) for x in range(5)]
    a = [[a[x][y] ^ d[x] for y in range(5)] for x in range(5)]
    r = rho_offsets(w)
    b = [[0] * 5 for _ in range(5)]
    for x in range(5):
        for y in range(5):
            b[y][(2 * x + 3 * y) % 5] = rotl(a[x][y], r[x][y], w)
    a = [[b[x][y] ^ ((~b[(x + 1) % 5][y] & mask) & b[(x + 2) % 5][y])
          for y in range(5)] for x in range(5)]
    a[0][0] ^= round_constant(ir, log_w) & mask
    return a


def to_grid(lanes):
    return [[lanes[x + 5 * y] for y in range(5)] for x in range(5)]


def from_grid(a):
    return [a[i % 5][i // 5] for i in range(25)]


def keccak_p(lanes, w, round_indices):
    a = to_grid(lanes)
    for ir in round_indices:
        a = keccak_round(a, ir, w)
    return from_grid(a)


def keccak_f1600(lanes):
    return keccak_p(lanes, 64, range(24))


def sponge_1600(message, rate_bytes, suffix, out_bytes):
    """Pad10*1 sponge over Keccak-f[1600], little-endian lanes."""
    data = bytearray(message) + bytes([suffix])
    while len(data) % rate_bytes:
        data.append(0)
    data[-1] |= 0x80
    lanes = [0] * 25
    for block in range(0, len(data), rate_bytes):
        for i in range(rate_bytes // 8):
            lanes[i] ^= int.from_bytes(data[block + 8 * i:block + 8 * i + 8], "little")
        lanes = keccak_f1600(lanes)
    out = bytearray()
    while True:
        for i in range(rate_bytes // 8):
            out += lanes[i].to_bytes(8, "little")
        if len(out) >= out_bytes:
            return bytes(out[:out_bytes])
        lanes = keccak_f1600(lanes)


def self_test():
    """The generic permutation at w = 64 must reproduce SHA3-256 and SHAKE256."""
    rng = random.Random(1600)
    messages = [b"", b"abc", bytes(135), bytes(136), bytes(rng.getrandbits(8) for _ in range(300))]
    for message in messages:
        if sponge_1600(message, 136, 0x06, 32) != hashlib.sha3_256(message).digest():
            raise AssertionError(f"sha3_256 mismatch for a {len(message)}-byte message")
        if sponge_1600(message, 136, 0x1F, 200) != hashlib.shake_256(message).digest(200):
            raise AssertionError(f"shake_256 mismatch for a {len(message)}-byte message")
    # the truncated constants follow from the same register
    expect = [0x0001, 0x8082, 0x808A, 0x8000, 0x808B]
    got = [round_constant(ir, 4) for ir in range(5)]
    if got != expect:
        raise AssertionError(f"16-bit round constants {got}")
    return len(messages)


class Generator:
    """Six Keccak-p[400] instances seeded from 24 entropy words."""

    def __init__(self, words):
        assert len(words) == SEED_WORDS
        self.states = []
        for i in range(INSTANCES):
            lanes = [0] * 25
            lanes[TAG_LANE] = TAG_BASE + i
            for j in range(4):
                word = words[4 * i + j]
                for t in range(4):
                    lanes[4 * j + t] ^= (word >> (16 * t)) & 0xFFFF
            self.states.append(lanes)
        self.phase = 0
        for _ in range(WARM_STEPS):
            self.step()

    def step(self):
        rounds = [ROUNDS_PER_STEP * self.phase + r for r in range(ROUNDS_PER_STEP)]
        self.states = [keccak_p(s, 16, rounds) for s in self.states]
        self.phase = (self.phase + 1) % (ROUNDS_PER_PERM // ROUNDS_PER_STEP)

    def output(self):
        value = 0
        for i, lanes in enumerate(self.states):
            for k in range(RATE_LANES):
                value |= lanes[k] << (256 * i + 16 * k)
        return value


def write_vectors(out_prefix, sets, steps, seed):
    rng = random.Random(seed)
    with open(out_prefix + "_seed.hex", "w") as seed_file, \
            open(out_prefix + "_step.hex", "w") as step_file:
        for _ in range(sets):
            words = [rng.getrandbits(64) for _ in range(SEED_WORDS)]
            for word in words:
                seed_file.write(f"{word:016x}\n")
            gen = Generator(words)
            for _ in range(steps):
                step_file.write(f"{gen.output():0384x}\n")
                gen.step()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", help="prefix of the vector files")
    parser.add_argument("--sets", type=int, default=4)
    parser.add_argument("--steps", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    checked = self_test()
    print(f"keccak-f[1600] matches hashlib on {checked} messages")
    if args.out:
        write_vectors(args.out, args.sets, args.steps, args.seed)
        print(f"wrote {args.sets} seed sets of {args.steps} steps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
