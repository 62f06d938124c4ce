"""Reed-Solomon cases for the dpk_rs testbench.

Expected values come from reedsolo and galois. The decoder model follows the formulation in the
Codes section of the specification, and for up to delta errors it is checked against reedsolo
before any case is written.
"""

import sys
from pathlib import Path

import galois
import numpy as np
import reedsolo

FIELD_POLY = 0x1D
GEN_BYTES = 64


def field(poly):
    return galois.GF(2**8, irreducible_poly=0x100 | poly)


def generator(gf, delta):
    """g(x) = (x - alpha) ... (x - alpha^(2 delta)), coefficients from degree 0 up."""
    alpha = gf(2)
    g = galois.Poly([1], field=gf)
    for i in range(1, 2 * delta + 1):
        g = g * galois.Poly([1, alpha**i], field=gf)
    return [int(c) for c in g.coeffs[::-1]]


def codec(delta):
    return reedsolo.RSCodec(2 * delta, nsize=255, fcr=1, prim=0x100 | FIELD_POLY, generator=2)


def encode(msg, delta):
    """Symbols 0 to n1 - 1, parity first, from reedsolo's systematic encoder."""
    word = codec(delta).encode(bytearray(msg[::-1]))
    return list(word[::-1])


def reedsolo_decode(received, delta):
    msg, _, _ = codec(delta).decode(bytearray(received[::-1]))
    return list(msg[::-1])


def model_decode(gf, received, n1, k, delta):
    """The decoder as the specification states it, for any number of errors."""
    alpha = gf(2)
    t = delta

    # syndromes
    syn = []
    for j in range(2 * t):
        acc = gf(0)
        for i in range(n1 - 1, -1, -1):
            acc = acc * alpha ** (j + 1) + gf(received[i])
        syn.append(acc)

    # inversionless berlekamp-massey, t + 1 coefficients, 2t iterations
    lam = [gf(1)] + [gf(0)] * t
    b = [gf(1)] + [gf(0)] * t
    gamma = gf(1)
    kk = 0
    for step in range(2 * t):
        d = gf(0)
        for j in range(t + 1):
            if step - j >= 0:
                d = d + lam[j] * syn[step - j]
        new_lam = [gamma * lam[j] + (d * b[j - 1] if j > 0 else gf(0)) for j in range(t + 1)]
        if d != 0 and kk >= 0:
            b = list(lam)
            gamma = d
            kk = -kk - 1
        else:
            b = [gf(0)] + b[:t]
            kk = kk + 1
        lam = new_lam

    # evaluator, omega_i for i < t
    omega = [gf(0)] * t
    for i in range(t):
        for j in range(i + 1):
            omega[i] = omega[i] + lam[j] * syn[i - j]

    # search and correction at every position
    out = list(received)
    for i in range(n1):
        beta = alpha ** (-i)
        lam_val = sum((lam[j] * beta**j for j in range(t + 1)), gf(0))
        lam_der = sum((lam[j] * beta ** (j - 1) for j in range(1, t + 1, 2)), gf(0))
        omega_val = sum((omega[j] * beta**j for j in range(t)), gf(0))
        value = omega_val * lam_der**254
        if lam_val == 0:
            out[i] ^= int(value)
    return out[2 * t : 2 * t + k]


def write_case(f, name, mode, n1, k, delta, gen, data_in, data_out, group):
    f.write(f"{name} {mode} {n1} {k} {delta} {FIELD_POLY} {group} {len(data_in)} {len(data_out)}\n")
    f.write(" ".join(f"{v:02x}" for v in gen + [0] * (GEN_BYTES - len(gen))) + "\n")
    f.write(" ".join(f"{v:02x}" for v in data_in) + "\n")
    f.write(" ".join(f"{v:02x}" for v in data_out) + "\n")


def error_positions(rng, n1, errors, placement):
    if placement == "none":
        return []
    if placement == "first":
        return [0]
    if placement == "last":
        return [n1 - 1]
    positions = [int(p) for p in rng.choice(n1, errors, replace=False)]
    if placement == "ends":
        rest = [p for p in positions if p not in (0, n1 - 1)][: errors - 2]
        positions = [0, n1 - 1] + rest
    return positions


def main():
    cases_path, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
    out_dir.mkdir(parents=True, exist_ok=True)
    gf = field(FIELD_POLY)
    groups = {}
    count = 0
    with open(out_dir / "cases.txt", "w") as f:
        for line in cases_path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            name, mode, n1, k, delta, errors, placement, seed = line.split()
            n1, k, delta, errors, seed = int(n1), int(k), int(delta), int(errors), int(seed)
            assert n1 - k == 2 * delta
            rng = np.random.default_rng(seed)
            gen = generator(gf, delta)
            codec_gen = [int(c) for c in codec(delta).gen[2 * delta]]
            assert codec_gen[::-1] == gen, f"{name}: generator differs from reedsolo's"
            gen = gen[: 2 * delta]
            group = groups.setdefault((mode, n1, k, delta), len(groups))
            msg = [int(v) for v in rng.integers(0, 256, k)]
            word = encode(msg, delta)
            assert word[2 * delta :] == msg
            if mode == "enc":
                write_case(f, name, 1, n1, k, delta, gen, msg, word, group)
                count += 1
                continue
            positions = error_positions(rng, n1, errors, placement)
            assert len(set(positions)) == errors
            received = list(word)
            for p in positions:
                received[p] ^= int(rng.integers(1, 256))
            expect = model_decode(gf, received, n1, k, delta)
            if errors <= delta:
                assert expect == msg, f"{name}: model does not correct"
                assert reedsolo_decode(received, delta) == msg, f"{name}: reedsolo disagrees"
            else:
                print(f"{name}: {errors} errors, model returns the message: {expect == msg}")
            write_case(f, name, 0, n1, k, delta, gen, received, expect, group)
            count += 1
    print(f"{count} cases written to {out_dir / 'cases.txt'}")


if __name__ == "__main__":
    main()
