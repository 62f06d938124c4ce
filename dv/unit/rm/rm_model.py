"""Stimulus and expected results for the Reed-Muller unit testbench.

Decode(w) and the encoder follow the Codes section of the specification:
c_j = b_7 xor (b_0 and j_0) xor ... xor (b_6 and j_6), copy r of symbol i at
vector bits 128 * (i * rm_dup + r), S_j the sum of the copies, T the Hadamard
transform of S with 64 * rm_dup taken off T[0], and the symbol the smallest x
of largest |T[x]|, with bit 7 set when T[x] >= 0.
"""

import sys
from pathlib import Path

import numpy as np

CODE_BITS = 128
ACC_WORDS = 1024
J = np.arange(CODE_BITS)
HADAMARD = np.array(
    [[(-1) ** bin(x & j).count("1") for j in range(CODE_BITS)] for x in range(CODE_BITS)],
    dtype=np.int64,
)


def encode_symbol(b):
    low = np.array([bin(b & 0x7F & j).count("1") & 1 for j in range(CODE_BITS)], dtype=np.uint8)
    return low ^ np.uint8((b >> 7) & 1)


def encode_vector(symbols, dup):
    return np.concatenate([encode_symbol(s) for s in symbols for _ in range(dup)])


def transform(bits, dup, i):
    copies = bits[CODE_BITS * i * dup:CODE_BITS * (i + 1) * dup].reshape(dup, CODE_BITS)
    sums = copies.sum(axis=0, dtype=np.int64)
    t = HADAMARD @ sums
    t[0] -= 64 * dup
    return t


def decode_vector(bits, dup, n1):
    symbols, ties = [], 0
    for i in range(n1):
        t = transform(bits, dup, i)
        mag = np.abs(t)
        best = mag.max()
        x = int(np.flatnonzero(mag == best)[0])
        ties += int(np.count_nonzero(mag == best) > 1)
        symbols.append(x | (0x80 if t[x] >= 0 else 0))
    return symbols, ties


def flip(rng, bits, start, length, count):
    where = rng.choice(length, size=count, replace=False)
    bits[start + where] ^= 1


def noisy_vector(rng, noise, dup, n1):
    symbols = [int(s) for s in rng.integers(0, 256, size=n1)]
    bits = encode_vector(symbols, dup)
    span = CODE_BITS * dup
    radius = 32 * dup
    for i in range(n1):
        start = i * span
        if noise == "clean":
            continue
        if noise == "inside":
            flip(rng, bits, start, span, int(rng.integers(0, radius)))
        elif noise == "radius":
            flip(rng, bits, start, span, radius - 1 + (i % 2))
        elif noise == "beyond":
            flip(rng, bits, start, span, int(rng.integers(radius, 2 * radius + 1)))
        elif noise == "random":
            bits[start:start + span] = rng.integers(0, 2, size=span, dtype=np.uint8)
        elif noise == "ties":
            # every copy sits halfway between the codewords of a and b, so |T| ties at both
            a = symbols[i]
            b = a ^ int(rng.integers(1, 128)) if i % 3 else a ^ 0x80 ^ int(rng.integers(1, 128))
            if i % 5 == 4:
                b = a ^ 0x80 ^ 0x01
            ca, cb = encode_symbol(a), encode_symbol(b)
            differ = np.flatnonzero(ca != cb)
            for r in range(dup):
                chosen = rng.choice(differ, size=len(differ) // 2, replace=False)
                copy = ca.copy()
                copy[chosen] = cb[chosen]
                bits[start + r * CODE_BITS:start + (r + 1) * CODE_BITS] = copy
        else:
            raise ValueError(f"unknown noise {noise}")
    return symbols, bits


def words_of(bits):
    padded = np.zeros(ACC_WORDS * 64, dtype=np.uint8)
    padded[:len(bits)] = bits
    weights = np.uint64(1) << np.arange(64, dtype=np.uint64)
    return [int(np.sum(padded[64 * w:64 * w + 64].astype(np.uint64) * weights)) for w in range(ACC_WORDS)]


def write_hex(path, values, digits):
    path.write_text("".join(f"{v:0{digits}x}\n" for v in values))


def main():
    cases_file, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
    names = []
    for line in cases_file.read_text().splitlines():
        line = line.split("#")[0].strip()
        if not line:
            continue
        name, mode, dup, n1, noise, seed = line.split()
        dup, n1, seed = int(dup), int(n1), int(seed)
        if not (1 <= dup <= 255 and 1 <= n1 <= 128 and 2 * n1 * dup <= ACC_WORDS):
            raise ValueError(f"case {name}: rm_dup {dup} and n1 {n1} out of range")
        rng = np.random.default_rng(seed)
        case_dir = out_dir / name
        case_dir.mkdir(parents=True, exist_ok=True)
        if mode == "decode":
            sent, bits = noisy_vector(rng, noise, dup, n1)
            expect, ties = decode_vector(bits, dup, n1)
            if noise in ("clean", "inside") and expect != sent:
                raise ValueError(f"case {name}: model failed inside the decoding radius")
            if noise == "ties" and ties < n1 // 2:
                raise ValueError(f"case {name}: only {ties} ties")
            acc = words_of(bits)
            write_hex(case_dir / "acc.hex", acc, 16)
            write_hex(case_dir / "expect_sym.hex", expect, 2)
            write_hex(case_dir / "sym.hex", [0] * n1, 2)
            write_hex(case_dir / "expect_acc.hex", acc, 16)
            detail = f"ties {ties} wrong {sum(e != s for e, s in zip(expect, sent))}"
        elif mode == "encode":
            symbols = [int(s) for s in rng.integers(0, 256, size=n1)]
            acc = [int(v) for v in rng.integers(0, 2**63, size=ACC_WORDS, dtype=np.uint64)]
            acc = [v | (int(rng.integers(0, 2)) << 63) for v in acc]
            code = words_of(encode_vector(symbols, dup))
            write_hex(case_dir / "acc.hex", acc, 16)
            write_hex(case_dir / "sym.hex", symbols, 2)
            write_hex(case_dir / "expect_sym.hex", [0] * n1, 2)
            write_hex(case_dir / "expect_acc.hex", [a ^ c for a, c in zip(acc, code)], 16)
            detail = "encode"
        else:
            raise ValueError(f"unknown mode {mode}")
        (case_dir / "case.txt").write_text(f"{int(mode == 'encode')} {dup} {n1}\n")
        names.append(name)
        print(f"{name}: rm_dup {dup}, n1 {n1}, {noise}, {detail}")
    (out_dir / "list.txt").write_text("".join(f"{n}\n" for n in names))


if __name__ == "__main__":
    main()
