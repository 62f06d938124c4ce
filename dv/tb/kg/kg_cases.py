#!/usr/bin/env python3

import argparse
import pathlib

import galois

FIELD_POLY = 0x11D

# name: n, omega, omega_r, n1, k, delta, rm_dup, domain bytes G, H, I, J, XOF
SETS = {
    "kg_param_hqc1": (17669, 66, 75, 46, 16, 15, 3, (0x23, 0x24, 0x22, 0x25, 0x21)),
    "kg_param_hqc1w": (17669, 67, 76, 46, 16, 15, 3, (0x33, 0x34, 0x32, 0x35, 0x31)),
    "kg_param_hqc3": (35851, 100, 114, 56, 24, 16, 5, (0x43, 0x44, 0x42, 0x45, 0x41)),
    "kg_param_hqc3w": (35851, 101, 115, 56, 24, 16, 5, (0x53, 0x54, 0x52, 0x55, 0x51)),
    "kg_param_hqc5": (57637, 131, 149, 90, 32, 29, 5, (0x63, 0x64, 0x62, 0x65, 0x61)),
    "kg_param_hqc5w": (57637, 132, 150, 90, 32, 29, 5, (0x73, 0x74, 0x72, 0x75, 0x71)),
}


def generator(delta):
    field = galois.GF(2**8, irreducible_poly=FIELD_POLY)
    alpha = field.primitive_element
    assert int(alpha) == 2
    g = galois.Poly([1], field=field)
    for i in range(1, 2 * delta + 1):
        g *= galois.Poly([1, alpha**i], field=field)
    for i in range(1, 2 * delta + 1):
        assert g(alpha**i) == 0
    code = galois.ReedSolomon(255, 255 - 2 * delta, field=field, alpha=alpha)
    assert code.generator_poly == g
    coeffs = [int(c) for c in g.coeffs[::-1]]
    assert len(coeffs) == 2 * delta + 1 and coeffs[-1] == 1 and coeffs[0] != 0
    return coeffs[:-1]


def default_layout(n, l):
    """Words w12 to w15: fields back to back, 32-byte seeds, a 16-byte salt, domain bytes last."""
    s_bytes, v_bytes = (n + 7) // 8, l // 8
    w12 = 0x0000_4688_0088_0008
    w13 = 0 | 32 << 16 | (32 + s_bytes) << 32 | 32 << 48 | 16 << 56
    w14 = 0 | 32 << 16 | 64 << 32 | 96 << 48
    w15 = 0 | s_bytes << 16 | (s_bytes + v_bytes) << 32 | (s_bytes + v_bytes + 16) << 48
    return [w12, w13, w14, w15]


def block(n, omega, omega_r, n1, k, delta, rm_dup, domains):
    l = n1 * 128 * rm_dup
    n_mu = (1 << 24) // n
    threshold = n_mu * n
    assert n_mu * n <= 1 << 24 < (n_mu + 1) * n
    assert 1 <= l <= n and n1 - k == 2 * delta
    # the requirements' weights come first; a set past the specification's coefficient RAM
    # limit (3 omega_r + 64 <= 512) is still written, and its job is expected to end with PARAM
    words = [0] * 16
    words[0] = n | omega << 16 | omega_r << 24 | l << 32
    words[1] = n_mu | threshold << 32
    words[2] = n1 | k << 8 | delta << 16 | rm_dup << 24 | (FIELD_POLY & 0xFF) << 32
    for i, dom in enumerate(domains):
        words[3] |= dom << (8 * i)
    poly = bytes(generator(delta)).ljust(64, b"\0")
    for i in range(8):
        words[4 + i] = int.from_bytes(poly[8 * i:8 * i + 8], "little")
    words[12:16] = default_layout(n, l)
    return words


# the standard's blocks: SHA3 for G, H, I and J (rate 72 for G and I), the standard's key schedule
# and sampler rules, sigma of k bytes and the standard's byte formats
STD_SETS = {
    "kg_param_hqc1_std": (17669, 66, 75, 46, 16, 15, 3),
    "kg_param_hqc3_std": (35851, 100, 114, 56, 24, 16, 5),
    "kg_param_hqc5_std": (57637, 131, 149, 90, 32, 29, 5),
}
STD_DOMAINS = (0, 1, 2, 3, 1)
STD_SHA3 = 0x0F
STD_RATE72 = 0x05


def std_block(n, omega, omega_r, n1, k, delta, rm_dup):
    words = block(n, omega, omega_r, n1, k, delta, rm_dup, STD_DOMAINS)
    words[2] |= k << 40 | 1 << 48 | 1 << 49 | 1 << 50 | 1 << 51
    words[3] |= STD_SHA3 << 40 | STD_RATE72 << 48
    s_bytes = (n + 7) // 8
    words[13] = 0 | 32 << 16 | (32 + s_bytes) << 32 | 32 << 48 | 16 << 56
    words[14] = 0 | 32 << 16 | (32 + k) << 32 | (64 + k) << 48
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", type=pathlib.Path)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    for name, fields in SETS.items():
        text = "".join(f"{w:016x}\n" for w in block(*fields))
        (args.outdir / f"{name}.hex").write_text(text)
    for name, fields in STD_SETS.items():
        text = "".join(f"{w:016x}\n" for w in std_block(*fields))
        (args.outdir / f"{name}.hex").write_text(text)


if __name__ == "__main__":
    main()
