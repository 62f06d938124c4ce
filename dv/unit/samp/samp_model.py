"""Stimulus and expected results for the sampler testbench.

The expected vectors follow the key generation rule: 24-bit little-endian
samples below the threshold, reduced mod n, y is the first omega distinct
accepted samples and x the next omega distinct ones after y's last.
"""

import hashlib
import random
import sys
from pathlib import Path

STREAM_WORDS = 1536
BLOCK_BYTES = 136


def stream_bytes(source, seed):
    count = STREAM_WORDS * 8
    if source in ("shake", "twins"):
        data = bytearray(hashlib.shake_256(b"dupion-samp-" + str(seed).encode()).digest(count))
    else:
        data = bytearray(random.Random(seed).randbytes(count))
    if source == "twins":
        # two equal samples inside the first bank, one more pair across banks
        data[6:9] = data[0:3]
        data[30:33] = data[9:12]
    return bytes(data)


def fixed_weight(data, n, threshold, omega, vectors):
    pos = 0
    result = []
    for _ in range(vectors):
        chosen = []
        while len(chosen) < omega:
            if pos + 3 > len(data):
                raise ValueError("stream too short")
            value = int.from_bytes(data[pos:pos + 3], "little")
            pos += 3
            if value < threshold:
                index = value % n
                if index not in chosen:
                    chosen.append(index)
        result.append(chosen)
    return result, pos


def dense_words(data, n):
    m = (n + 63) // 64
    words = [int.from_bytes(data[8 * j:8 * j + 8], "little") for j in range(m)]
    tail = n % 64
    if tail:
        words[-1] &= (1 << tail) - 1
    return words


def main():
    cases_file, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
    names = []
    for line in cases_file.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, mode, n, omega, vectors, base, source, seed = line.split()
        n, omega, vectors, base, seed = int(n), int(omega), int(vectors), int(base), int(seed)
        n_mu = (1 << 24) // n
        threshold = n_mu * n
        data = stream_bytes(source, seed)
        case_dir = out_dir / name
        case_dir.mkdir(parents=True, exist_ok=True)
        if mode == "fixed":
            vecs, used = fixed_weight(data, n, threshold, omega, vectors)
            if source == "twins":
                first = [int.from_bytes(data[3 * k:3 * k + 3], "little") % n for k in range(4)]
                assert first[0] == first[2] and len(set(first)) == 3, "bank twins not in place"
            expect = [value for vec in vecs for value in vec]
            mode_code = 0
        else:
            expect = dense_words(data, n)
            used = 8 * len(expect)
            mode_code = 2
        words = [int.from_bytes(data[8 * j:8 * j + 8], "little") for j in range(STREAM_WORDS)]
        (case_dir / "stream.hex").write_text("".join(f"{w:016x}\n" for w in words))
        (case_dir / "expect.hex").write_text("".join(f"{e:016x}\n" for e in expect))
        (case_dir / "case.txt").write_text(
            f"{mode_code} {n} {n_mu} {threshold} {(n + 63) // 64} {n % 64} "
            f"{vectors} {omega} {base} {len(expect)}\n")
        print(f"{name}: {len(expect)} expected values, {used} stream bytes "
              f"({(used + BLOCK_BYTES - 1) // BLOCK_BYTES} blocks)")
        names.append(name)
    (out_dir / "cases.txt").write_text("".join(f"{name}\n" for name in names))


if __name__ == "__main__":
    main()
