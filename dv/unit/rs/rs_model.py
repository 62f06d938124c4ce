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


def codec(delta, poly):
    """reedsolo keeps its tables in the module, so each use builds its codec afresh."""
    return reedsolo.RSCodec(2 * delta, nsize=255, fcr=1, prim=0x100 | poly, generator=2)


def encode(msg, delta, poly):
    """Symbols 0 to n1 - 1, parity first, from reedsolo's systematic encoder."""
    word = codec(delta, poly).encode(bytearray(msg[::-1]))
    return list(word[::-1])


def reedsolo_decode(received, delta, poly):
    msg, _, _ = codec(delta, poly).decode(bytearray(received[::-1]))
    return list(msg[::-1])


def model_decode(gf, received, n1, k, delta):
    """The decoder as the specification states it, for any number of errors."""
    alpha = gf(2)
    t = delta

    # syndromes
    received_poly = galois.Poly(gf(received[::-1]), field=gf)
    syn = list(received_poly(alpha ** np.arange(1, 2 * t + 1)))

    # inversionless berlekamp-massey, t + 1 coefficients, 2t iterations
    lam = [gf(1)] + [gf(0)] * t
    b = [gf(1)] + [gf(0)] * t
    gamma = gf(1)
    kk = 0
    for step in range(2 * t):
        d = gf(0)
        for j in range(min(step, t) + 1):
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
    beta = alpha ** (-np.arange(n1))
    lam_val = galois.Poly(gf(lam[::-1]), field=gf)(beta)
    odd = [lam[j] if j % 2 == 1 else gf(0) for j in range(t + 1)]
    lam_der = galois.Poly(gf(odd[1:][::-1]), field=gf)(beta)
    omega_val = galois.Poly(gf(omega[::-1]), field=gf)(beta)
    value = omega_val * lam_der**254
    out = np.array(received, dtype=int)
    fix = np.array(lam_val) == 0
    out[fix] ^= np.array(value, dtype=int)[fix]
    return [int(v) for v in out[2 * t : 2 * t + k]]


def write_case(f, name, mode, n1, k, delta, poly, gen, data_in, data_out, group):
    f.write(f"{name} {mode} {n1} {k} {delta} {poly} {group} {len(data_in)} {len(data_out)}\n")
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
    groups = {}
    count = 0
    with open(out_dir / "cases.txt", "w") as f:
        for line in cases_path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            name, mode, n1, k, delta, poly, errors, placement, seed = line.split()
            n1, k, delta, errors, seed = int(n1), int(k), int(delta), int(errors), int(seed)
            poly = int(poly, 16)
            assert n1 - k == 2 * delta
            assert galois.Poly.Int(0x100 | poly).is_primitive(), f"{name}: polynomial not primitive"
            gf = field(poly)
            rng = np.random.default_rng(seed)
            gen = generator(gf, delta)
            codec_gen = [int(c) for c in codec(delta, poly).gen[2 * delta]]
            assert codec_gen[::-1] == gen, f"{name}: generator differs from reedsolo's"
            gen = gen[: 2 * delta]
            group = groups.setdefault((mode, n1, k, delta), len(groups))
            msg = [int(v) for v in rng.integers(0, 256, k)]
            word = encode(msg, delta, poly)
            assert word[2 * delta :] == msg
            if mode == "enc":
                write_case(f, name, 1, n1, k, delta, poly, gen, msg, word, group)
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
                assert reedsolo_decode(received, delta, poly) == msg, f"{name}: reedsolo disagrees"
            else:
                print(f"{name}: {errors} errors, model returns the message: {expect == msg}")
            write_case(f, name, 0, n1, k, delta, poly, gen, received, expect, group)
            count += 1
    print(f"{count} cases written to {out_dir / 'cases.txt'}")


if __name__ == "__main__":
    main()
