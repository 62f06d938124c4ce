#!/usr/bin/env python3
"""Writes the sponge cases of the Keccak unit test as one $readmemh file."""

import argparse
import hashlib
import random

RATE = 136
RATE72 = 72
SHAKE_SUFFIX = 0x1F
SHA3_SUFFIX = 0x06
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
FLAG_SHA3 = 128
FLAG_RATE72 = 256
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


def sponge(data, length, rate=RATE, suffix=SHAKE_SUFFIX):
    padded = bytearray(data) + bytes([suffix])
    padded.extend(bytes(-len(padded) % rate))
    padded[-1] ^= 0x80
    lanes = [0] * 25
    for start in range(0, len(padded), rate):
        block = padded[start:start + rate]
        for i in range(rate // 8):
            lanes[i] ^= int.from_bytes(block[8 * i:8 * i + 8], "little")
        lanes = keccak_f(lanes)
    out = bytearray()
    while len(out) < length:
        out.extend(b"".join(lanes[i].to_bytes(8, "little") for i in range(rate // 8)))
        lanes = keccak_f(lanes)
    return bytes(out[:length])


# hashlib's output for the standard sponges; SHA3 stops at its digest length
REFERENCES = {
    (RATE, SHAKE_SUFFIX): lambda data, length: hashlib.shake_256(data).digest(length),
    (RATE, SHA3_SUFFIX): lambda data, length: hashlib.sha3_256(data).digest()[:length],
    (RATE72, SHA3_SUFFIX): lambda data, length: hashlib.sha3_512(data).digest()[:length],
}


def sponge_of(flags):
    rate = RATE72 if flags & FLAG_RATE72 else RATE
    return rate, SHA3_SUFFIX if flags & FLAG_SHA3 else SHAKE_SUFFIX


def check_model(rng):
    for (rate, suffix), reference in REFERENCES.items():
        for length in (0, 1, 70, 71, 72, 73, 134, 135, 136, 137, 143, 144, 272, 409):
            data = rng.randbytes(length)
            digest = reference(data, 200)
            assert sponge(data, 200, rate, suffix)[:len(digest)] == digest, \
                f"model disagrees with hashlib at rate {rate}, suffix {suffix:#04x}"


# hashlib where it reaches, the model past a SHA3 digest and for the 72-byte SHAKE sponge
def expected(message, dom, length, dom_first=False, rate=RATE, suffix=SHAKE_SUFFIX):
    hashed = bytes([dom]) + message if dom_first else message + bytes([dom])
    modelled = sponge(hashed, length, rate, suffix)
    reference = REFERENCES[rate, suffix](hashed, length) if (rate, suffix) in REFERENCES else b""
    assert modelled.startswith(reference), "model disagrees with hashlib"
    return reference + modelled[len(reference):]


def words(data):
    padded = data + bytes(-len(data) % 8)
    return [int.from_bytes(padded[i:i + 8], "little") for i in range(0, len(padded), 8)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    check_model(random.Random(args.seed + 1))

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

    # both suffixes at both rates, absorb lengths on the edges of either block
    modes = (0, FLAG_SHA3, FLAG_RATE72, FLAG_SHA3 | FLAG_RATE72)
    edges = (0, 1, 70, 71, 72, 73, 134, 135, 136, 137, 143, 144, 216, 409)
    for mode in modes:
        for index, length in enumerate(edges):
            for order in (0, FLAG_DOM_FIRST):
                flags = mode | order | FLAG_PUBLIC * ((index + bool(order)) % 2)
                cases.append((flags, rng.randbytes(length), rng.randrange(256),
                              (32, 64, 200)[index % 3], 0, [length] if length else []))
        for _ in range(6):
            fields = [rng.randrange(1, 160) for _ in range(rng.randrange(2, MAX_FIELDS + 1))]
            flags = mode | rng.choice([0, FLAG_DOM_FIRST]) | rng.choice([0, FLAG_PUBLIC])
            cases.append((flags, rng.randbytes(sum(fields)), rng.randrange(256),
                          rng.choice(squeezes), 0, fields))

    # squeeze until clear over four blocks and a bit of each rate, public and secret
    for mode in modes:
        rate, _ = sponge_of(mode)
        for order in (0, FLAG_DOM_FIRST | FLAG_PUBLIC):
            length = rng.randrange(1, 200)
            cases.append((mode | order | FLAG_ENDLESS, rng.randbytes(length), rng.randrange(256), 0,
                          4 * rate // 8 + 3, [length]))

    # a stop in the short rate, and a default case after it
    for stop in (FLAG_ABORT, FLAG_RESET):
        cases.append((stop | FLAG_SHA3 | FLAG_RATE72, rng.randbytes(400), 0x00, 64, 0, [400]))
        cases.append((FLAG_PUBLIC, rng.randbytes(100), 0x01, 32, 0, [100]))

    # throughput of the short rate, no stalls
    for mode in (FLAG_RATE72 | FLAG_PUBLIC, FLAG_RATE72 | FLAG_SHA3):
        cases.append((mode | FLAG_NO_STALL, rng.randbytes(3 * RATE72), 0x1F, 3 * RATE72, 0,
                      [3 * RATE72]))

    # every byte offset within a lane is a field start, with the domain byte on either side
    starts = set()
    for flags, _, _, _, _, fields in cases:
        rate, _ = sponge_of(flags)
        position = 1 if flags & FLAG_DOM_FIRST else 0
        for length in fields:
            starts.add((rate, position % rate))
            position += length
    for rate in (RATE, RATE72):
        assert len({start % 8 for size, start in starts if size == rate}) == 8, \
            f"a lane offset is never a field start at rate {rate}"
    assert any(case[0] & FLAG_DOM_FIRST and len(case[5]) > 1 for case in cases)

    image = [len(cases)]
    for flags, message, dom, squeeze, endless_words, fields in cases:
        assert sum(fields) == len(message) and len(fields) <= MAX_FIELDS
        out_words = endless_words if flags & FLAG_ENDLESS else (squeeze + 7) // 8
        digest = b"" if flags & (FLAG_ABORT | FLAG_RESET) else expected(
            message, dom, 8 * out_words, bool(flags & FLAG_DOM_FIRST), *sponge_of(flags))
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
