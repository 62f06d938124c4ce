"""Stimulus and expected results for the sampler testbench.

The expected vectors follow the specification's Samplers section. In key
generation mode, 24-bit samples below the threshold are reduced mod n, y is the
first omega distinct accepted samples and x the next omega distinct ones after
y's last. The samples are little-endian, or big-endian with be, and with chunk
they come from the first 3 * omega bytes of each chunk of 8 * ceil(3 * omega / 8)
bytes, each vector after y starting on a fresh chunk. In word mode (r2, e, r1),
each vector takes the next omega_r 32-bit little-endian words, support[i] = i +
((r_i * (n - i)) >> 32), and then, from the top index down, a support equal to
any later final support becomes its own index. With pad each vector starts on a
new 64-bit stream word.

A case line may end with the flags be, chunk and pad joined by '+', or '-'.
Before the cases, the flagged rules are checked against a plain reading of the
HQC standard's samplers on SHAKE256 streams at the standard's parameters.
"""

import hashlib
import random
import sys
from collections import Counter
from pathlib import Path

STREAM_WORDS = 1536
BLOCK_BYTES = 136
REJECTED = 0xFFFFFF
FLAGS = ("be", "chunk", "pad")

# (n, omega, omega_r) of HQC-1, HQC-3 and HQC-5
STANDARD_SETS = ((17669, 66, 75), (35851, 100, 114), (57637, 131, 149))


def chunk_bytes(omega):
    return 8 * -(-3 * omega // 8)


def padded_bytes(omega_r):
    return 8 * -(-omega_r // 2)


def stream_bytes(source, seed, omega):
    count = STREAM_WORDS * 8
    if source in ("shake", "twins", "edges"):
        data = bytearray(hashlib.shake_256(b"dupion-samp-" + str(seed).encode()).digest(count))
    else:
        data = bytearray(random.Random(seed).randbytes(count))
    if source == "twins":
        # two equal samples inside the first bank, one more pair across banks
        data[6:9] = data[0:3]
        data[30:33] = data[9:12]
    if source == "edges":
        # chunk layout: the last value of every chunk is rejected, and the first value of every
        # odd chunk repeats the value two places before the edge
        stride = chunk_bytes(omega)
        last = 3 * (omega - 1)
        for start in range(0, count - stride, stride):
            data[start + last:start + last + 3] = REJECTED.to_bytes(3, "little")
            if (start // stride) % 2 == 1 and omega >= 2:
                data[start:start + 3] = data[start - stride + last - 3:start - stride + last]
    return bytes(data)


def fixed_weight(data, n, threshold, omega, vectors, be=False, chunk=False, events=None):
    """The engine's rule, walking the stream one value at a time."""
    order = "big" if be else "little"
    stride = chunk_bytes(omega)
    events = Counter() if events is None else events
    pos = 0
    result = []
    for v in range(vectors):
        chosen = []
        first_chunk = pos // stride
        while len(chosen) < omega:
            if pos + 3 > len(data):
                raise ValueError("stream too short")
            value = int.from_bytes(data[pos:pos + 3], order)
            at_edge = chunk and pos % stride in (0, 3 * (omega - 1))
            pos += 3
            if chunk and pos % stride == 3 * omega:
                pos += stride - 3 * omega
            if value >= threshold:
                if at_edge:
                    events["edge reject"] += 1
                continue
            index = value % n
            if index in chosen:
                if at_edge:
                    events["edge repeat"] += 1
                continue
            chosen.append(index)
        if chunk and v + 1 < vectors:
            events["end at edge" if pos % stride == 0 else "end inside a chunk"] += 1
            if -(-pos // stride) - first_chunk >= 3:
                events["three chunks or more"] += 1
            pos = -(-pos // stride) * stride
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


def place_collisions(data, n, w, vectors, stride):
    for v in range(vectors):
        pattern = chained_supports(n, w) if v == 1 else forced_supports(n, w)
        for index, target in pattern.items():
            pos = v * stride + 4 * index
            data[pos:pos + 4] = word_for(n, index, target).to_bytes(4, "little")


def word_weight(data, n, w, vectors, pad=False):
    stride = padded_bytes(w) if pad else 4 * w
    result = []
    for v in range(vectors):
        support = []
        for i in range(w):
            pos = v * stride + 4 * i
            r = int.from_bytes(data[pos:pos + 4], "little")
            support.append(i + ((r * (n - i)) >> 32))
        for i in range(w - 1, -1, -1):
            if support[i] in support[i + 1:]:
                support[i] = i
        assert len(set(support)) == w
        result.append(support)
    return result, vectors * stride


def dense_words(data, n):
    m = (n + 63) // 64
    words = [int.from_bytes(data[8 * j:8 * j + 8], "little") for j in range(m)]
    tail = n % 64
    if tail:
        words[-1] &= (1 << tail) - 1
    return words


class Reader:
    def __init__(self, data):
        self.data = data
        self.pos = 0

    def read(self, count):
        piece = self.data[self.pos:self.pos + count]
        assert len(piece) == count, "stream too short"
        self.pos += count
        return piece


def standard_key_vectors(reader, n, omega):
    """SampleFixedWeightVect$ twice, reading whole padded pieces of the stream."""
    limit = ((1 << 24) // n) * n

    def one_vector():
        support = []
        while True:
            piece = reader.read(8 * ((3 * omega + 7) // 8))[:3 * omega]
            for k in range(omega):
                b0, b1, b2 = piece[3 * k], piece[3 * k + 1], piece[3 * k + 2]
                value = (b0 << 16) | (b1 << 8) | b2
                if value >= limit:
                    continue
                value %= n
                if value not in support:
                    support.append(value)
                    if len(support) == omega:
                        return support

    y = one_vector()
    return [y, one_vector()]


def standard_word_vectors(reader, n, omega_r):
    """SampleFixedWeightVect for r2, e and r1, each from its own padded piece."""
    vectors = []
    for _ in range(3):
        piece = reader.read(8 * ((4 * omega_r + 7) // 8))
        support = []
        for i in range(omega_r):
            b = piece[4 * i:4 * i + 4]
            r = b[0] | b[1] << 8 | b[2] << 16 | b[3] << 24
            support.append(i + ((r * (n - i)) >> 32))
        for i in reversed(range(omega_r)):
            if support[i] in support[i + 1:]:
                support[i] = i
        vectors.append(support)
    return vectors


def check_standard():
    """The flagged rules against the plain reading, on SHAKE256(seed || 1) streams."""
    events = Counter()
    for n, omega, omega_r in STANDARD_SETS:
        threshold = ((1 << 24) // n) * n
        for seed in range(24):
            data = hashlib.shake_256(bytes([seed]) * 32 + b"\x01").digest(8 * STREAM_WORDS)
            expect = standard_key_vectors(Reader(data), n, omega)
            got, _ = fixed_weight(data, n, threshold, omega, 2, be=True, chunk=True, events=events)
            assert got == expect, f"key sampler differs from the standard, n {n}, seed {seed}"
            plain, _ = fixed_weight(data, n, threshold, omega, 2)
            assert plain != expect, f"first-release rule matches the standard, n {n}, seed {seed}"
            reader = Reader(data)
            expect = standard_word_vectors(reader, n, omega_r)
            got, used = word_weight(data, n, omega_r, 3, pad=True)
            assert got == expect and used == reader.pos, f"word sampler differs, n {n}, seed {seed}"
    assert events["end at edge"] and events["end inside a chunk"], "standard check missed a y end"
    print(f"standard samplers: {len(STANDARD_SETS)} parameter sets agree, y ends "
          f"{events['end at edge']} at a chunk edge and {events['end inside a chunk']} inside")


def parse_flags(text):
    names = set() if text == "-" else set(text.split("+"))
    unknown = names - set(FLAGS)
    if unknown:
        raise ValueError(f"unknown flags {sorted(unknown)}")
    return {name: name in names for name in FLAGS}


def check_coverage(seen, events):
    """Flagged cases must reach every combination and chunk edge that the file is meant for."""
    missing = []
    if any(flags["chunk"] or flags["be"] for mode, _, flags in seen if mode == "fixed"):
        combos = {(flags["be"], flags["chunk"]) for mode, _, flags in seen if mode == "fixed"}
        missing += [f"be {be:d} chunk {chunk:d}" for be in (0, 1) for chunk in (0, 1)
                    if (bool(be), bool(chunk)) not in combos]
        missing += [name for name in ("end at edge", "end inside a chunk", "edge reject",
                                      "edge repeat", "three chunks or more") if not events[name]]
    pads = {omega % 2 for _, omega, flags in seen if flags["pad"]}
    if pads:
        missing += [f"pad with {kind} omega_r" for kind, bit in (("even", 0), ("odd", 1))
                    if bit not in pads]
    if missing:
        raise SystemExit(f"FAIL samp model: cases miss {', '.join(missing)}")


def main():
    cases_file, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
    check_standard()
    names = []
    seen = []
    events = Counter()
    for line in cases_file.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        name, mode, n, omega, vectors, base, source, seed = fields[:8]
        flags = parse_flags(fields[8] if len(fields) > 8 else "-")
        n, omega, vectors, base, seed = int(n), int(omega), int(vectors), int(base), int(seed)
        key_flags = flags["be"] or flags["chunk"]
        if (flags["pad"] and mode != "word") or (key_flags and mode != "fixed"):
            raise ValueError(f"{name}: flags do not apply to mode {mode}")
        n_mu = (1 << 24) // n
        threshold = n_mu * n
        data = stream_bytes(source, seed, omega)
        if source == "collide":
            data = bytearray(data)
            stride = padded_bytes(omega) if flags["pad"] else 4 * omega
            place_collisions(data, n, omega, vectors, stride)
            data = bytes(data)
        case_dir = out_dir / name
        case_dir.mkdir(parents=True, exist_ok=True)
        if mode == "fixed":
            case_events = Counter()
            vecs, used = fixed_weight(data, n, threshold, omega, vectors, flags["be"],
                                      flags["chunk"], case_events)
            events.update(case_events)
            if source == "twins":
                order = "big" if flags["be"] else "little"
                first = [int.from_bytes(data[3 * k:3 * k + 3], order) % n for k in range(4)]
                assert first[0] == first[2] and len(set(first)) == 3, "bank twins not in place"
            if source == "edges":
                assert case_events["edge reject"] and case_events["edge repeat"], "no edge events"
            if case_events:
                print(f"{name}: " + ", ".join(f"{k} {v}" for k, v in sorted(case_events.items())))
            expect = [value for vec in vecs for value in vec]
            mode_code = 0
        elif mode == "word":
            vecs, used = word_weight(data, n, omega, vectors, flags["pad"])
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
        seen.append((mode, omega, flags))
        words = [int.from_bytes(data[8 * j:8 * j + 8], "little") for j in range(STREAM_WORDS)]
        (case_dir / "stream.hex").write_text("".join(f"{w:016x}\n" for w in words))
        (case_dir / "expect.hex").write_text("".join(f"{e:016x}\n" for e in expect))
        (case_dir / "case.txt").write_text(
            f"{mode_code} {n} {n_mu} {threshold} {(n + 63) // 64} {n % 64} "
            f"{vectors} {omega} {base} {len(expect)} "
            f"{flags['be']:d} {flags['chunk']:d} {flags['pad']:d}\n")
        print(f"{name}: {len(expect)} expected values, {used} stream bytes "
              f"({(used + BLOCK_BYTES - 1) // BLOCK_BYTES} blocks)")
        names.append(name)
    check_coverage(seen, events)
    (out_dir / "cases.txt").write_text("".join(f"{name}\n" for name in names))


if __name__ == "__main__":
    main()
