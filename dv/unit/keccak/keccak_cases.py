#!/usr/bin/env python3
"""Writes the SHAKE256 cases of the Keccak unit test as one $readmemh file."""

import argparse
import hashlib
import random

RATE = 136
MASK64 = (1 << 64) - 1

ROTATIONS = [
    0, 1, 62, 28, 27,
    36, 44, 6, 55, 20,
    3, 10, 43, 25, 39,
    41, 45, 15, 21, 8,
    18, 2, 61, 56, 14,
]

FLAG_PUBLIC = 1
FLAG_NO_STALL = 2
FLAG_ENDLESS = 4
FLAG_SHARE1_ZERO = 8
FLAG_ABORT = 16
FLAG_RESET = 32
FLAG_DOM_FIRST = 64
MAX_FIELDS = 5


def round_constants():
    # degree-8 LFSR of the Keccak reference, not a copied table
    state = 1
    constants = []
    for _ in range(24):
        value = 0
        for j in range(7):
            if state & 1:
                value |= 1 << ((1 << j) - 1)
            state <<= 1
            if state & 0x100:
                state ^= 0x171
        constants.append(value)
    return constants


CONSTANTS = round_constants()


def rotate(value, amount):
    return ((value << amount) | (value >> (64 - amount))) & MASK64 if amount else value


def keccak_f(lanes):
    a = list(lanes)
    for rc in CONSTANTS:
        parity = [a[x] ^ a[x + 5] ^ a[x + 10] ^ a[x + 15] ^ a[x + 20] for x in range(5)]
        effect = [parity[(x + 4) % 5] ^ rotate(parity[(x + 1) % 5], 1) for x in range(5)]
        b = [0] * 25
        for x in range(5):
            for y in range(5):
                b[y + 5 * ((2 * x + 3 * y) % 5)] = rotate(a[x + 5 * y] ^ effect[x], ROTATIONS[x + 5 * y])
        a = [b[i] ^ (~b[(i % 5 + 1) % 5 + 5 * (i // 5)] & b[(i % 5 + 2) % 5 + 5 * (i // 5)])
             for i in range(25)]
        a[0] ^= rc
    return a


def sponge(message, dom, length, dom_first=False):
    padded = bytearray([dom]) + bytearray(message) if dom_first else bytearray(message) + bytes([dom])
    padded += bytes([0x1F])
    padded.extend(bytes(-len(padded) % RATE))
    padded[-1] ^= 0x80
    lanes = [0] * 25
    for start in range(0, len(padded), RATE):
        block = padded[start:start + RATE]
        for i in range(RATE // 8):
            lanes[i] ^= int.from_bytes(block[8 * i:8 * i + 8], "little")
        lanes = keccak_f(lanes)
    out = bytearray()
    while len(out) < length:
        out.extend(b"".join(lanes[i].to_bytes(8, "little") for i in range(RATE // 8)))
        lanes = keccak_f(lanes)
    return bytes(out[:length])


def expected(message, dom, length, dom_first=False):
    modelled = sponge(message, dom, length, dom_first)
    hashed = bytes([dom]) + message if dom_first else message + bytes([dom])
    reference = hashlib.shake_256(hashed).digest(length)
    assert modelled == reference, "model disagrees with shake_256"
    return reference


def words(data):
    padded = data + bytes(-len(data) % 8)
    return [int.from_bytes(padded[i:i + 8], "little") for i in range(0, len(padded), 8)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    lengths = [0, 1, 7, 8, 9, 135, 136, 137, 272, 300] + [rng.randrange(701) for _ in range(4)]
    squeezes = [1, 32, 64, 136, 137, 300, 600]
    cases = []
    for index, length in enumerate(lengths):
        flags = FLAG_PUBLIC if index % 2 else 0
        if index % 5 == 3:
            flags |= FLAG_SHARE1_ZERO
        cases.append((flags, rng.randbytes(length), 0x1F, squeezes[index % len(squeezes)], 0))

    # every squeeze length on a short message, both output modes
    for index, squeeze in enumerate(squeezes):
        cases.append((FLAG_PUBLIC * (index % 2 == 0), rng.randbytes(rng.randrange(1, 40)), 0x1F, squeeze, 0))

    # programmable domain byte
    cases.append((FLAG_PUBLIC, rng.randbytes(50), 0x06, 32, 0))
    cases.append((0, rng.randbytes(135), 0x06, 32, 0))
    cases.append((FLAG_PUBLIC, rng.randbytes(200), 0x06, 300, 0))
    cases.append((0, rng.randbytes(136), 0x5A, 137, 0))
    # domain byte in the last rate byte, and the suffix meeting the final pad bit
    cases.append((FLAG_PUBLIC, rng.randbytes(135), 0x9F, 64, 0))
    cases.append((0, rng.randbytes(134), 0x80, 200, 0))
    cases.append((0, rng.randbytes(271), 0x02, 32, 0))
    cases.append((FLAG_PUBLIC, b"", 0x00, 64, 0))

    # squeeze until clear, then aborts and resets in mid-job, each followed by a normal case
    cases.append((FLAG_ENDLESS, rng.randbytes(77), 0x1F, 0, 40))
    for stop in (FLAG_ABORT, FLAG_RESET, FLAG_ABORT, FLAG_RESET):
        cases.append((stop, rng.randbytes(400), 0x1F, 64, 0))
        cases.append((FLAG_PUBLIC * (stop == FLAG_ABORT), rng.randbytes(33), 0x1F, 48, 0))

    # throughput, no stalls
    cases.append((FLAG_PUBLIC | FLAG_NO_STALL, rng.randbytes(3 * RATE), 0x1F, 3 * RATE, 0))
    cases = [case + ([len(case[1])],) for case in cases]

    # the leading domain byte moves every field by one byte; lengths put the suffix on each edge
    for length in (0, 6, 7, 8, 133, 134, 135, 136):
        cases.append((FLAG_DOM_FIRST | FLAG_PUBLIC * (length % 2), rng.randbytes(length),
                      rng.randrange(256), 64, 0, [length] if length else []))

    # fields of random length, so each starts anywhere in the rate, with the domain byte first or last
    for index in range(80):
        fields = [rng.randrange(1, 301) for _ in range(rng.randrange(1, MAX_FIELDS + 1))]
        flags = rng.choice([0, FLAG_DOM_FIRST]) | rng.choice([0, FLAG_PUBLIC])
        if index % 3 == 0:
            flags |= FLAG_SHARE1_ZERO
        cases.append((flags, rng.randbytes(sum(fields)), rng.randrange(256),
                      rng.choice(squeezes), 0, fields))

    # every byte offset within a lane is a field start, with the domain byte on either side
    starts = set()
    for flags, _, _, _, _, fields in cases:
        position = 1 if flags & FLAG_DOM_FIRST else 0
        for length in fields:
            starts.add(position % RATE)
            position += length
    assert len({start % 8 for start in starts}) == 8, "a lane offset is never a field start"
    assert any(case[0] & FLAG_DOM_FIRST and len(case[5]) > 1 for case in cases)

    image = [len(cases)]
    for flags, message, dom, squeeze, endless_words, fields in cases:
        assert sum(fields) == len(message) and len(fields) <= MAX_FIELDS
        out_words = endless_words if flags & FLAG_ENDLESS else (squeeze + 7) // 8
        digest = b"" if flags & (FLAG_ABORT | FLAG_RESET) else expected(
            message, dom, 8 * out_words, bool(flags & FLAG_DOM_FIRST))
        image += [flags, len(message), dom, squeeze, out_words, len(fields)]
        image += fields + [0] * (MAX_FIELDS - len(fields))
        offset = 0
        for length in fields:
            image += words(message[offset:offset + length])
            offset += length
        image += words(digest) if digest else [0] * out_words
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("".join(f"{word:016x}\n" for word in image))
    print(f"{len(cases)} cases, {len(image)} words, fields start at {len(starts)} rate positions")


if __name__ == "__main__":
    main()
