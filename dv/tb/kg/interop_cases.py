#!/usr/bin/env python3

import argparse
import pathlib
import random
import sys

from pqcrypto.kem import hqc_128, hqc_192, hqc_256

# the package's modules by ring length
PACKAGES = {17669: hqc_128, 35851: hqc_192, 57637: hqc_256}

CLASSES = ("valid", "tamper_u", "tamper_v", "tamper_salt", "tamper_u_padding")


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def words(tag, data):
    data = bytes(data) + bytes(-len(data) % 8)
    return [f"{tag} {int.from_bytes(data[i:i + 8], 'little'):016x}" for i in range(0, len(data), 8)]


class Block:
    """Sizes and field offsets of a conformant parameter block, and the package of its level."""

    def __init__(self, words, name):
        self.words = list(words)
        if len(self.words) != 16:
            raise SystemExit(f"{name}: {len(self.words)} words, 16 expected")
        w0, w2, w13, w14, w15 = (self.words[i] for i in (0, 2, 13, 14, 15))
        self.name = name
        self.n, self.l = field(w0, 0, 16), field(w0, 32, 16)
        self.k = field(w2, 8, 8)
        self.seed_bytes, self.salt_bytes = field(w13, 48, 6), field(w13, 56, 5)
        self.sigma_bytes = field(w2, 40, 6) or self.seed_bytes
        self.s_bytes, self.v_bytes = (self.n + 7) // 8, self.l // 8
        self.sizes = {"ek": field(w13, 32, 16), "dk": field(w14, 48, 16), "ct": field(w15, 48, 16)}
        self.offsets = {"seed_ek": field(w13, 0, 16), "s": field(w13, 16, 16),
                        "seed_dk": field(w14, 0, 16), "sigma": field(w14, 16, 16),
                        "seed_kem": field(w14, 32, 16), "u": field(w15, 0, 16),
                        "v": field(w15, 16, 16), "salt": field(w15, 32, 16)}
        if self.n not in PACKAGES:
            raise SystemExit(f"{name}: n = {self.n} is no level of the package")
        self.package = PACKAGES[self.n]
        self.check_formats()

    @classmethod
    def read(cls, path):
        path = pathlib.Path(path)
        return cls([int(text, 16) for text in path.read_text().split()], path.stem)

    def check_formats(self):
        """The package's byte formats must be the block's layout: ek = seed_ek || s, dk = ek ||
        seed_dk || sigma || seed_KEM and c = u || v || salt."""
        seed, sigma, s = self.seed_bytes, self.sigma_bytes, self.s_bytes
        expected = {
            "seed_ek": 0, "s": seed, "seed_dk": 0, "sigma": seed, "seed_kem": seed + sigma,
            "u": 0, "v": s, "salt": s + self.v_bytes}
        errors = [f"{name} at {self.offsets[name]}, the package's at {at}"
                  for name, at in expected.items() if self.offsets[name] != at]
        sizes = {"ek": (self.package.PUBLIC_KEY_SIZE, seed + s),
                 "dk": (self.package.SECRET_KEY_SIZE - self.package.PUBLIC_KEY_SIZE,
                        2 * seed + sigma),
                 "ct": (self.package.CIPHERTEXT_SIZE, s + self.v_bytes + self.salt_bytes)}
        for name, (package_size, fields_size) in sizes.items():
            if self.sizes[name] != package_size or fields_size != package_size:
                errors.append(f"{name} of {self.sizes[name]} bytes ({fields_size} in fields), "
                              f"the package's of {package_size}")
        if self.package.SHARED_SECRET_SIZE != 32:
            errors.append(f"the package's K has {self.package.SHARED_SECRET_SIZE} bytes")
        if errors:
            raise SystemExit(f"{self.name} does not fit the package's formats: {'; '.join(errors)}")

    def full_dk(self, ek, dk):
        """The package's dk from ek and the engine's dk buffer."""
        return bytes(ek[:self.sizes["ek"]]) + bytes(dk[:self.sizes["dk"]])


def flip(data, bit):
    data = bytearray(data)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)


def tamper(block, ct, name, rng):
    u, v, salt = (block.offsets[f] for f in ("u", "v", "salt"))
    if name == "valid":
        return ct
    if name == "tamper_u":
        return flip(ct, 8 * u + rng.randrange(block.n))
    if name == "tamper_v":
        return flip(ct, 8 * v + rng.randrange(block.l))
    if name == "tamper_salt":
        return flip(ct, 8 * salt + rng.randrange(8 * block.salt_bytes))
    if block.n % 8 == 0:
        raise SystemExit(f"u has no bits at or above n = {block.n} in its last byte")
    return flip(ct, 8 * u + block.n + rng.randrange(8 - block.n % 8))


def package_cases(block, args):
    """Key pairs of the package with a valid ciphertext each and its tampered copies."""
    rng = random.Random(args.seed)
    package = block.package
    lines = ["run first", f"set {block.name}", f"modes {args.modes}",
             f"engine_pairs {args.engine_pairs}"]
    for p in range(args.pairs):
        ek, dk = package.keygen()
        if dk[:len(ek)] != ek:
            raise SystemExit(f"package pair {p}: ek is not the first part of dk")
        ct, key = package.encaps(ek)
        if package.decaps(dk, ct) != key:
            raise SystemExit(f"package pair {p}: the package does not decapsulate its own K")
        lines.append(f"pair package{p}")
        lines += words("ek", ek) + words("dk", dk[len(ek):])
        for name in args.classes:
            changed = tamper(block, ct, name, rng)
            expected = key if name == "valid" else package.decaps(dk, changed)
            if name != "valid" and (changed == ct or expected == key):
                raise SystemExit(f"package pair {p}, {name}: the package returned K")
            lines.append(f"cipher {name}")
            lines += words("ct", changed) + words("key", expected)
    return lines


def read_dump(path):
    """Jobs of a result file, each a dict of its header words and its words by tag."""
    jobs = []
    for line in pathlib.Path(path).read_text().splitlines():
        tag, *rest = line.split()
        if tag == "job":
            jobs.append({"header": rest, "kind": rest[0], "set": rest[1]})
        elif not jobs:
            raise SystemExit(f"{path}: '{line}' before the first job")
        else:
            jobs[-1].setdefault(tag, bytearray()).extend(int(rest[0], 16).to_bytes(8, "little"))
    return jobs


def engine_cases(block, args):
    """The package's encapsulation to each of the engine's key pairs."""
    lines = ["run back", f"set {block.name}", f"modes {args.modes}", "engine_pairs 0"]
    pairs = [job for job in read_dump(args.dump)
             if job["kind"] == "keygen" and job["header"][2].startswith("engine")]
    if not pairs:
        raise SystemExit(f"{args.dump}: no key pair of the engine")
    for job in pairs:
        if job["set"] != block.name:
            raise SystemExit(f"{args.dump}: a key pair at {job['set']}, not {block.name}")
        ek = bytes(job["ek"][:block.sizes["ek"]])
        ct, key = block.package.encaps(ek)
        lines.append(f"pair {job['header'][2]}")
        lines += words("ek", ek) + words("dk", job["dk"][:block.sizes["dk"]])
        lines.append("cipher valid")
        lines += words("ct", ct) + words("key", key)
    return lines


def main():
    parser = argparse.ArgumentParser()
    stages = parser.add_subparsers(dest="stage", required=True)
    package = stages.add_parser("package")
    package.add_argument("--pairs", type=int, required=True)
    package.add_argument("--engine-pairs", type=int, required=True)
    package.add_argument("--classes", nargs="+", choices=CLASSES, default=list(CLASSES))
    package.add_argument("--seed", type=int, default=1, help="seed of the tampered bit positions")
    engine = stages.add_parser("engine")
    engine.add_argument("dump", help="result file of the first run")
    for stage in (package, engine):
        stage.add_argument("block", help="conformant parameter block")
        stage.add_argument("--modes", type=int, default=1, help="lane and hiding modes to cycle")
        stage.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    block = Block.read(args.block)
    lines = package_cases(block, args) if args.stage == "package" else engine_cases(block, args)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{args.out}: {sum(line.startswith('pair') for line in lines)} key pairs, "
          f"{sum(line.startswith('cipher') for line in lines)} ciphertexts at {block.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
