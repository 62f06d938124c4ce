#!/usr/bin/env python3

import argparse
import pathlib

import galois

FIELD_POLY = 0x11D
DOMAINS = {"g": 0x03, "h": 0x04, "i": 0x02, "j": 0x05, "xof": 0x01}


def generator(delta):
    field = galois.GF(2**8, irreducible_poly=FIELD_POLY)
    alpha = field(2)
    g = galois.Poly([1], field=field)
    for i in range(1, 2 * delta + 1):
        g *= galois.Poly([1, alpha**i], field=field)
    # cross-check against the library's narrow-sense code of full length
    code = galois.ReedSolomon(255, 255 - 2 * delta, field=field, alpha=alpha)
    assert code.generator_poly == g
    coeffs = [int(c) for c in g.coeffs[::-1]]
    assert len(coeffs) == 2 * delta + 1 and coeffs[-1] == 1
    return coeffs[:-1]


def default_layout(n, l):
    """Words w12 to w15: fields back to back, 32-byte seeds, a 16-byte salt, domain bytes last."""
    s_bytes, v_bytes = (n + 7) // 8, l // 8
    w12 = 0x0000_4688_0088_0008
    w13 = 0 | 32 << 16 | (32 + s_bytes) << 32 | 32 << 48 | 16 << 56
    w14 = 0 | 32 << 16 | 64 << 32 | 96 << 48
    w15 = 0 | s_bytes << 16 | (s_bytes + v_bytes) << 32 | (s_bytes + v_bytes + 16) << 48
    return [w12, w13, w14, w15]


def block(n, omega, omega_r, n1, k, delta, rm_dup):
    l = n1 * 128 * rm_dup
    n_mu = (1 << 24) // n
    threshold = n_mu * n
    assert n_mu * n <= 1 << 24 < (n_mu + 1) * n
    assert l <= n and n1 - k == 2 * delta
    words = [0] * 16
    words[0] = n | omega << 16 | omega_r << 24 | l << 32
    words[1] = n_mu | threshold << 32
    words[2] = n1 | k << 8 | delta << 16 | rm_dup << 24 | (FIELD_POLY & 0xFF) << 32
    words[3] = (DOMAINS["g"] | DOMAINS["h"] << 8 | DOMAINS["i"] << 16 | DOMAINS["j"] << 24
                | DOMAINS["xof"] << 32)
    poly = bytes(generator(delta)).ljust(64, b"\0")
    for i in range(8):
        words[4 + i] = int.from_bytes(poly[8 * i:8 * i + 8], "little")
    words[12:16] = default_layout(n, l)
    return words


def main():
    """The .hex files of dv/tests/cases named here are generated, by make top-cases."""
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir", type=pathlib.Path)
    args = parser.parse_args()
    sets = {
        "top_param_hqc1.hex": block(17669, 66, 75, 46, 16, 15, 3),
        "top_param_small.hex": block(960, 10, 10, 3, 1, 1, 1),
        "top_param_k8.hex": block(1283, 10, 10, 10, 8, 1, 1),
        "top_param_n1200.hex": block(1200, 10, 10, 3, 1, 1, 1),
        # y and x of one sample each, the smallest weight the PARAM check admits
        "top_param_weight_one.hex": block(1200, 1, 3, 3, 1, 1, 3),
    }
    args.outdir.mkdir(parents=True, exist_ok=True)
    for name, words in sets.items():
        text = "".join(f"{w:016x}\n" for w in words)
        (args.outdir / name).write_text(text)


if __name__ == "__main__":
    main()
