#!/usr/bin/env python3

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import hqc_ref  # noqa: E402
from interop_cases import Block  # noqa: E402

CODES = {"h": hqc_ref.H_FIELDS, "g": hqc_ref.G_FIELDS, "j": hqc_ref.J_FIELDS}


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def order(word, names):
    codes = [field(word, 3 * p, 3) for p in range(len(names))]
    if sorted(codes) != list(range(len(names))):
        raise ValueError(f"order word 0x{word:04x} is not a permutation")
    return tuple(names[c] for c in codes), bool(word >> 15 & 1)


def params(block):
    """Parameter set and layout of a parameter block, with codes built by reedsolo."""
    for name, lsb in (("h", 0), ("g", 16), ("j", 32)):
        order(field(block[12], lsb, 16), CODES[name])
    p = hqc_ref.params_from_block(block)
    codes, reference = hqc_ref.reedsolo_codes(p.n1, p.k, p.delta, p.rm_dup, p.field_poly)
    if list(p.generator[:2 * p.delta]) != reference[:2 * p.delta]:
        raise ValueError("generator polynomial differs from the reedsolo code")
    if p.block() != block:
        raise ValueError("parameter block does not encode back to itself")
    if field(block[1], 0, 24) != p.n_mu or field(block[1], 32, 24) != p.threshold:
        raise ValueError("Barrett constant or threshold")
    return p, codes


def to_bytes(words):
    return b"".join(w.to_bytes(8, "little") for w in words)


def fields(layout, buffer, names):
    return {name: buffer[layout.offsets[name]:layout.offsets[name] + layout.length(name)]
            for name in names}


def read(path):
    jobs = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if words[0] == "job" and words[1] in ("encaps", "decaps"):
                jobs.append({"kind": words[1], "set": words[2], "label": words[3],
                             "name": " ".join(words[1:]), "param": [], "entropy": [], "ek": [],
                             "dk": [], "ct": [], "key": []})
            elif words[0] == "job":
                jobs.append({"kind": "keygen", "set": words[1], "label": "", "name": " ".join(words),
                             "param": [], "entropy": [], "ek": [], "dk": [], "ct": [], "key": []})
            elif words[0] == "dk" and len(words) == 3:
                jobs[-1]["dk"].append(int(words[1], 16) ^ int(words[2], 16))
            else:
                jobs[-1][words[0]].append(int(words[1], 16))
    return jobs


def received_message(p, codes, dk, ct):
    return hqc_ref.decode_message(p, codes, dk["seed_dk"], ct)


def package_errors(block, ek, dk, ct, key):
    """pqcrypto's decapsulation of the ciphertext under ek and the recombined dk."""
    recovered = block.package.decaps(block.full_dk(ek, dk), bytes(ct[:block.sizes["ct"]]))
    if recovered != key:
        return [f"the package decapsulates {recovered.hex()}"]
    return []


def twin_errors(p, codes, dk, twin, tampered):
    """The twin keeps the salt of the tampered ciphertext before it and, where this decoder
    finds m' for that one, decodes to the same m'."""
    if tampered is None:
        return ["no tampered ciphertext before the twin"]
    errors = []
    if twin["salt"] != tampered["salt"]:
        errors.append("the twin has another salt")
    message = received_message(p, codes, dk, tampered)
    if message is not None and received_message(p, codes, dk, twin) != message:
        errors.append("the twin decodes to another m'")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--jobs", type=int, required=True, help="jobs the dump must hold")
    args = parser.parse_args()

    jobs = read(args.dump)
    failed = 0
    # the encapsulation of each set and context, for the decapsulations that follow it
    encapsulated = {}
    rejection_keys = {}
    tampered = None
    # key pairs by set and context, for the package's decapsulation at the standard's blocks
    key_pairs = {}
    for job in jobs:
        errors = []
        p, codes = params(job["param"])
        lay = p.layout
        chain = (job["set"], job["name"].split()[-2])
        standard = Block(job["param"], job["set"]) if job["set"].endswith("_std") else None
        if job["kind"] == "keygen":
            ek, dk, _ = hqc_ref.keygen(p, job["entropy"])
            ek_bytes = to_bytes(job["ek"])
            dk_bytes = to_bytes(job["dk"])
            errors += [f"ek {name} differs" for name, value in ek.items()
                       if ek_bytes[lay.offsets[name]:lay.offsets[name] + len(value)] != value]
            errors += [f"dk {name} differs" for name, value in dk.items()
                       if dk_bytes[lay.offsets[name]:lay.offsets[name] + len(value)] != value]
            key_pairs[chain] = (ek_bytes, dk_bytes)
            if errors:
                failed += 1
                print(f"job {job['name']}: {'; '.join(errors)}")
            continue
        ek = fields(lay, to_bytes(job["ek"]), ("seed_ek", "s"))
        ct_bytes = to_bytes(job["ct"])
        ct = fields(lay, ct_bytes, ("u", "v", "salt"))
        key = to_bytes(job["key"])
        if standard and job["kind"] == "decaps":
            errors += package_errors(standard, to_bytes(job["ek"]), to_bytes(job["dk"]), ct_bytes,
                                     key)
        elif standard and chain not in key_pairs:
            errors.append("no key generation before it for the package's decapsulation")
        elif standard:
            errors += package_errors(standard, *key_pairs[chain], ct_bytes, key)
        if job["kind"] == "encaps":
            expected, k = hqc_ref.encaps(p, codes, ek, job["entropy"])
            errors += [f"{name} differs" for name in ("u", "v", "salt") if ct[name] != expected[name]]
            if key != k:
                errors.append(f"K is {key.hex()}, expected {k.hex()}")
            draws = job["entropy"][hqc_ref.RESEED_WORDS:]
            m0, m1, _ = hqc_ref.draw(draws, 0, p.k)
            encapsulated[chain] = (k, hqc_ref.xor(m0, m1), ct_bytes)
        else:
            dk = fields(lay, to_bytes(job["dk"]), ("seed_dk", "sigma"))
            k, match = hqc_ref.decaps(p, codes, ek, dk, ct)
            if key != k:
                errors.append(f"K is {key.hex()}, expected {k.hex()}")
            # the valid twin of a tampered ciphertext follows it in the dump
            twin = job["label"].startswith("twin_")
            valid = job["label"].startswith("valid") or twin
            if match != valid:
                errors.append(f"re-encryption {'matched' if match else 'did not match'}")
            if chain not in encapsulated:
                errors.append("no encapsulation before it")
            else:
                encaps_key, message, encaps_ct = encapsulated[chain]
                if twin:
                    errors += twin_errors(p, codes, dk, ct, tampered)
                elif valid and key != encaps_key:
                    errors.append("K differs from the encapsulation's")
                if not valid and key == encaps_key:
                    errors.append("a tampered ciphertext returned K")
                if job["label"] == "tamper_v_beyond_radius":
                    # the decoder must really fail on this one
                    if received_message(p, codes, dk, ct) == message:
                        errors.append("the error pattern is inside the decoding radius")
                if not valid:
                    diff = np.unpackbits(np.frombuffer(bytes(a ^ b for a, b in zip(
                        ct_bytes[:lay.sizes["ct"]], encaps_ct[:lay.sizes["ct"]])), dtype=np.uint8))
                    if not diff.any():
                        errors.append("ciphertext equals the valid one")
                    seen = rejection_keys.setdefault(chain, {})
                    if key in seen:
                        errors.append(f"same rejection key as {seen[key]}")
                    seen[key] = job["label"]
            tampered = ct
        if errors:
            failed += 1
            print(f"job {job['name']}: {'; '.join(errors)}")
    print(f"{len(jobs) - failed} passed, {failed} failed, {args.jobs} expected")
    return 1 if failed or len(jobs) != args.jobs else 0


if __name__ == "__main__":
    sys.exit(main())
