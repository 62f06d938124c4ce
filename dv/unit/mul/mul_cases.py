"""Operands and expected products for the multiplier unit test.

The product is v_dense * v_sparse1 + v_sparse2 in GF(2)[x]/(x^n - 1). It is computed
twice, with galois polynomial arithmetic and with NumPy rotations, and the two must agree.
"""

import argparse
import pathlib

import galois
import numpy as np

COEF_DEPTH = 512
DENSE_DEPTH = 1024
WORD = 64


def words_of(bits, n):
    m = (n + WORD - 1) // WORD
    padded = np.zeros(m * WORD, dtype=np.uint8)
    padded[:n] = bits
    weights = np.left_shift(np.uint64(1), np.arange(WORD, dtype=np.uint64))
    return [int(np.bitwise_or.reduce(padded[w * WORD:(w + 1) * WORD].astype(np.uint64) * weights))
            for w in range(m)]


def galois_product(dense, support1, support2, n, insert):
    gf2 = galois.GF(2)
    dense_poly = galois.Poly(gf2(dense[::-1].copy()))
    sparse1 = galois.Poly.Degrees(sorted(support1, reverse=True))
    modulus = galois.Poly.Degrees([n, 0])
    product = dense_poly * sparse1
    if insert:
        product = product + galois.Poly.Degrees(sorted(support2, reverse=True))
    product = product % modulus
    bits = np.zeros(n, dtype=np.uint8)
    for degree in product.nonzero_degrees:
        bits[int(degree)] = 1
    return bits


def numpy_product(dense, support1, support2, n, insert):
    bits = np.zeros(n, dtype=np.uint8)
    for s in support1:
        bits ^= np.roll(dense, int(s))
    if insert:
        for s in support2:
            bits[int(s)] ^= 1
    return bits


def write_hex(path, values, digits, depth):
    with open(path, "w") as out:
        for index in range(depth):
            value = values[index] if index < len(values) else 0
            out.write(f"{value:0{digits}x}\n")


def generate(out, n, omega, seed, lanes_log2=0, insert=True, tail_insert=False):
    m = (n + WORD - 1) // WORD
    rng = np.random.default_rng(seed)

    # operands
    support1 = rng.choice(n, omega, replace=False)
    if tail_insert:
        if n % WORD == 0:
            raise SystemExit("a tail insert needs a partial last word")
        tail = int(rng.integers(WORD * (m - 1), n))
        others = rng.choice(np.setdiff1d(np.arange(n), [tail]), omega - 1, replace=False)
        support2 = np.concatenate(([tail], others))
        rng.shuffle(support2)
    else:
        support2 = rng.choice(n, omega, replace=False)
    dense = rng.integers(0, 2, n).astype(np.uint8)

    # boolean sharing of the support indices
    mask1 = rng.integers(0, 1 << 16, omega)
    mask2 = rng.integers(0, 1 << 16, omega)
    base1 = int(rng.integers(0, COEF_DEPTH - 2 * omega))
    base2 = base1 + omega + int(rng.integers(0, COEF_DEPTH - 2 * omega - base1 + 1))
    coef0 = [int(rng.integers(0, 1 << 16)) for _ in range(COEF_DEPTH)]
    coef1 = [int(rng.integers(0, 1 << 16)) for _ in range(COEF_DEPTH)]
    for i in range(omega):
        coef0[base1 + i] = int(support1[i]) ^ int(mask1[i])
        coef1[base1 + i] = int(mask1[i])
        coef0[base2 + i] = int(support2[i]) ^ int(mask2[i])
        coef1[base2 + i] = int(mask2[i])

    # expected product, two ways
    expect_galois = galois_product(dense, support1, support2, n, insert)
    expect_numpy = numpy_product(dense, support1, support2, n, insert)
    if not np.array_equal(expect_galois, expect_numpy):
        raise SystemExit("galois and NumPy products differ")

    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    write_hex(out / "coef0.hex", coef0, 4, COEF_DEPTH)
    write_hex(out / "coef1.hex", coef1, 4, COEF_DEPTH)
    write_hex(out / "dense.hex", words_of(dense, n), 16, DENSE_DEPTH)
    write_hex(out / "expect.hex", words_of(expect_galois, n), 16, DENSE_DEPTH)
    with open(out / "params.txt", "w") as params:
        params.write(f"{n} {omega} {int(insert)} {lanes_log2} {base1} {base2}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True, help="one case a line: name n omega seed lanes_log2 flags")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    for line in open(args.table):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        name, n, omega, seed, lanes_log2 = fields[0], *map(int, fields[1:5])
        flags = set(fields[5:])
        generate(pathlib.Path(args.out) / name, n, omega, seed, lanes_log2,
                 insert="no-insert" not in flags, tail_insert="tail-insert" in flags)


if __name__ == "__main__":
    main()
