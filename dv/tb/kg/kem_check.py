#!/usr/bin/env python3

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import hqc_ref  # noqa: E402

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
    w0, w1, w2, w3 = block[:4]
    n, omega, omega_r, l = field(w0, 0, 16), field(w0, 16, 8), field(w0, 24, 8), field(w0, 32, 16)
    n1, k, delta, rm_dup, poly = (field(w2, 8 * i, 8) for i in range(5))
    domains = tuple(field(w3, 8 * i, 8) for i in range(5))
    generator = b"".join(w.to_bytes(8, "little") for w in block[4:12])[:2 * delta]
    w12, w13, w14, w15 = block[12:16]
    orders, first = {}, {}
    for name, lsb in (("h", 0), ("g", 16), ("j", 32)):
        orders[name], first[name] = order(field(w12, lsb, 16), CODES[name])
    first["i"], first["xof"] = bool(field(w12, 48, 1)), bool(field(w12, 49, 1))
    offsets = {"seed_ek": field(w13, 0, 16), "s": field(w13, 16, 16),
               "seed_dk": field(w14, 0, 16), "sigma": field(w14, 16, 16),
               "seed_kem": field(w14, 32, 16), "u": field(w15, 0, 16), "v": field(w15, 16, 16),
               "salt": field(w15, 32, 16)}
    sizes = {"ek": field(w13, 32, 16), "dk": field(w14, 48, 16), "ct": field(w15, 48, 16)}
    layout = hqc_ref.Layout(n, l, field(w13, 48, 6), field(w13, 56, 5), offsets, sizes, orders,
                            first)
    codes, reference = hqc_ref.reedsolo_codes(n1, k, delta, rm_dup, poly)
    if list(generator) != reference[:2 * delta]:
        raise ValueError("generator polynomial differs from the reedsolo code")
    p = hqc_ref.Params(n, omega, omega_r, n1, k, delta, rm_dup, poly, generator, domains, layout)
    if p.block() != block:
        raise ValueError("parameter block does not encode back to itself")
    if field(w1, 0, 24) != p.n_mu or field(w1, 32, 24) != p.threshold:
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
    y, _ = hqc_ref.fixed_weight_rejection(dk["seed_dk"], p.dom_xof, p.n, p.threshold, p.omega,
                                          with_x=False, first=p.layout.first["xof"])
    u = hqc_ref.unpack(ct["u"], p.n)
    return codes.decode(hqc_ref.unpack(ct["v"], p.l) ^ hqc_ref.mul_sparse(u, y, p.n)[:p.l])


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
    for job in jobs:
        errors = []
        p, codes = params(job["param"])
        lay = p.layout
        if job["kind"] == "keygen":
            ek, dk, _ = hqc_ref.keygen(p, job["entropy"])
            ek_bytes = to_bytes(job["ek"])
            dk_bytes = to_bytes(job["dk"])
            errors += [f"ek {name} differs" for name, value in ek.items()
                       if ek_bytes[lay.offsets[name]:lay.offsets[name] + len(value)] != value]
            errors += [f"dk {name} differs" for name, value in dk.items()
                       if dk_bytes[lay.offsets[name]:lay.offsets[name] + len(value)] != value]
            if errors:
                failed += 1
                print(f"job {job['name']}: {'; '.join(errors)}")
            continue
        ek = fields(lay, to_bytes(job["ek"]), ("seed_ek", "s"))
        ct_bytes = to_bytes(job["ct"])
        ct = fields(lay, ct_bytes, ("u", "v", "salt"))
        key = to_bytes(job["key"])
        chain = (job["set"], job["name"].split()[-2])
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
                    y, _ = hqc_ref.fixed_weight_rejection(
                        dk["seed_dk"], p.dom_xof, p.n, p.threshold, p.omega, with_x=False,
                        first=lay.first["xof"])
                    u = hqc_ref.unpack(ct["u"], p.n)
                    received = hqc_ref.unpack(ct["v"], p.l) ^ hqc_ref.mul_sparse(u, y, p.n)[:p.l]
                    if codes.decode(received) == message:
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
