#!/usr/bin/env python3

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import hqc_ref  # noqa: E402

KEM_JOBS = ("encaps", "decaps")
FIELDS = ("param", "entropy", "ek", "dk")


def read(path):
    """Key generation jobs of a dump, dk as its two shares recombined. The encapsulations and
    decapsulations of a KEM test's dump are skipped, because kem_check.py recomputes them."""
    jobs = []
    skipping = False
    with open(path) as f:
        for number, line in enumerate(f, 1):
            words = line.split()
            if words and words[0] == "job":
                skipping = len(words) > 1 and words[1] in KEM_JOBS
                if not skipping:
                    jobs.append(dict({name: [] for name in FIELDS}, name=" ".join(words[1:])))
            elif skipping or not words:
                continue
            elif not jobs or words[0] not in FIELDS or len(words) != 2 + (words[0] == "dk"):
                raise ValueError(f"{path} line {number}: unexpected '{line.strip()}'")
            else:
                values = [int(word, 16) for word in words[1:]]
                jobs[-1][words[0]].append(values[0] ^ values[-1] if len(values) == 2 else values[0])
    return jobs


def block_params(block):
    """Params of a dumped block. A block that does not encode back to itself holds a field that
    the reference does not read, so it is refused rather than recomputed without that field."""
    if len(block) != 16:
        raise ValueError(f"{len(block)} parameter words")
    p = hqc_ref.params_from_block(block)
    if p.block() != block:
        raise ValueError("parameter block does not encode back to itself")
    return p


def conformant(p):
    return bool(p.ks_std or p.fw_be or p.fw_chunk or p.fwr_pad or p.hash_sha3 or p.hash_rate72
                or p.layout.sigma_bytes)


def buffer_errors(layout, buffer, words, fields):
    """The fields of one buffer that differ from the bytes at their offsets."""
    data = hqc_ref.words_to_bytes(words)
    if len(data) < layout.sizes[buffer]:
        return [f"{buffer} buffer short in the dump"]
    return [f"{name} differs" for name, value in fields.items()
            if data[layout.offsets[name]:layout.offsets[name] + len(value)] != value]


def job_errors(job):
    p = block_params(job["param"])
    if len(job["entropy"]) < hqc_ref.draws_needed(p, 1):
        return p, ["entropy short in the dump"]
    ek, dk, _ = hqc_ref.keygen(p, job["entropy"])
    return p, (buffer_errors(p.layout, "ek", job["ek"], ek)
               + buffer_errors(p.layout, "dk", job["dk"], dk))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("--conformant", type=int, default=0,
                        help="jobs on conformant blocks that the dump must hold")
    args = parser.parse_args()

    try:
        jobs = read(args.dump)
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1
    failed = 0
    conformant_jobs = 0
    for job in jobs:
        try:
            p, errors = job_errors(job)
            conformant_jobs += conformant(p)
        except (ValueError, IndexError) as error:
            errors = [str(error)]
        if errors:
            failed += 1
            print(f"job {job['name']}: {', '.join(errors)}")
    print(f"{len(jobs) - failed} passed, {failed} failed, {conformant_jobs} on conformant blocks")
    if conformant_jobs < args.conformant:
        print(f"FAIL {args.conformant} jobs on conformant blocks expected")
        return 1
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
