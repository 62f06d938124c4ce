"""Stimulus and expected results for the sampler testbench.

The expected vectors follow the specification's Samplers section. In key
generation mode, 24-bit little-endian samples below the threshold are
reduced mod n, y is the first omega distinct accepted samples and x the next
omega distinct ones after y's last. In word mode (r2, e, r1), each vector
takes the next omega_r 32-bit little-endian words, support[i] = i +
((r_i * (n - i)) >> 32), and then, from the top index down, a support equal to
any later final support becomes its own index.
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


def word_for(n, index, target):
    """Smallest 32-bit word whose scaled support at this index is target."""
    span = n - index
    word = -(-((target - index) << 32) // span)
    assert word < 1 << 32 and index + ((word * span) >> 32) == target
    return word


def forced_supports(n, w):
    """Collisions placed from the top slot t down, for banks of eight: t to t - 7 and t - 8 to
    t - 15 collide inside their bank, t - 16 to t - 23 with final values already in the ram."""
    t = w - 1
    x, y, z = n - 5, n - 100, n - 200
    return {
        t: x,
        t - 1: x,           # equal to the member above in its bank
        t - 2: t - 1,       # equal to the replaced member above, through its index
        t - 3: t - 2,       # the same again one step further down the bank
        t - 4: t - 3,       # a replaced index already final in the ram
        t - 5: x,           # a value already final in the ram
        t - 6: t - 6,       # a support equal to its own index
        t - 7: t - 6,       # equal to that member, which kept its value
        t - 8: t,           # an index whose slot kept another value, no collision
        t - 9: y,
        t - 10: y,          # three equal members in one bank
        t - 11: y,
        t - 12: z,
        t - 13: t - 12,     # an index whose member kept another value, no collision
        t - 14: t - 12,     # equal to the member above
        t - 15: t - 14,     # equal to the replaced member above, through its index
        t - 16: x,          # final values in the ram: a kept value,
        t - 17: t - 1,      # a replaced index,
        t - 18: t,          # a kept value equal to another slot's index,
        t - 19: t - 6,      # a kept own index,
        t - 20: t - 20,
        t - 21: t - 20,     # and a collision inside the bank next to them
        t - 22: y,
        t - 23: t - 22,     # equal to the replaced member above, through its index
        t - 24: t - 23,     # the same from the next bank, through the ram
    }


def chained_supports(n, w):
    """A replacement that runs through every member of the top bank and on into the next."""
    t = w - 1
    supports = {t: n - 7, t - 1: n - 7}
    for k in range(2, 12):
        supports[t - k] = t - k + 1
    return supports


def place_collisions(data, n, w, vectors, start):
    for v in range(vectors):
        pattern = chained_supports(n, w) if v == 1 else forced_supports(n, w)
        for index, target in pattern.items():
            pos = start + 4 * (v * w + index)
            data[pos:pos + 4] = word_for(n, index, target).to_bytes(4, "little")


def word_weight(data, n, w, vectors):
    result = []
    pos = 0
    for _ in range(vectors):
        support = []
        for i in range(w):
            r = int.from_bytes(data[pos:pos + 4], "little")
            pos += 4
            support.append(i + ((r * (n - i)) >> 32))
        for i in range(w - 1, -1, -1):
            if support[i] in support[i + 1:]:
                support[i] = i
        assert len(set(support)) == w
        result.append(support)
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
        if source == "collide":
            data = bytearray(data)
            place_collisions(data, n, omega, vectors, 0)
            data = bytes(data)
        case_dir = out_dir / name
        case_dir.mkdir(parents=True, exist_ok=True)
        if mode == "fixed":
            vecs, used = fixed_weight(data, n, threshold, omega, vectors)
            if source == "twins":
                first = [int.from_bytes(data[3 * k:3 * k + 3], "little") % n for k in range(4)]
                assert first[0] == first[2] and len(set(first)) == 3, "bank twins not in place"
            expect = [value for vec in vecs for value in vec]
            mode_code = 0
        elif mode == "word":
            vecs, used = word_weight(data, n, omega, vectors)
            if source == "collide":
                assert len(vecs) < 2 or all(vecs[1][omega - 1 - k] == omega - 1 - k for k in range(1, 12))
                for vec in vecs[:1] + vecs[2:]:
                    top = omega - 1
                    assert vec[top - 1] == top - 1 and vec[top - 2] == top - 2
                    assert vec[top - 3] == top - 3 and vec[top - 8] == top
                    assert vec[top - 13] == top - 12 and vec[top - 15] == top - 15
                    for index in (16, 17, 18, 19, 21, 22, 23, 24):
                        assert vec[top - index] == top - index
            expect = [value for vec in vecs for value in vec]
            replaced = sum(1 for vec in vecs for i, value in enumerate(vec) if value == i)
            print(f"{name}: {replaced} slots end at their own index")
            mode_code = 1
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
