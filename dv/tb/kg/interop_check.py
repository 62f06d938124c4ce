#!/usr/bin/env python3

import argparse
import hashlib
import pathlib
import sys

from interop_cases import Block, read_dump


def read_cases(path):
    """Header values, key pairs by name (ek and the secret part of dk) and ciphertexts by pair and
    class."""
    header, pairs, ciphers = {}, {}, {}
    name = cipher = None
    for line in pathlib.Path(path).read_text().splitlines():
        tag, value = line.split()
        if tag == "pair":
            name, cipher = value, None
            pairs[name] = {"ek": bytearray(), "dk": bytearray()}
        elif tag == "cipher":
            cipher = ciphers[(name, value)] = {"ct": bytearray(), "key": bytearray()}
        elif tag in ("ek", "dk"):
            pairs[name][tag].extend(int(value, 16).to_bytes(8, "little"))
        elif tag in ("ct", "key"):
            cipher[tag].extend(int(value, 16).to_bytes(8, "little"))
        else:
            header[tag] = value
    return header, pairs, ciphers


def key_schedule_errors(block, ek, dk):
    """The standard's key schedule from seed_KEM: seed_PKE and sigma from XOF(seed_KEM), then
    (seed_dk, seed_ek) = I(seed_PKE)."""
    seed, sigma_bytes = block.seed_bytes, block.sigma_bytes

    def part(buffer, name, length):
        return bytes(buffer[block.offsets[name]:block.offsets[name] + length])

    stream = hashlib.shake_256(part(dk, "seed_kem", seed) + b"\x01").digest(seed + sigma_bytes)
    seeds = hashlib.sha3_512(stream[:seed] + b"\x02").digest()
    expected = {"seed_dk": (dk, seeds[:seed]), "sigma": (dk, stream[seed:]),
                "seed_ek": (ek, seeds[seed:])}
    return [f"{name} is not the key schedule's" for name, (buffer, value) in expected.items()
            if part(buffer, name, len(value)) != value]


def encaps_key(block, ek, message, salt):
    """K = G(H(ek) || m || salt), G being SHA3-512 with domain byte 0 and H SHA3-256 with 1."""
    digest_ek = hashlib.sha3_256(bytes(ek) + b"\x01").digest()
    return hashlib.sha3_512(digest_ek + bytes(message) + bytes(salt) + b"\x00").digest()[:32]


def check_job(block, pairs, ciphers, job):
    kind, name = job["kind"], job["header"][2]
    ek_len, dk_len, ct_len = (block.sizes[b] for b in ("ek", "dk", "ct"))
    errors = []
    if kind == "keygen":
        ek, dk = bytes(job["ek"][:ek_len]), bytes(job["dk"][:dk_len])
        errors += key_schedule_errors(block, ek, dk)
        if name.startswith("ka_"):
            pair = pairs[name[3:]]
            if ek != pair["ek"][:ek_len]:
                errors.append("ek differs from the package's")
            if block.full_dk(ek, dk) != block.full_dk(pair["ek"], pair["dk"]):
                errors.append("ek || dk differs from the package's dk")
        elif not name.startswith("engine"):
            errors.append("unknown key generation")
        return errors

    if kind == "encaps":
        pair = pairs[name[3:] if name.startswith("ka_") else name]
        ct, key = bytes(job["ct"][:ct_len]), bytes(job["key"][:32])
        recovered = block.package.decaps(block.full_dk(pair["ek"], pair["dk"]), ct)
        if recovered != key:
            errors.append(f"the package decapsulates {recovered.hex()}, the engine's K is "
                          f"{key.hex()}")
        if name.startswith("ka_"):
            message, salt = job["m"][:block.k], job["salt"][:block.salt_bytes]
            at = block.offsets["salt"]
            if ct[at:at + block.salt_bytes] != salt:
                errors.append("the ciphertext's salt is not the supplied one")
            if encaps_key(block, pair["ek"][:ek_len], message, salt) != key:
                errors.append("K is not G(H(ek) || m || salt) of the supplied m and salt")
        return errors

    if kind == "decaps":
        pair, cipher = pairs[name], ciphers[(name, job["header"][3])]
        key, expected = bytes(job["key"][:32]), bytes(cipher["key"][:32])
        if key != expected:
            errors.append(f"K is {key.hex()}, the package's {expected.hex()}")
        recovered = block.package.decaps(block.full_dk(pair["ek"], pair["dk"]),
                                         bytes(cipher["ct"][:ct_len]))
        if recovered != expected:
            errors.append(f"the package decapsulates {recovered.hex()}, {expected.hex()} expected")
        return errors
    return [f"unknown job kind {kind}"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump", help="result file of a run")
    parser.add_argument("--cases", required=True, help="case file of the run")
    parser.add_argument("--block", required=True, help="conformant parameter block")
    args = parser.parse_args()

    block = Block.read(args.block)
    header, pairs, ciphers = read_cases(args.cases)
    if header.get("set") != block.name:
        raise SystemExit(f"{args.cases} holds cases of {header.get('set')}, not {block.name}")
    expected = len(ciphers)
    if header["run"] == "first":
        expected += 3 * len(pairs) + int(header["engine_pairs"])
    jobs = read_dump(args.dump) if pathlib.Path(args.dump).exists() else []

    failed = 0
    seen = set()
    for job in jobs:
        what = " ".join(job["header"])
        try:
            errors = check_job(block, pairs, ciphers, job)
        except KeyError as missing:
            errors = [f"no case or field {missing}"]
        if job["set"] != block.name:
            errors.append(f"run at {job['set']}")
        identity = tuple(job["header"][:-1])
        if identity in seen:
            errors.append("job repeated")
        seen.add(identity)
        if errors:
            failed += 1
            print(f"job {what}: {'; '.join(errors)}")
    print(f"{len(jobs) - failed} passed, {failed} failed, {expected} expected")
    return 1 if failed or len(jobs) != expected else 0


if __name__ == "__main__":
    sys.exit(main())
