#!/usr/bin/env python3
import argparse
import importlib
import importlib.metadata
import pathlib
import random
import sys

import hqc_ref as ref
import test_model as tm

# the register header's generator, the product of (x - alpha^i) over its roots
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "sw/tools"))
from gen_std_params import generator  # noqa: E402

PACKAGE = "pqcrypto"
PACKAGE_VERSION = "1.0.0"

# module of each level and the standard's sizes of ek, dk, the ciphertext and K
LEVELS = {1: ("hqc_128", (2241, 2321, 4433, 32)), 3: ("hqc_192", (4514, 4602, 8978, 32)),
          5: ("hqc_256", (7237, 7333, 14421, 32))}
SIZE_NAMES = ("PUBLIC_KEY_SIZE", "SECRET_KEY_SIZE", "CIPHERTEXT_SIZE", "SHARED_SECRET_SIZE")

# the conformant blocks as the specification tabulates them
TABLE = {
    1: {"n_mu": 949, "threshold": 16767881, "sigma_bytes": 16, "ek": (0, 32, 2241),
        "dk": (0, 32, 48, 80), "ct": (0, 2209, 4417, 4433)},
    3: {"n_mu": 467, "threshold": 16742417, "sigma_bytes": 24, "ek": (0, 32, 4514),
        "dk": (0, 32, 56, 88), "ct": (0, 4482, 8962, 8978)},
    5: {"n_mu": 291, "threshold": 16772367, "sigma_bytes": 32, "ek": (0, 32, 7237),
        "dk": (0, 32, 64, 96), "ct": (0, 7205, 14405, 14421)},
}
W12 = 0x0000_4688_0088_0008

KEY_PAIRS = 6
TAMPERED_PAIRS = 3
TAMPERS = ("u", "v", "salt", "u bit at n", "u bits above n")

AGAINST_PACKAGE = "byte for byte against the package"
# the package cannot be given m and the salt, so the expected K is the engine's own
AGAINST_OWN = "against the {}'s own K"


def load_package():
    """The package's HQC modules. A missing package or another version fails the run."""
    try:
        version = importlib.metadata.version(PACKAGE)
    except importlib.metadata.PackageNotFoundError:
        sys.exit(f"FAIL {PACKAGE} {PACKAGE_VERSION} is not installed, run the venv step")
    if version != PACKAGE_VERSION:
        sys.exit(f"FAIL {PACKAGE} is version {version}, the checks need {PACKAGE_VERSION}")
    return {level: importlib.import_module(f"{PACKAGE}.kem.{name}")
            for level, (name, _) in LEVELS.items()}


class Comparisons(tm.Checks):
    def equal(self, section, got, expected, what):
        self.counts[section] = self.counts.get(section, 0) + 1
        if got != expected:
            self.failures += 1
            if self.failures <= 20:
                print(f"FAIL {section}: {what}: got {tm.short(got)}, expected {tm.short(expected)}")


def check_sizes(checks, package):
    for level, (name, sizes) in LEVELS.items():
        for attribute, expected in zip(SIZE_NAMES, sizes):
            got = getattr(package[level], attribute, None)
            checks.counts["sizes"] = checks.counts.get("sizes", 0) + 1
            if got != expected:
                checks.failures += 1
                print(f"FAIL sizes: {PACKAGE}.kem.{name}.{attribute} is {got}, HQC-{level} of the "
                      f"standard has {expected}, so the package is not the implementation that "
                      f"the conformance checks compare with")


def field(word, lsb, width):
    return word >> lsb & ((1 << width) - 1)


def check_blocks(checks, model, blocks):
    """Each block as the table gives it, g from the roots, and through the PARAM check."""
    for level, (params, _) in blocks.items():
        block = params.block()
        row = TABLE[level]
        n, omega, omega_r, n1, k, delta, rm_dup = ref.STANDARD_SETS[level]
        got = {"n, omega, omega_r, l": (field(block[0], 0, 16), field(block[0], 16, 8),
                                        field(block[0], 24, 8), field(block[0], 32, 16)),
               "n_mu, threshold": (field(block[1], 0, 24), field(block[1], 32, 24)),
               "n1, k, delta, rm_dup, field_poly, sigma_bytes": tuple(
                   field(block[2], 8 * i, 8) for i in range(5)) + (field(block[2], 40, 6),),
               "ks_std, fw_be, fw_chunk, fwr_pad": tuple(field(block[2], b, 1)
                                                         for b in range(48, 52)),
               "domain bytes": tuple(field(block[3], 8 * i, 8) for i in range(5)),
               "hash_sha3, hash_rate72": (field(block[3], 40, 5), field(block[3], 48, 5)),
               "w12": block[12],
               "ek layout": (field(block[13], 0, 16), field(block[13], 16, 16),
                             field(block[13], 32, 16)),
               "seed_bytes, salt_bytes": (field(block[13], 48, 6), field(block[13], 56, 5)),
               "dk layout": tuple(field(block[14], 16 * i, 16) for i in range(4)),
               "ct layout": tuple(field(block[15], 16 * i, 16) for i in range(4)),
               "g": b"".join(w.to_bytes(8, "little") for w in block[4:12])}
        expected = {"n, omega, omega_r, l": (n, omega, omega_r, n1 * 128 * rm_dup),
                    "n_mu, threshold": (row["n_mu"], row["threshold"]),
                    "n1, k, delta, rm_dup, field_poly, sigma_bytes": (n1, k, delta, rm_dup, 0x1D,
                                                                      row["sigma_bytes"]),
                    "ks_std, fw_be, fw_chunk, fwr_pad": (1, 1, 1, 1),
                    "domain bytes": (0, 1, 2, 3, 1),
                    "hash_sha3, hash_rate72": (0x0F, 0x05),
                    "w12": W12,
                    "ek layout": row["ek"],
                    "seed_bytes, salt_bytes": (32, 16),
                    "dk layout": row["dk"],
                    "ct layout": row["ct"],
                    "g": bytes(generator(delta)[:2 * delta]).ljust(64, b"\0")}
        for name in expected:
            checks.equal("blocks", got[name], expected[name], f"HQC-{level} {name}")
        checks.equal("blocks", ref.params_from_block(block).block(), block,
                     f"HQC-{level} block decodes to itself")
        status = model.lib.dpk_model_check_param(tm.words(block), tm.words(tm.descriptor(2, 0x10)))
        checks.equal("blocks", status, 0, f"HQC-{level} passes the model's PARAM check")


# memory of a model job

def memory_after(image, writes):
    memory = dict(image)
    for write in writes:
        mask = sum(0xFF << (8 * b) for b in range(8) if write.strb >> b & 1)
        memory[write.addr] = memory.get(write.addr, 0) & ~mask | write.data & mask
    return memory


def read_buffer(memory, base, size):
    words = [memory[base + 8 * i] for i in range((size + 7) // 8)]
    return ref.words_to_bytes(words)[:size]


def buffer_image(base, data, rng):
    padded = bytes(data) + tm.rng_bytes(rng, -len(data) % 8)
    return {base + i: int.from_bytes(padded[i:i + 8], "little") for i in range(0, len(padded), 8)}


def split(value, rng):
    share0 = tm.rng_bytes(rng, len(value))
    return share0, ref.xor(share0, value)


class ModelKem:
    """Known-answer jobs of the C model on the conformant block of one level."""

    name = "model"

    def __init__(self, model, params, rng):
        self.model = model
        self.params = params
        self.block = params.block()
        self.rng = rng
        self.ek_bytes = params.layout.sizes["ek"]

    def run(self, desc, image):
        result, output, writes = self.model.job(desc, self.block, tm.entropy_words(self.rng, 48),
                                                image=image, ka=1)
        status = output.cpl[0] >> 32 & 0xFF
        if result != 0 or status != tm.ST_OK:
            raise RuntimeError(f"model job gave result {result} status {status}")
        return output, writes

    def keygen(self, seed_kem):
        """ek and ek || XOR of the dk share buffers after a known-answer key generation with
        seed_KEM in two random shares."""
        lay = self.params.layout
        desc = tm.descriptor(1, flags=tm.SUPPLIED)
        image = {}
        for share, value in enumerate(split(seed_kem, self.rng)):
            data = bytearray(tm.rng_bytes(self.rng, lay.sizes["dk"]))
            data[lay.offsets["seed_kem"]:lay.offsets["seed_kem"] + 32] = value
            image.update(buffer_image(desc[3 + share], data, self.rng))
        _, writes = self.run(desc, image)
        memory = memory_after(image, writes)
        ek = read_buffer(memory, desc[2], self.ek_bytes)
        shares = [read_buffer(memory, desc[3 + share], lay.sizes["dk"]) for share in range(2)]
        return ek, ek + ref.xor(*shares)

    def key(self, output, writes, desc):
        memory = memory_after({}, writes)
        buffers = ref.xor(read_buffer(memory, desc[6], 32), read_buffer(memory, desc[7], 32))
        port = ref.words_to_bytes([output.key[0][i] ^ output.key[1][i] for i in range(4)])
        if output.key_beats != 2 or port != buffers:
            raise RuntimeError("the K buffers and the key port differ")
        return port

    def encaps(self, ek, message, salt):
        desc = tm.descriptor(2, flags=tm.SUPPLIED | 0x18)
        image = buffer_image(desc[2], ek, self.rng)
        for share, value in enumerate(split(message, self.rng)):
            image.update(buffer_image(desc[3 + share], value, self.rng))
        image.update(buffer_image(desc[8], salt, self.rng))
        output, writes = self.run(desc, image)
        ct = read_buffer(memory_after({}, writes), desc[5], self.params.layout.sizes["ct"])
        return ct, self.key(output, writes, desc)

    def decaps(self, dk, ct):
        """K from a decapsulation with ek from the front of dk and the rest of dk in two random
        shares."""
        desc = tm.descriptor(3, flags=0x18)
        image = buffer_image(desc[2], dk[:self.ek_bytes], self.rng)
        image.update(buffer_image(desc[5], ct, self.rng))
        for share, value in enumerate(split(dk[self.ek_bytes:], self.rng)):
            image.update(buffer_image(desc[3 + share], value, self.rng))
        output, writes = self.run(desc, image)
        return self.key(output, writes, desc)


class ReferenceKem:
    """The same operations through the Python reference."""

    name = "reference"

    def __init__(self, params, codes, rng):
        self.params = params
        self.codes = codes
        self.rng = rng

    def fields(self, buffer, data):
        lay = self.params.layout
        names = {"ek": ("seed_ek", "s"), "dk": ("seed_dk", "sigma", "seed_kem"),
                 "ct": ("u", "v", "salt")}[buffer]
        return {name: data[lay.offsets[name]:lay.offsets[name] + lay.length(name)]
                for name in names}

    def joined(self, fields):
        placed = self.params.layout.place(fields)
        return bytes(placed[i] for i in range(len(placed)))

    def keygen(self, seed_kem):
        ek, dk, _ = ref.keygen(self.params, None, {"seed_kem": split(seed_kem, self.rng)})
        ek = self.joined(ek)
        return ek, ek + self.joined(dk)

    def encaps(self, ek, message, salt):
        ct, key = ref.encaps(self.params, self.codes, self.fields("ek", ek), None,
                             {"m": split(message, self.rng), "salt": salt})
        return self.joined(ct), key

    def decaps(self, dk, ct):
        ek_bytes = self.params.layout.sizes["ek"]
        key, _ = ref.decaps(self.params, self.codes, self.fields("ek", dk[:ek_bytes]),
                            self.fields("dk", dk[ek_bytes:]), self.fields("ct", ct))
        return key


def tampered(params, ct, how):
    lay = params.layout
    bad = bytearray(ct)
    last_u = lay.offsets["u"] + lay.s_bytes - 1
    if how == "u":
        bad[lay.offsets["u"] + 3] ^= 0x04
    elif how == "v":
        bad[lay.offsets["v"] + lay.v_bytes // 2] ^= 0x80
    elif how == "salt":
        bad[lay.offsets["salt"] + 15] ^= 0x01
    elif how == "u bit at n":
        bad[last_u] ^= 1 << (params.n % 8)
    else:
        bad[last_u] |= 0xFF & ~((1 << (params.n % 8)) - 1)
    return bytes(bad)


def check_level(checks, kem, package, level, rng):
    """One engine, its own model or the reference, against the package at one level."""
    tag = f"{kem.name} HQC-{level}"
    own = f"{kem.name} keygen, {AGAINST_PACKAGE}"
    opens = f"{kem.name} decaps of package ciphertexts, {AGAINST_PACKAGE}"
    served = f"package KEM on {kem.name} keys, package decaps {AGAINST_PACKAGE}"
    sent = f"{kem.name} encaps, package decaps {AGAINST_OWN.format(kem.name)}"
    for pair in range(KEY_PAIRS):
        what = f"{tag} pair {pair}"
        ek, dk = package.keygen()
        got_ek, got_dk = kem.keygen(dk[-32:])
        checks.equal(own, got_ek, ek, f"{what} ek")
        checks.equal(own, got_dk, dk, f"{what} ek || dk shares")

        ct, key = package.encaps(ek)
        checks.equal(opens, kem.decaps(dk, ct), key, f"{what} K")
        for how in TAMPERS if pair < TAMPERED_PAIRS else ():
            bad = tampered(kem.params, ct, how)
            rejected = package.decaps(dk, bad)
            checks.equal(opens, rejected != key, True, f"{what} package rejects a changed {how}")
            checks.equal(opens, kem.decaps(dk, bad), rejected, f"{what} K_bar of a changed {how}")

        own_ek, own_dk = kem.keygen(tm.rng_bytes(rng, 32))
        ct, key = package.encaps(own_ek)
        checks.equal(served, package.decaps(own_dk, ct), key, f"{what} K")

        message, salt = tm.rng_bytes(rng, kem.params.k), tm.rng_bytes(rng, 16)
        ct, key = kem.encaps(own_ek, message, salt)
        checks.equal(sent, len(ct), LEVELS[level][1][2], f"{what} ciphertext size")
        checks.equal(sent, ct[-16:], salt, f"{what} salt at the end of the ciphertext")
        checks.equal(sent, package.decaps(own_dk, ct), key, f"{what} K")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", help="C model library, needed unless --sizes-only")
    parser.add_argument("--sizes-only", action="store_true",
                        help="check only that the package implements the standard's sizes")
    args = parser.parse_args()

    package = load_package()
    checks = Comparisons()
    check_sizes(checks, package)
    sections = ["sizes"]
    if not args.sizes_only:
        if not args.lib:
            parser.error("--lib is needed")
        model = tm.Model(args.lib)
        blocks = {level: ref.standard_params(level) for level in LEVELS}
        check_blocks(checks, model, blocks)
        sections.append("blocks")
        rng = random.Random(97)
        for level, (params, codes) in blocks.items():
            for kem in (ModelKem(model, params, rng), ReferenceKem(params, codes, rng)):
                check_level(checks, kem, package[level], level, rng)
        for kem in ("model", "reference"):
            sections += [f"{kem} keygen, {AGAINST_PACKAGE}",
                         f"{kem} decaps of package ciphertexts, {AGAINST_PACKAGE}",
                         f"package KEM on {kem} keys, package decaps {AGAINST_PACKAGE}",
                         f"{kem} encaps, package decaps {AGAINST_OWN.format(kem)}"]
    if not checks.summary(sections):
        print(f"conformance failed with {checks.failures} mismatches")
        return 1
    print("PASS conformance with the HQC standard" if not args.sizes_only
          else "PASS package sizes of the HQC standard")
    return 0


if __name__ == "__main__":
    sys.exit(main())
