#!/usr/bin/env python3
import argparse
import copy
import ctypes
import hashlib
import itertools
import pathlib
import random
import sys

import numpy as np

import hqc_ref as ref

U64 = ctypes.c_uint64
U32 = ctypes.c_uint32

ST_OK, ST_DESC, ST_PARAM, ST_WINDOW, ST_ENTROPY = 0, 1, 2, 3, 5
PUBLIC, SHARE0, SHARE1 = 0, 1, 2
SUPPLIED = 0x20

# sampler options of the C model
BIG_ENDIAN, CHUNKED, PADDED = 1, 2, 4


class Setup(ctypes.Structure):
    _fields_ = [("ctx", U32), ("desc_index", U32), ("window_valid", U32), ("win_base", U32),
                ("win_end", U32), ("entropy_cutoff", U32), ("ka_enabled", U32)]


class Write(ctypes.Structure):
    _fields_ = [("addr", U64), ("data", U64), ("strb", U32), ("kind", U32), ("partner", U32)]


class Seed(ctypes.Structure):
    _fields_ = [("bytes", ctypes.c_char_p), ("length", ctypes.c_size_t), ("domain", ctypes.c_uint8),
                ("domain_first", ctypes.c_int), ("mode", ctypes.c_uint)]


class Input(ctypes.Structure):
    _fields_ = [("setup", Setup), ("desc", ctypes.POINTER(U64)), ("param", ctypes.POINTER(U64)),
                ("image_addr", ctypes.POINTER(U64)), ("image_data", ctypes.POINTER(U64)),
                ("image_count", ctypes.c_size_t), ("entropy", ctypes.POINTER(U64)),
                ("entropy_count", ctypes.c_size_t)]


class Output(ctypes.Structure):
    _fields_ = [("writes", ctypes.POINTER(Write)), ("write_capacity", ctypes.c_size_t),
                ("write_count", ctypes.c_size_t), ("cpl", U64 * 2), ("key", (U64 * 4) * 2),
                ("key_beats", U32), ("entropy_used", U32), ("decaps_match", U32)]


class DecapsValues(ctypes.Structure):
    _fields_ = [("key_prime", ctypes.c_uint8 * 32), ("key_bar", ctypes.c_uint8 * 32),
                ("message", ctypes.c_uint8 * 32), ("theta", ctypes.c_uint8 * 32),
                ("seed_dk", ctypes.c_uint8 * 32), ("sigma", ctypes.c_uint8 * 32),
                ("seed_kem", ctypes.c_uint8 * 32), ("message_bytes", U32), ("seed_bytes", U32),
                ("sigma_bytes", U32), ("match", U32)]


class Checks:
    def __init__(self):
        self.counts = {}
        self.failures = 0

    def equal(self, section, got, expected, what):
        self.counts[section] = self.counts.get(section, 0) + 1
        if got != expected:
            self.failures += 1
            if self.failures <= 20:
                print(f"FAIL {section}: {what}: model {short(got)}, expected {short(expected)}")

    def summary(self, sections):
        for section in sections:
            if self.counts.get(section, 0) == 0:
                self.failures += 1
                print(f"FAIL {section}: no comparison ran")
            else:
                print(f"{section}: {self.counts[section]} comparisons")
        return self.failures == 0


def short(value):
    text = repr(value)
    return text if len(text) < 120 else text[:117] + "..."


def words(values):
    return (U64 * len(values))(*values)


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        self.lib.dpk_model_job.argtypes = [ctypes.POINTER(Input), ctypes.POINTER(Output)]
        self.lib.dpk_model_job.restype = ctypes.c_int
        self.lib.dpk_hash.argtypes = [ctypes.c_char_p, ctypes.c_size_t, ctypes.c_uint8, ctypes.c_int,
                                      ctypes.c_uint, ctypes.c_void_p, ctypes.c_size_t]
        self.lib.dpk_model_check_desc.restype = U32
        self.lib.dpk_model_check_param.restype = U32

    def hash(self, data, domain, length, first=False, mode=0):
        out = ctypes.create_string_buffer(max(length, 1))
        self.lib.dpk_hash(bytes(data), len(data), domain, int(first), mode, out, length)
        return out.raw[:length]

    @staticmethod
    def seed(data, domain, first, mode=0):
        return ctypes.byref(Seed(bytes(data), len(data), domain, int(first), mode))

    def mul_sparse(self, dense_words, support, n):
        m = ref.words_of(n)
        out = (U64 * m)()
        self.lib.dpk_ring_mul_sparse(out, words(dense_words), (U32 * len(support))(*support),
                                     U32(len(support)), U32(n))
        return list(out)

    def fixed_weight_rejection(self, seed, domain, n, threshold, omega, first=False, options=0,
                               mode=0):
        y, x = (U32 * omega)(), (U32 * omega)()
        self.lib.dpk_sample_fixed_weight_rej(self.seed(seed, domain, first, mode), U32(n),
                                             U32(threshold), U32(omega), U32(options), y, x)
        return (list(y), list(x))

    def fixed_weight(self, seed, domain, n, omega_r, first=False, options=0, mode=0):
        vectors = [(U32 * omega_r)() for _ in range(3)]
        self.lib.dpk_sample_fixed_weight(self.seed(seed, domain, first, mode), U32(n), U32(omega_r),
                                         U32(options), *vectors)
        return [list(v) for v in vectors]

    def sample_vect(self, seed, domain, n, first=False, mode=0):
        out = (U64 * ref.words_of(n))()
        self.lib.dpk_sample_vect(self.seed(seed, domain, first, mode), U32(n), out)
        return list(out)

    def encode(self, param, message):
        codeword = ctypes.create_string_buffer(128)
        vector = (U64 * 2048)()
        if self.lib.dpk_encode(words(param), bytes(message), codeword, vector) != 0:
            raise RuntimeError("encode refused the parameters")
        return codeword.raw, list(vector)

    def decode(self, param, vector_words):
        codeword = ctypes.create_string_buffer(128)
        message = ctypes.create_string_buffer(32)
        if self.lib.dpk_decode(words(param), words(vector_words), codeword, message) != 0:
            raise RuntimeError("decode refused the parameters")
        return codeword.raw, message.raw

    def job(self, desc, param, entropy, image=None, ctx=0, desc_index=0, window=None, cutoff=16,
            capacity=8192, ka=0):
        image = image or {}
        setup = Setup(ctx, desc_index, 1 if window else 0, window[0] if window else 0,
                      window[1] if window else 0, cutoff, ka)
        keys = list(image.keys())
        data = [image[a] for a in keys]
        job_input = Input(setup, words(desc), words(param), words(keys or [0]), words(data or [0]),
                          len(keys), words(entropy or [0]), len(entropy))
        writes = (Write * capacity)()
        output = Output(writes, capacity, 0)
        result = self.lib.dpk_model_job(ctypes.byref(job_input), ctypes.byref(output))
        return result, output, [writes[i] for i in range(output.write_count)]


# test values

def rng_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def parameter_sets():
    sets = {}
    for name, (n, omega, omega_r, n1, k, delta, rm_dup, field_poly) in {
        "hqc1": (17669, 66, 75, 46, 16, 15, 3, 0x1D),
        "hqc3": (35851, 100, 114, 56, 24, 16, 5, 0x1D),
        "hqc5": (57637, 131, 149, 90, 32, 29, 5, 0x1D),
        "small": (960, 10, 10, 3, 1, 1, 1, 0x1D),
        "field12d": (21521, 70, 80, 56, 24, 16, 3, 0x2D),
    }.items():
        codes, generator = ref.reedsolo_codes(n1, k, delta, rm_dup, field_poly)
        domains = (0xA1, 0xB2, 0xC3, 0xD4, 0xE5) if field_poly != 0x1D else (0x03, 0x04, 0x02, 0x05, 0x01)
        params = ref.Params(n, omega, omega_r, n1, k, delta, rm_dup, field_poly, generator, domains)
        sets[name] = (params, codes)
    for level in ref.STANDARD_SETS:
        sets[f"hqc{level}std"] = ref.standard_params(level)
    return sets


PRIMITIVE_POLYS = [0x1D, 0x2B, 0x2D, 0x4D, 0x5F, 0x63, 0x65, 0x69, 0x71, 0x87, 0x8D, 0xA9, 0xC3, 0xCF,
                   0xE7, 0xF5]


def random_sets(count, seed, new_fields=False):
    """Valid parameter blocks of random shape, with odd message lengths and domain bytes, and with
    new_fields random values of the sigma, key schedule, sampler and sponge fields."""
    rng = random.Random(seed)
    sets = {}
    while len(sets) < count:
        k = rng.randint(1, 32)
        delta = rng.randint(1, 32)
        n1 = k + 2 * delta
        rm_dup = rng.randint(1, 7)
        l = n1 * 128 * rm_dup
        if n1 > 128 or l > 65535:
            continue
        n = rng.randint(l, min(65535, l + 3000))
        if n & (n - 1) == 0:
            continue
        field_poly = rng.choice(PRIMITIVE_POLYS)
        codes, generator = ref.reedsolo_codes(n1, k, delta, rm_dup, field_poly)
        domains = tuple(rng.getrandbits(8) for _ in range(5))
        params = ref.Params(n, rng.randint(1, 224), rng.randint(1, 149), n1, k, delta, rm_dup,
                            field_poly, generator, domains)
        if new_fields:
            params.layout = ref.Layout(n, l, sigma_bytes=rng.choice([0, rng.randint(1, 32)]))
            params.ks_std, params.fw_be, params.fw_chunk, params.fwr_pad = (
                bool(rng.getrandbits(1)) for _ in range(4))
            params.hash_sha3, params.hash_rate72 = rng.getrandbits(5), rng.getrandbits(5)
        sets[f"{'mixed' if new_fields else 'random'}{len(sets)}"] = (params, codes)
    return sets


def descriptor(opcode, flags=0, tag=0x1234_5678, base=0x10000):
    """Buffers 32 KB apart, w8 only for a known-answer job."""
    desc = [0] * 16
    desc[0] = opcode | flags << 8 | tag << 32
    for w in range(1, 9 if flags & SUPPLIED else 8):
        desc[w] = base + 0x8000 * w
    return desc


def entropy_words(rng, count):
    return [rng.getrandbits(64) for _ in range(count)]


# sections

def check_shake(model, checks):
    rng = random.Random(11)
    out_lengths = [1, 31, 32, 33, 64, 135, 136, 137, 271, 272, 273, 408, 409, 700]
    for length in range(701):
        data = rng_bytes(rng, length)
        domain = rng.getrandbits(8)
        out_length = out_lengths[length % len(out_lengths)]
        expected = hashlib.shake_256(data + bytes([domain])).digest(out_length)
        checks.equal("shake", model.hash(data, domain, out_length), expected,
                     f"input {length} bytes, output {out_length}")
    for out_length in range(0, 600, 7):
        data = rng_bytes(rng, 32)
        expected = hashlib.shake_256(data + b"\x1f").digest(out_length)
        checks.equal("shake", model.hash(data, 0x1F, out_length), expected, f"output {out_length}")
    for length in range(0, 300, 3):
        data = rng_bytes(rng, length)
        domain = rng.getrandbits(8)
        expected = hashlib.shake_256(bytes([domain]) + data).digest(64)
        checks.equal("shake", model.hash(data, domain, 64, first=True), expected,
                     f"domain byte first, input {length} bytes")


def check_sponge(model, checks):
    """SHA3's suffix and the 72-byte rate against hashlib, and squeezes past the rate against the
    reference's own sponge, which is first checked against hashlib."""
    rng = random.Random(13)
    for length in [0, 1, 70, 71, 72, 73, 134, 135, 136, 137, 143, 144, 145, 300]:
        data = rng_bytes(rng, length)
        checks.equal("sponge", ref.Sponge(data).squeeze(500), hashlib.shake_256(data).digest(500),
                     f"reference SHAKE256 of {length} bytes")
        checks.equal("sponge", ref.Sponge(data, ref.SHA3).squeeze(32), hashlib.sha3_256(data).digest(),
                     f"reference SHA3-256 of {length} bytes")
        checks.equal("sponge", ref.Sponge(data, ref.SHA3 | ref.RATE72).squeeze(64),
                     hashlib.sha3_512(data).digest(), f"reference SHA3-512 of {length} bytes")

        domain = rng.getrandbits(8)
        first = length % 2 == 1
        message = bytes([domain]) + data if first else data + bytes([domain])
        what = f"input {length} bytes{' domain first' if first else ''}"
        checks.equal("sponge", model.hash(data, domain, 32, first, ref.SHA3),
                     hashlib.sha3_256(message).digest(), f"SHA3-256 {what}")
        checks.equal("sponge", model.hash(data, domain, 64, first, ref.SHA3 | ref.RATE72),
                     hashlib.sha3_512(message).digest(), f"SHA3-512 {what}")
        for mode in range(4):
            for out_length in [1, 32, 71, 72, 73, 136, 137, 300]:
                checks.equal("sponge", model.hash(data, domain, out_length, first, mode),
                             ref.Sponge(message, mode).squeeze(out_length),
                             f"mode {mode} {what} output {out_length}")


def check_ring(model, checks):
    import galois

    gf2 = galois.GF(2)
    rng = np.random.default_rng(5)
    for n, omega in [(17669, 66), (35851, 100), (57637, 131)]:
        assert n % 64
        m = ref.words_of(n)
        for trial in range(3):
            dense = rng.integers(0, 2, n, dtype=np.uint8)
            support = [int(v) for v in rng.choice(n, omega, replace=False)]
            dense_words = ref.bits_to_words(dense, m)
            if trial == 1:
                dense_words[-1] |= ~((1 << (n % 64)) - 1) & (2**64 - 1)
            got = model.mul_sparse(dense_words, support, n)
            if trial == 0:
                modulus = galois.Poly.Degrees([n, 0], field=gf2)
                product = (galois.Poly(gf2(dense), order="asc")
                           * galois.Poly(gf2(ref.support_bits(support, n)), order="asc")) % modulus
                coeffs = np.zeros(n, dtype=np.uint8)
                ascending = product.coeffs[::-1]
                coeffs[:len(ascending)] = np.array(ascending, dtype=np.uint8)
                expected = ref.bits_to_words(coeffs, m)
                source = "galois"
            else:
                expected = ref.bits_to_words(ref.mul_sparse(dense, support, n), m)
                source = "numpy"
            checks.equal("ring", got, expected, f"n {n} omega {omega} trial {trial} against {source}")
    for n in [64, 65, 100, 127, 128, 129, 191, 1000]:
        m = ref.words_of(n)
        for weight in [1, 3, 17]:
            dense = rng.integers(0, 2, n, dtype=np.uint8)
            support = [int(v) for v in rng.choice(n, min(weight, n), replace=False)]
            if weight == 3:
                support[0] = n - 1
            expected = ref.bits_to_words(ref.mul_sparse(dense, support, n), m)
            checks.equal("ring", model.mul_sparse(ref.bits_to_words(dense, m), support, n), expected,
                         f"n {n} weight {weight}")


def check_codes(model, checks, sets):
    rng = random.Random(23)
    for name in ["hqc1", "hqc3", "hqc5", "small", "field12d"]:
        params, codes = sets[name]
        block = params.block()
        for trial in range(6):
            message = rng_bytes(rng, params.k)
            codeword, vector = model.encode(block, message)
            expected_codeword = codes.rs_encode(message)
            checks.equal("codes", codeword[:params.n1], expected_codeword, f"{name} RS encode")
            checks.equal("codes", vector[:params.lw], ref.bits_to_words(codes.rm_encode(expected_codeword),
                                                                       params.lw), f"{name} RM encode")

            # symbol errors, at most delta
            errors = min(params.delta, trial * params.delta // 5)
            corrupted = bytearray(expected_codeword)
            for position in rng.sample(range(params.n1), errors):
                corrupted[position] ^= rng.randrange(1, 256)
            bits = codes.rm_encode(bytes(corrupted))
            got_codeword, got_message = model.decode(block, ref.bits_to_words(bits, params.lw))
            checks.equal("codes", got_codeword[:params.n1], bytes(corrupted), f"{name} RM decode")
            checks.equal("codes", got_message[:params.k], message, f"{name} RS decode {errors} errors")
            checks.equal("codes", codes.rs_decode(bytes(corrupted)), message,
                         f"{name} library decode {errors} errors")

            # bit noise through the Hadamard decoder, ties included
            noisy = bits.copy()
            flips = np.random.default_rng(trial).random(len(noisy)) < 0.05 * trial
            noisy ^= flips.astype(np.uint8)
            got_codeword, _ = model.decode(block, ref.bits_to_words(noisy, params.lw))
            checks.equal("codes", got_codeword[:params.n1], codes.rm_decode(noisy),
                         f"{name} RM decode with noise {trial}")
        zero = np.zeros(params.l, dtype=np.uint8)
        got_codeword, _ = model.decode(block, ref.bits_to_words(zero, params.lw))
        checks.equal("codes", got_codeword[:params.n1], codes.rm_decode(zero), f"{name} RM decode zero")

    # Hadamard ties, two copies that disagree give equal peaks or an all-zero transform
    codes, generator = ref.reedsolo_codes(3, 1, 1, 2)
    block = ref.Params(960, 10, 10, 3, 1, 1, 2, 0x1D, generator).block()
    for trial in range(40):
        first, second = rng.randrange(256), rng.randrange(256)
        if trial == 0:
            first, second = 0x00, 0x80
        copies = [codes.rm_symbol(first), codes.rm_symbol(second)]
        bits = np.concatenate([np.concatenate(copies)] * 3)
        got_codeword, _ = model.decode(block, ref.bits_to_words(bits, 12))
        expected = codes.rm_decode(bits)
        if trial == 0:
            checks.equal("codes", expected, b"\x80\x80\x80", "reference RM decode of a flat transform")
        checks.equal("codes", got_codeword[:3], expected, f"RM tie {first:02x} {second:02x}")


def check_samplers(model, checks):
    rng = random.Random(31)
    cases = [(17669, 66, 75), (35851, 100, 114), (57637, 131, 149), (65535, 224, 149), (64, 30, 40),
             (5, 5, 5), (12, 11, 10), (8, 3, 8)]
    for n, omega, omega_r in cases:
        threshold = ((1 << 24) // n) * n
        for trial in range(4):
            # seeds of any length from 1 to 32 bytes, the domain byte before or after them
            seed = rng_bytes(rng, 32 if trial == 0 else rng.randint(1, 32))
            first = trial == 3
            domain = rng.getrandbits(8)
            limit = threshold if trial != 2 else threshold // 7
            what = f"n {n} seed {len(seed)} bytes{' domain first' if first else ''}"
            got = model.fixed_weight_rejection(seed, domain, n, limit, omega, first)
            expected = ref.fixed_weight_rejection(seed, domain, n, limit, omega, first=first)
            checks.equal("samplers", got, expected, f"rejection {what} threshold {limit}")
            # a threshold equal to the first value must reject it
            first_value = int.from_bytes(hashlib.shake_256(seed + bytes([domain])).digest(3), "little")
            if trial == 0 and first_value > 0:
                got = model.fixed_weight_rejection(seed, domain, n, first_value, omega)
                expected = ref.fixed_weight_rejection(seed, domain, n, first_value, omega)
                checks.equal("samplers", got, expected, f"rejection n {n} at the threshold")
            got = model.fixed_weight(seed, domain, n, omega_r, first)
            checks.equal("samplers", got, ref.fixed_weight(seed, domain, n, omega_r, first),
                         f"fixed weight {what} omega_r {omega_r}")
            got = model.sample_vect(seed, domain, n, first)
            checks.equal("samplers", got, ref.bits_to_words(ref.sample_vect(seed, domain, n, first),
                                                            ref.words_of(n)), f"vector {what}")

    # byte order, chunks and padding, each on a stream of every sponge
    for n, omega, omega_r in cases:
        threshold = ((1 << 24) // n) * n
        for options in range(8):
            seed = rng_bytes(rng, rng.randint(1, 32))
            domain = rng.getrandbits(8)
            first = bool(rng.getrandbits(1))
            mode = options % 4
            # a low threshold rejects most values, so y and x cross chunk boundaries
            limit = threshold if options < 4 else threshold // 7
            what = f"n {n} options {options} sponge {mode}"
            got = model.fixed_weight_rejection(seed, domain, n, limit, omega, first, options, mode)
            expected = ref.fixed_weight_rejection(seed, domain, n, limit, omega, first=first,
                                                  big_endian=bool(options & BIG_ENDIAN),
                                                  chunked=bool(options & CHUNKED), mode=mode)
            checks.equal("samplers", got, expected, f"rejection {what}")
            got = model.fixed_weight(seed, domain, n, omega_r, first, options, mode)
            expected = ref.fixed_weight(seed, domain, n, omega_r, first, bool(options & PADDED), mode)
            checks.equal("samplers", got, expected, f"fixed weight {what} omega_r {omega_r}")
            got = model.sample_vect(seed, domain, n, first, mode)
            expected = ref.bits_to_words(ref.sample_vect(seed, domain, n, first, mode),
                                         ref.words_of(n))
            checks.equal("samplers", got, expected, f"vector {what}")


# layouts

def arrange(rng, names, lengths, gaps):
    """Offsets of the fields in a shuffled order, with gaps between them, and the buffer size."""
    order = list(names)
    rng.shuffle(order)
    offset = rng.choice(gaps)
    offsets = {}
    for name in order:
        offsets[name] = offset
        offset += lengths[name] + rng.choice(gaps)
    return offsets, offset


def random_layout(rng, n, l, seed_bytes=None, salt_bytes=None, sigma_bytes=0):
    """Fields in random order at odd offsets with gaps, random hash orders and domain positions."""
    seed_bytes = seed_bytes or rng.randint(1, 32)
    salt_bytes = salt_bytes or rng.randint(1, 16)
    probe = ref.Layout(n, l, seed_bytes, salt_bytes, sigma_bytes=sigma_bytes)
    lengths = {name: probe.length(name) for name in
               ["seed_ek", "s", "seed_dk", "sigma", "seed_kem", "u", "v", "salt"]}
    gaps = [0, 0, 1, 3, 5, 7, 13]
    offsets, sizes = {}, {}
    for buffer, names in [("ek", ["seed_ek", "s"]), ("dk", ["seed_dk", "sigma", "seed_kem"]),
                          ("ct", ["u", "v", "salt"])]:
        placed, size = arrange(rng, names, lengths, gaps)
        offsets.update(placed)
        sizes[buffer] = size
    orders = {}
    for which, names in [("h", ref.H_FIELDS), ("g", ref.G_FIELDS), ("j", ref.J_FIELDS)]:
        orders[which] = tuple(rng.sample(names, len(names)))
    first = {which: bool(rng.getrandbits(1)) for which in ["h", "g", "j", "i", "xof"]}
    return ref.Layout(n, l, seed_bytes, salt_bytes, offsets, sizes, orders, first, sigma_bytes)


def stress_layout(n, l, sigma_bytes=0):
    """Reordered fields at odd offsets, a field ending inside a word, every domain byte first."""
    s, v = (n + 7) // 8, l // 8
    sigma = sigma_bytes or 21
    offsets = {"s": 3, "seed_ek": 3 + s + 5, "seed_kem": 1, "sigma": 1 + 21 + 2,
               "seed_dk": 1 + 21 + 2 + sigma + 7, "salt": 5, "v": 5 + 11 + 3,
               "u": 5 + 11 + 3 + v + 1}
    sizes = {"ek": 3 + s + 5 + 21 + 2, "dk": 1 + 21 + 2 + sigma + 7 + 21 + 4,
             "ct": 5 + 11 + 3 + v + 1 + s + 6}
    orders = {"h": ("s", "seed_ek"), "g": ("salt", "hash_ek", "m"),
              "j": ("v", "salt", "sigma", "hash_ek", "u")}
    first = {"h": True, "g": True, "j": True, "i": True, "xof": True}
    return ref.Layout(n, l, 21, 11, offsets, sizes, orders, first, sigma_bytes)


def with_layout(params, layout):
    other = copy.copy(params)
    other.layout = layout
    return other


def layout_trial(rng, base, trial):
    """The set at its own layout, at the stress layout and at a random layout."""
    sigma_bytes = base.layout.sigma_bytes
    if trial == 0:
        return base
    if trial == 1:
        return with_layout(base, stress_layout(base.n, base.l, sigma_bytes))
    return with_layout(base, random_layout(rng, base.n, base.l, sigma_bytes=sigma_bytes))


def buffer_words(layout, buffer, fields, rng, base):
    """Memory words of a buffer: the fields at their offsets, random bytes in the gaps."""
    size = 8 * ((layout.sizes[buffer] + 7) // 8)
    data = bytearray(rng_bytes(rng, size))
    for offset, byte in layout.place(fields).items():
        data[offset] = byte
    return {base + i: int.from_bytes(data[i:i + 8], "little") for i in range(0, size, 8)}


def split_writes(writes, checks=None):
    """Byte maps of the writes: public bytes and share 0 xor share 1 keyed by both addresses."""
    public, shares, problems = {}, {}, []
    for write in writes:
        if write.addr % 8 or not 0 < write.strb < 0x100:
            problems.append(f"word at 0x{write.addr:x} strobe 0x{write.strb:x}")
        if write.data & ~sum(0xFF << (8 * b) for b in range(8) if write.strb >> b & 1):
            problems.append(f"word at 0x{write.addr:x} has data outside its strobe")
        if write.kind == SHARE1:
            continue
        partner = writes[write.partner] if write.kind == SHARE0 else None
        if partner is not None and (partner.kind != SHARE1 or partner.strb != write.strb):
            problems.append(f"share word at 0x{write.addr:x} has no matching partner")
        for b in range(8):
            if not write.strb >> b & 1:
                continue
            byte = write.data >> (8 * b) & 0xFF
            if write.kind == PUBLIC:
                if write.addr + b in public:
                    problems.append(f"byte 0x{write.addr + b:x} written twice")
                public[write.addr + b] = byte
            else:
                shares[(write.addr + b, partner.addr + b)] = byte ^ (partner.data >> (8 * b) & 0xFF)
    if checks is not None:
        checks.equal("writes", problems, [], "form of the write list")
    return public, shares


def expected_record(desc, status, ctx, index, supplied=False):
    return [(desc[0] >> 32) | status << 32 | (desc[0] & 0xFF) << 40 | ctx << 48 | int(supplied) << 52,
            index << 32]


def check_keygen(model, checks, sets, layouts_per_set=3):
    rng = random.Random(41)
    for name, (base, _) in sets.items():
        for trial in range(layouts_per_set):
            params = layout_trial(rng, base, trial)
            lay = params.layout
            what = f"{name} layout {trial}"
            ctx = rng.randrange(16)
            index = rng.randrange(1 << 16)
            desc = descriptor(1, flags=trial % 2, tag=rng.getrandbits(32))
            draw_words = ref.draws_needed(params, 1) - ref.RESEED_WORDS
            entropy = entropy_words(rng, 24 + draw_words + 24 * (trial % 2))
            result, output, writes = model.job(desc, params.block(), entropy, ctx=ctx, desc_index=index)
            checks.equal("keygen", result, 0, f"{what} model result")
            ek, dk, _ = ref.keygen(params, entropy)
            public, shares = split_writes(writes, checks)
            expected_public = {desc[2] + o: b for o, b in lay.place(ek).items()}
            expected_shares = {(desc[3] + o, desc[4] + o): b for o, b in lay.place(dk).items()}
            checks.equal("keygen", public, expected_public, f"{what} ek")
            checks.equal("keygen", shares, expected_shares, f"{what} dk share xor")
            checks.equal("keygen", list(output.cpl), expected_record(desc, ST_OK, ctx, index),
                         f"{what} record")
            checks.equal("keygen", output.key_beats, 0, f"{what} key beats")
            checks.equal("keygen", output.entropy_used, 24 + draw_words, f"{what} entropy words")


def key_outputs(output, writes, desc, checks):
    public, shares = split_writes(writes, checks)
    memory = [shares.get((desc[6] + i, desc[7] + i)) for i in range(32)]
    memory = bytes(memory) if None not in memory else None
    port = None
    if output.key_beats == 2:
        port = ref.words_to_bytes([output.key[0][i] ^ output.key[1][i] for i in range(4)])
    return public, memory, port


def check_kem(model, checks, sets, decodable=True):
    rng = random.Random(53)
    for name, (base, codes) in sets.items():
        for trial in range(3):
            params = layout_trial(rng, base, trial)
            lay = params.layout
            what = f"{name} layout {trial}"
            entropy = entropy_words(rng, ref.draws_needed(params, 1))
            ek, dk, _ = ref.keygen(params, entropy)
            flags = [0x08, 0x18, 0x10][(trial + (name == "small")) % 3]
            desc = descriptor(2, flags=flags)
            ek_read = dict(ek)
            if trial == 1 and params.n % 8:
                # bits above n of s enter H(ek) but not the products
                last = bytearray(ek_read["s"])
                last[-1] |= 0x80
                ek_read["s"] = bytes(last)
            image = buffer_words(lay, "ek", ek_read, rng, desc[2])
            draws = entropy_words(rng, ref.draws_needed(params, 2))
            result, output, writes = model.job(desc, params.block(), draws, image=image)
            checks.equal("kem", result, 0, f"{what} encaps result")
            ct, key = ref.encaps(params, codes, ek_read, draws)
            public, memory, port = key_outputs(output, writes, desc, checks)
            checks.equal("kem", public, {desc[5] + o: b for o, b in lay.place(ct).items()},
                         f"{what} ciphertext")
            checks.equal("kem", memory, key if flags & 0x08 else None, f"{what} K buffers")
            checks.equal("kem", port, key if flags & 0x10 else None, f"{what} K port")
            checks.equal("kem", list(output.cpl), expected_record(desc, ST_OK, 0, 0), f"{what} record")
            checks.equal("kem", output.entropy_used, len(draws), f"{what} entropy words")

            # decapsulation of the same ciphertext and of tampered ones
            for tamper in ["none", "u", "v", "salt", "u above n"]:
                bad = {field: bytearray(value) for field, value in ct.items()}
                if tamper == "u":
                    bad["u"][0 if trial == 0 else -1] ^= 1
                elif tamper == "v":
                    bad["v"][0 if trial == 0 else -1] ^= 0x80
                elif tamper == "salt":
                    bad["salt"][-1] ^= 0x10
                elif tamper == "u above n":
                    if params.n % 8 == 0:
                        continue
                    bad["u"][-1] |= 0x80
                bad = {field: bytes(value) for field, value in bad.items()}
                ddesc = descriptor(3, flags=flags, tag=0xDEC0)
                mask = {field: rng_bytes(rng, len(value)) for field, value in dk.items()}
                other = {field: ref.xor(mask[field], value) for field, value in dk.items()}
                dimage = buffer_words(lay, "ek", ek_read, rng, ddesc[2])
                dimage.update(buffer_words(lay, "ct", bad, rng, ddesc[5]))
                dimage.update(buffer_words(lay, "dk", mask, rng, ddesc[3]))
                dimage.update(buffer_words(lay, "dk", other, rng, ddesc[4]))
                result, output, writes = model.job(ddesc, params.block(), entropy_words(rng, 24),
                                                   image=dimage)
                checks.equal("kem", result, 0, f"{what} decaps result")
                expected_key, valid = ref.decaps(params, codes, ek_read, dk, bad)
                # random shapes may carry more noise than their code corrects
                if decodable or tamper != "none":
                    checks.equal("kem", valid, tamper == "none", f"{what} reference verdict {tamper}")
                checks.equal("kem", output.decaps_match, int(valid), f"{what} decaps verdict {tamper}")
                public, memory, port = key_outputs(output, writes, ddesc, checks)
                checks.equal("kem", public, {}, f"{what} decaps public writes")
                checks.equal("kem", memory, expected_key if flags & 0x08 else None,
                             f"{what} decaps K buffers {tamper}")
                checks.equal("kem", port, expected_key if flags & 0x10 else None,
                             f"{what} decaps K port {tamper}")
                if tamper == "none" and decodable:
                    checks.equal("kem", expected_key, key, f"{what} decaps returns the encaps key")


def check_twin(model, checks, sets):
    """The valid twin: m' from a ciphertext, then the model's encapsulation of m' with its salt."""
    lib = model.lib
    lib.dpk_model_twin_word.argtypes = [ctypes.c_uint, ctypes.c_uint, ctypes.c_ulonglong]
    lib.dpk_model_twin_run.argtypes = [ctypes.POINTER(ctypes.c_ulonglong)]
    lib.dpk_model_twin_run.restype = ctypes.c_int
    lib.dpk_model_twin_ct.argtypes = [ctypes.c_uint]
    lib.dpk_model_twin_ct.restype = ctypes.c_ulonglong
    lib.dpk_model_twin_message.argtypes = [ctypes.c_uint]
    lib.dpk_model_twin_message.restype = ctypes.c_ubyte
    lib.dpk_model_twin_key.argtypes = [ctypes.c_uint]
    lib.dpk_model_twin_key.restype = ctypes.c_ulonglong
    rng = random.Random(61)
    for name, (base, codes) in sets.items():
        for trial in range(2):
            params = layout_trial(rng, base, trial)
            lay = params.layout
            entropy = entropy_words(rng, ref.draws_needed(params, 1))
            ek, dk, _ = ref.keygen(params, entropy)
            draws = entropy_words(rng, ref.draws_needed(params, 2))
            ct, key = ref.encaps(params, codes, ek, draws)
            for tamper in ["none", "salt", "v"]:
                what = f"{name} layout {trial} {tamper}"
                bad = {field: bytearray(value) for field, value in ct.items()}
                if tamper == "salt":
                    bad["salt"][0] ^= 1
                elif tamper == "v":
                    for i in range(len(bad["v"]) // 2, len(bad["v"])):
                        bad["v"][i] ^= rng.randrange(1, 256)
                bad = {field: bytes(value) for field, value in bad.items()}
                for buffer, fields in enumerate([ek, dk, bad]):
                    image = buffer_words(lay, ["ek", "dk", "ct"][buffer], fields, rng, 0)
                    for address, word in image.items():
                        lib.dpk_model_twin_word(buffer, address // 8, word)
                block = (ctypes.c_ulonglong * 16)(*params.block())
                checks.equal("twin", lib.dpk_model_twin_run(block), 0, f"{what} result")
                message = bytes(lib.dpk_model_twin_message(i) for i in range(params.k))
                twin = ref.words_to_bytes([lib.dpk_model_twin_ct(w)
                                           for w in range((lay.sizes["ct"] + 7) // 8)])
                twin_key = ref.words_to_bytes([lib.dpk_model_twin_key(w) for w in range(4)])
                twin_fields = {field: twin[lay.offsets[field]:lay.offsets[field] + len(value)]
                               for field, value in ct.items()}
                expected = ref.decode_message(params, codes, dk["seed_dk"], bad)
                if tamper != "v":
                    checks.equal("twin", expected is not None, True, f"{what} reference decodes")
                if expected is None:
                    continue
                checks.equal("twin", message, expected, f"{what} m'")
                twin_k, theta = ref.hash_g(params, ref.hash_ek(params, ek), expected, bad["salt"])
                u, v = ref.encrypt(params, codes, ek, expected, theta)
                checks.equal("twin", twin_fields, {"u": u, "v": v, "salt": bad["salt"]},
                             f"{what} twin fields")
                checks.equal("twin", twin_key, twin_k, f"{what} twin K")
                if tamper == "none":
                    checks.equal("twin", (twin_fields, twin_key), (ct, key),
                                 f"{what} twin of a valid ciphertext")


def check_decaps_values(model, checks, sets):
    """The values a decapsulation must keep inside, valid and tampered, against hqc_ref."""
    lib = model.lib
    lib.dpk_model_decaps_values.argtypes = [ctypes.POINTER(Input), ctypes.POINTER(DecapsValues)]
    lib.dpk_model_decaps_values.restype = ctypes.c_int
    rng = random.Random(67)
    for name, (base, codes) in sets.items():
        for trial in range(2):
            params = layout_trial(rng, base, trial)
            lay = params.layout
            ek, dk, _ = ref.keygen(params, entropy_words(rng, ref.draws_needed(params, 1)))
            ct, _ = ref.encaps(params, codes, ek, entropy_words(rng, ref.draws_needed(params, 2)))
            for tamper in ["none", "u", "salt"]:
                what = f"{name} layout {trial} {tamper}"
                bad = {field: bytearray(value) for field, value in ct.items()}
                if tamper == "u":
                    bad["u"][0] ^= 1
                elif tamper == "salt":
                    bad["salt"][-1] ^= 0x40
                bad = {field: bytes(value) for field, value in bad.items()}
                desc = descriptor(3, flags=0x18)
                mask = {field: rng_bytes(rng, len(value)) for field, value in dk.items()}
                other = {field: ref.xor(mask[field], value) for field, value in dk.items()}
                image = buffer_words(lay, "ek", ek, rng, desc[2])
                image.update(buffer_words(lay, "ct", bad, rng, desc[5]))
                image.update(buffer_words(lay, "dk", mask, rng, desc[3]))
                image.update(buffer_words(lay, "dk", other, rng, desc[4]))
                keys = list(image.keys())
                job_input = Input(Setup(0, 0, 0, 0, 0, 16, 0), words(desc), words(params.block()),
                                  words(keys), words([image[a] for a in keys]), len(keys),
                                  words([0]), 0)
                values = DecapsValues()
                result = lib.dpk_model_decaps_values(ctypes.byref(job_input), ctypes.byref(values))
                checks.equal("decaps-values", result, 0, f"{what} result")
                message = ref.decode_message(params, codes, dk["seed_dk"], bad)
                if message is None:
                    continue
                digest = ref.hash_ek(params, ek)
                key_prime, theta = ref.hash_g(params, digest, message, bad["salt"])
                fields = {"hash_ek": digest, "sigma": dk["sigma"], "u": bad["u"], "v": bad["v"],
                          "salt": bad["salt"]}
                key_bar = ref.hash_fields(lay, "j", fields, params.dom_j, 32, params.mode("j"))
                _, valid = ref.decaps(params, codes, ek, dk, bad)
                seed_bytes, sigma_bytes = lay.seed_bytes, lay.sigma_length
                got = (bytes(values.key_prime), bytes(values.key_bar),
                       bytes(values.message)[:values.message_bytes], bytes(values.theta),
                       bytes(values.seed_dk)[:values.seed_bytes],
                       bytes(values.sigma)[:values.sigma_bytes],
                       bytes(values.seed_kem)[:values.seed_bytes], values.match)
                expected = (key_prime, key_bar, message, theta, dk["seed_dk"][:seed_bytes],
                            dk["sigma"][:sigma_bytes], dk["seed_kem"][:seed_bytes], int(valid))
                for index, label in enumerate(["K'", "K_bar", "m'", "theta'", "seed_dk", "sigma",
                                               "seed_KEM", "match"]):
                    checks.equal("decaps-values", got[index], expected[index], f"{what} {label}")

    # anything but a decapsulation is refused
    params, _ = next(iter(sets.values()))
    desc = descriptor(2, flags=0x18)
    job_input = Input(Setup(0, 0, 0, 0, 0, 16, 0), words(desc), words(params.block()), words([0]),
                      words([0]), 0, words([0]), 0)
    checks.equal("decaps-values", lib.dpk_model_decaps_values(ctypes.byref(job_input),
                                                              ctypes.byref(DecapsValues())),
                 1, "encapsulation descriptor refused")


def secret_words(share0, share1, spacer):
    """The entropy words that draw a secret as the two shares given."""
    count = (len(share0) + 7) // 8
    return (ref.bytes_to_words(share0.ljust(8 * count, b"\0")) + [spacer]
            + ref.bytes_to_words(share1.ljust(8 * count, b"\0")))


def check_known_answer(model, checks, sets, decodable=True):
    """Jobs with SUPPLIED against the reference, and against the same job with the same values
    drawn from entropy."""
    rng = random.Random(67)
    for name, (base, codes) in sets.items():
        for trial in range(3):
            params = layout_trial(rng, base, trial)
            lay = params.layout
            block = params.block()
            what = f"{name} layout {trial}"
            ctx = rng.randrange(16)
            index = rng.randrange(1 << 16)
            reseeds = entropy_words(rng, 24 + 24 * (trial % 2))

            # key generation, seed_KEM and sigma from the dk share buffers
            desc = descriptor(1, flags=SUPPLIED | trial % 3, tag=rng.getrandbits(32))
            kem = (rng_bytes(rng, lay.seed_bytes), rng_bytes(rng, lay.seed_bytes))
            sigma = (rng_bytes(rng, lay.sigma_length), rng_bytes(rng, lay.sigma_length))
            supplied = {"seed_kem": kem, "sigma": sigma}
            image = {}
            for share in range(2):
                image.update(buffer_words(lay, "dk", {"seed_kem": kem[share], "sigma": sigma[share]},
                                          rng, desc[3 + share]))
            result, output, writes = model.job(desc, block, reseeds, image=image, ctx=ctx,
                                               desc_index=index, ka=1)
            checks.equal("known-answer", result, 0, f"{what} keygen result")
            ek, dk, _ = ref.keygen(params, None, supplied)
            public, shares = split_writes(writes, checks)
            checks.equal("known-answer", public, {desc[2] + o: b for o, b in lay.place(ek).items()},
                         f"{what} keygen ek")
            checks.equal("known-answer", shares,
                         {(desc[3] + o, desc[4] + o): b for o, b in lay.place(dk).items()},
                         f"{what} keygen dk share xor")
            checks.equal("known-answer", list(output.cpl),
                         expected_record(desc, ST_OK, ctx, index, supplied=True),
                         f"{what} keygen record")
            checks.equal("known-answer", output.entropy_used, 24, f"{what} keygen entropy words")
            expected_sigma = ref.xor(*sigma) if not params.ks_std else dk["sigma"]
            checks.equal("known-answer", (dk["seed_kem"], dk["sigma"]),
                         (ref.xor(*kem), expected_sigma), f"{what} keygen dk holds the inputs")

            drawn = list(reseeds[:24]) + secret_words(*kem, rng.getrandbits(64))
            if not params.ks_std:
                drawn += secret_words(*sigma, rng.getrandbits(64))
            plain = descriptor(1, flags=trial % 3, tag=desc[0] >> 32)
            _, output, writes = model.job(plain, block, drawn, ctx=ctx, desc_index=index)
            checks.equal("known-answer", split_writes(writes), (public, shares),
                         f"{what} keygen equals the job that draws the same shares")
            checks.equal("known-answer", ref.keygen(params, drawn)[:2], (ek, dk),
                         f"{what} reference keygen equals the one that draws the same shares")

            missing = dict(image)
            del missing[(desc[4] + lay.offsets["seed_kem"]) & ~7]
            result, _, _ = model.job(desc, block, reseeds, image=missing, ka=1)
            checks.equal("known-answer", result, 2, f"{what} keygen without seed_KEM share 1")
            result, _, _ = model.job(desc, block, reseeds[:23], image=image, ka=1)
            checks.equal("known-answer", result, 3, f"{what} keygen with 23 entropy words")

            # encapsulation, m from the supplied share buffers and the salt from w8
            flags = SUPPLIED | [0x08, 0x18, 0x10][trial]
            desc = descriptor(2, flags=flags, tag=rng.getrandbits(32))
            message = (rng_bytes(rng, params.k), rng_bytes(rng, params.k))
            salt = rng_bytes(rng, lay.salt_bytes)
            image = buffer_words(lay, "ek", ek, rng, desc[2])
            for address, data in [(desc[3], message[0]), (desc[4], message[1]), (desc[8], salt)]:
                padded = data + rng_bytes(rng, -len(data) % 8)
                image.update({address + i: int.from_bytes(padded[i:i + 8], "little")
                              for i in range(0, len(padded), 8)})
            result, output, writes = model.job(desc, block, reseeds, image=image, ctx=ctx,
                                               desc_index=index, ka=1)
            checks.equal("known-answer", result, 0, f"{what} encaps result")
            ct, key = ref.encaps(params, codes, ek, None, {"m": message, "salt": salt})
            public, memory, port = key_outputs(output, writes, desc, checks)
            checks.equal("known-answer", public, {desc[5] + o: b for o, b in lay.place(ct).items()},
                         f"{what} ciphertext")
            checks.equal("known-answer", (memory, port),
                         (key if flags & 0x08 else None, key if flags & 0x10 else None),
                         f"{what} encaps K")
            checks.equal("known-answer", list(output.cpl),
                         expected_record(desc, ST_OK, ctx, index, supplied=True),
                         f"{what} encaps record")
            checks.equal("known-answer", output.entropy_used, 24, f"{what} encaps entropy words")

            drawn = (list(reseeds[:24]) + secret_words(*message, rng.getrandbits(64))
                     + ref.bytes_to_words(salt.ljust(-len(salt) % 8 + len(salt), b"\0")))
            plain = descriptor(2, flags=flags & ~SUPPLIED)
            _, output, writes = model.job(plain, block, drawn, image=image)
            checks.equal("known-answer", key_outputs(output, writes, plain, checks),
                         ({plain[5] + o: b for o, b in lay.place(ct).items()},
                          key if flags & 0x08 else None, key if flags & 0x10 else None),
                         f"{what} encaps equals the job that draws the same m and salt")
            checks.equal("known-answer", ref.encaps(params, codes, ek, drawn), (ct, key),
                         f"{what} reference encaps equals the one that draws the same m and salt")

            # the key generation's dk opens the ciphertext
            ddesc = descriptor(3, flags=0x10)
            mask = {field: rng_bytes(rng, len(value)) for field, value in dk.items()}
            dimage = buffer_words(lay, "ek", ek, rng, ddesc[2])
            dimage.update(buffer_words(lay, "ct", ct, rng, ddesc[5]))
            dimage.update(buffer_words(lay, "dk", mask, rng, ddesc[3]))
            dimage.update(buffer_words(lay, "dk", {f: ref.xor(mask[f], v) for f, v in dk.items()},
                                       rng, ddesc[4]))
            result, output, writes = model.job(ddesc, block, reseeds, image=dimage)
            checks.equal("known-answer", result, 0, f"{what} decaps result")
            expected_key, valid = ref.decaps(params, codes, ek, dk, ct)
            if decodable:
                checks.equal("known-answer", (valid, expected_key), (True, key),
                             f"{what} reference decaps returns the encaps key")
            checks.equal("known-answer", key_outputs(output, writes, ddesc, checks)[2], expected_key,
                         f"{what} decaps K")


def check_admission(model, checks, sets):
    params, _ = sets["hqc1"]
    good = params.block()
    rng = random.Random(61)
    entropy = entropy_words(rng, 64)
    ek, _, _ = ref.keygen(params, entropy)
    ek_image = buffer_words(params.layout, "ek", ek, rng, 0)

    def run(desc, param, window=None, cutoff=16, stream=entropy, ka=0):
        image = {desc[2] + a: w for a, w in ek_image.items()}
        image.update({desc[5] + 8 * i: 0 for i in range(2048)})
        image.update({desc[b] + 8 * i: 0 for b in (3, 4) for i in range(12)})
        image.update({desc[8] + 8 * i: 0 for i in range(2)})
        result, output, writes = model.job(desc, param, stream, image=image, window=window,
                                           cutoff=cutoff, ctx=3, desc_index=7, ka=ka)
        checks.equal("admission", result, 0, "model result")
        return (output.cpl[0] >> 32) & 0xFF, len(writes), output

    def desc_case(change, expected, what, opcode=1, flags=0, ka=0):
        desc = descriptor(opcode, flags)
        change(desc)
        status, count, output = run(desc, good, ka=ka)
        checks.equal("admission", status, expected, what)
        supplied = expected != ST_DESC and bool(flags & SUPPLIED)
        checks.equal("admission", output.cpl[0] >> 52 & 1, int(supplied), f"{what} record bit 52")
        if expected != ST_OK:
            checks.equal("admission", count, 0, f"{what} writes")
            checks.equal("admission", list(output.cpl),
                         expected_record(desc, expected, 3, 7, supplied), f"{what} record")

    def set_word(w, value):
        def change(desc):
            desc[w] = value
        return change

    def or_word(w, value):
        def change(desc):
            desc[w] |= value
        return change

    keep = set_word(8, 0)
    desc_case(keep, ST_OK, "valid keygen")
    desc_case(keep, ST_OK, "valid encaps with KEY_MEM", opcode=2, flags=0x08)
    desc_case(keep, ST_OK, "valid encaps with KEY_PORT and four lanes", opcode=2, flags=0x12)
    for opcode in [0, 4, 0xFF]:
        desc_case(keep, ST_DESC, f"opcode {opcode}", opcode=opcode, flags=0x08)
    desc_case(keep, ST_DESC, "LANES 3", flags=0x03)
    desc_case(keep, ST_DESC, "keygen with KEY_MEM", flags=0x08)
    desc_case(keep, ST_DESC, "keygen with KEY_PORT", flags=0x10)
    desc_case(keep, ST_DESC, "encaps without key output", opcode=2)
    desc_case(keep, ST_DESC, "decaps without key output", opcode=3)
    for bit in [5, 6, 7]:
        desc_case(keep, ST_DESC, f"flag bit {bit}", flags=1 << bit)
    desc_case(or_word(0, 1 << 16), ST_DESC, "w0 bit 16")
    desc_case(or_word(0, 1 << 31), ST_DESC, "w0 bit 31")
    for w in range(1, 9):
        desc_case(or_word(w, 1 << 32), ST_DESC, f"w{w} upper half")
        desc_case(or_word(w, 4), ST_DESC, f"w{w} misaligned")
    for w in range(9, 16):
        desc_case(set_word(w, 1 << (w * 3 % 64)), ST_DESC, f"w{w} nonzero")

    # known-answer descriptors, w8 being an address word whether it is used or not
    desc_case(set_word(8, 0xFFFF_FFF8), ST_OK, "keygen with an unused w8")
    desc_case(or_word(8, 1), ST_DESC, "w8 misaligned without SUPPLIED", opcode=2, flags=0x08)
    desc_case(or_word(8, 1 << 63), ST_DESC, "w8 bit 63", opcode=3, flags=0x10)
    for opcode, key in [(1, 0), (2, 0x08), (2, 0x10)]:
        desc_case(keep, ST_OK, f"opcode {opcode} with SUPPLIED and KA_CTRL bit set", opcode=opcode,
                  flags=SUPPLIED | key, ka=1)
        desc_case(keep, ST_DESC, f"opcode {opcode} with SUPPLIED and KA_CTRL bit clear",
                  opcode=opcode, flags=SUPPLIED | key)
        desc_case(or_word(8, 4), ST_DESC, f"opcode {opcode} with SUPPLIED and w8 misaligned",
                  opcode=opcode, flags=SUPPLIED | key, ka=1)
    for key in [0x08, 0x10, 0x18]:
        desc_case(keep, ST_DESC, f"decaps with SUPPLIED, flags {key:#x}", opcode=3,
                  flags=SUPPLIED | key, ka=1)
    desc_case(keep, ST_DESC, "decaps with SUPPLIED and KA_CTRL bit clear", opcode=3,
              flags=SUPPLIED | 0x08)
    desc_case(keep, ST_DESC, "keygen with SUPPLIED and KEY_MEM", flags=SUPPLIED | 0x08, ka=1)
    desc_case(keep, ST_DESC, "encaps with SUPPLIED and no key output", opcode=2, flags=SUPPLIED,
              ka=1)
    for bit in [6, 7]:
        desc_case(keep, ST_DESC, f"SUPPLIED with flag bit {bit}", flags=SUPPLIED | 1 << bit, ka=1)
    desc_case(keep, ST_OK, "KA_CTRL bit set without SUPPLIED", opcode=2, flags=0x08, ka=1)

    def param_case(change, expected, what, flags=0):
        param = list(good)
        change(param)
        desc = descriptor(1, flags)
        status, count, _ = run(desc, param)
        checks.equal("admission", status, expected, what)

    def field(word, lsb, width, value):
        def change(param):
            param[word] = param[word] & ~(((1 << width) - 1) << lsb) | value << lsb
        return change

    def p_or(word, value):
        def change(param):
            param[word] |= value
        return change

    param_case(lambda p: None, ST_OK, "valid parameters")
    param_case(field(0, 16, 8, 225), ST_PARAM, "omega 225")
    param_case(field(0, 16, 8, 224), ST_OK, "omega 224")
    param_case(field(0, 16, 8, 0), ST_PARAM, "omega 0")
    param_case(field(0, 24, 8, 171), ST_PARAM, "omega_r 171")
    param_case(field(0, 24, 8, 170), ST_OK, "omega_r 170")
    param_case(field(0, 24, 8, 0), ST_PARAM, "omega_r 0")
    param_case(field(0, 32, 16, params.l + 128), ST_PARAM, "l not n1 * 128 * rm_dup")
    param_case(field(1, 0, 24, params.n_mu + 1), ST_PARAM, "n_mu too large")
    param_case(field(1, 32, 24, params.threshold - 1), ST_PARAM, "threshold off by one")
    param_case(field(2, 8, 8, params.k + 1), ST_PARAM, "n1 - k not 2 delta")
    param_case(field(2, 24, 8, 0), ST_PARAM, "rm_dup 0")
    param_case(field(2, 32, 8, 0x1C), ST_PARAM, "field_poly bit 0 clear")
    param_case(field(4, 0, 8, 0), ST_PARAM, "g_0 zero")
    param_case(p_or(7, 1 << 48), ST_PARAM, "generator byte 2 delta")
    param_case(p_or(7, 1 << 56), ST_PARAM, "generator byte 63")
    param_case(p_or(7, 1 << 40), ST_OK, "generator byte 2 delta - 1")
    for word, bit in [(0, 48), (0, 63), (1, 24), (1, 31), (1, 56), (2, 46), (2, 47), (2, 52),
                      (2, 63), (3, 45), (3, 47), (3, 53), (3, 63), (12, 0), (15, 63)]:
        param_case(p_or(word, 1 << bit), ST_PARAM, f"reserved bit {bit} of w{word}")
    for bit in [48, 49, 50, 51]:
        param_case(p_or(2, 1 << bit), ST_OK, f"w2 bit {bit}")
    param_case(p_or(3, 0x1F << 40 | 0x1F << 48), ST_OK, "every hash_sha3 and hash_rate72 bit")
    param_case(lambda p: None, ST_OK, "HIDING with m 277", flags=0x04)

    # n range and the Barrett pair, with the smallest code (l = 384)
    tiny = sets["small"][0].block()
    for n, expected in [(63, ST_PARAM), (64, ST_PARAM), (383, ST_PARAM), (384, ST_OK),
                        (512, ST_PARAM), (1000, ST_OK), (65535, ST_OK)]:
        param = list(tiny)
        n_mu = (1 << 24) // n
        param[0] = param[0] & ~0xFFFF | n
        param[1] = n_mu | (n_mu * n & 0xFFFFFF) << 32
        param[12:16] = ref.Layout(n, 384).words()
        status, _, _ = run(descriptor(1), param)
        checks.equal("admission", status, expected, f"n {n}")
        if n == 1000:
            status, _, _ = run(descriptor(1, 0x04), param)
            checks.equal("admission", status, ST_OK, "HIDING with m 16")
    status, _, _ = run(descriptor(1, 0x04), tiny)
    checks.equal("admission", status, ST_PARAM, "HIDING with m 15")

    check_layout_rules(checks, params, lambda param, what, expected, opcode=1:
                       checks.equal("admission", run(descriptor(opcode, 0 if opcode == 1 else 0x08),
                                                     param)[0], expected, what))

    # windows
    desc = descriptor(2, 0x08)
    top = 0x10000 + 0x8000 * 8
    ek_bytes = 32 + 8 * params.m
    checks.equal("admission", run(desc, good, window=(0x10000, top))[0], ST_OK, "window holds all")
    checks.equal("admission", run(desc, good, window=(0x10000 + 0x8000, top))[0], ST_OK,
                 "window from the parameter block")
    checks.equal("admission", run(desc, good, window=(0x10000 + 0x8008, top))[0], ST_WINDOW,
                 "parameter block below the window")
    checks.equal("admission", run(desc, good, window=(0x18000, 0x18000 + 127))[0], ST_WINDOW,
                 "parameter block one byte past the end")
    tight = list(desc)
    tight[2] = top - ek_bytes
    checks.equal("admission", run(tight, good, window=(0x18000, top))[0], ST_OK, "ek ends at the window end")
    tight[2] = top - ek_bytes + 8
    checks.equal("admission", run(tight, good, window=(0x18000, top))[0], ST_WINDOW, "ek past the window end")
    # the window takes the buffer sizes of the layout, rounded up to whole words
    grown = params.block()
    grown[12:16] = ref.Layout(params.n, params.l, sizes={"ek": params.layout.sizes["ek"] + 8,
                                                         "dk": 201}).words()
    tight[2] = top - ek_bytes
    checks.equal("admission", run(tight, grown, window=(0x18000, top))[0], ST_WINDOW,
                 "ek of the layout's size past the window end")
    tight[2] = top - ek_bytes - 8
    checks.equal("admission", run(tight, grown, window=(0x18000, top))[0], ST_OK,
                 "ek of the layout's size at the window end")
    dk_keygen = descriptor(1)
    dk_keygen[4] = top - 200
    checks.equal("admission", run(dk_keygen, grown, window=(0x18000, top))[0], ST_WINDOW,
                 "dk of 201 bytes checked as 208")
    dk_keygen[4] = top - 208
    checks.equal("admission", run(dk_keygen, grown, window=(0x18000, top))[0], ST_OK,
                 "dk of 201 bytes ends at the window end")
    checks.equal("admission", run(desc, good, window=(0x18000, 0x10000 + 0x8000 * 6))[0], ST_WINDOW,
                 "K buffers outside")
    port = descriptor(2, 0x10)
    checks.equal("admission", run(port, good, window=(0x18000, 0x10000 + 0x8000 * 6))[0], ST_OK,
                 "K buffers outside but unused")
    keygen = descriptor(1)
    keygen[5] = 0xFFFF_FFF8
    checks.equal("admission", run(keygen, good, window=(0x18000, 0x10000 + 0x8000 * 5))[0], ST_OK,
                 "keygen ignores the ciphertext address")
    checks.equal("admission", run(desc, good, window=(top, 0x18000))[0], ST_WINDOW, "empty window")
    bad = list(desc)
    bad[3] |= 1 << 32
    checks.equal("admission", run(bad, good, window=(top, 0x18000))[0], ST_DESC, "DESC before WINDOW")
    broken = list(good)
    broken[15] = 1
    checks.equal("admission", run(desc, broken, window=(0x18008, top))[0], ST_WINDOW,
                 "parameter WINDOW before PARAM")
    checks.equal("admission", run(tight, broken, window=(0x18000, top))[0], ST_PARAM,
                 "PARAM before buffer WINDOW")

    # entropy health test
    stream = list(entropy)
    stream[6:22] = [stream[6]] * 16
    checks.equal("admission", run(keygen, good, stream=stream)[0], ST_ENTROPY, "run of 16")
    stream[21] ^= 1
    checks.equal("admission", run(keygen, good, stream=stream)[0], ST_OK, "run of 15")
    stream = list(entropy)
    stream[37] = stream[36]
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=2)[0], ST_ENTROPY,
                 "run from share 0 of sigma into its spacer")
    stream = list(entropy)
    stream[38] = stream[37]
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=2)[0], ST_ENTROPY,
                 "run from the spacer of sigma into its share 1")
    stream = list(entropy)
    stream[39] = stream[38]
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=2)[0], ST_ENTROPY,
                 "run inside share 1 of sigma")
    stream = list(entropy)
    stream[50] = stream[49]
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=1)[0], ST_ENTROPY,
                 "cutoff 1 acts as 2")
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=3)[0], ST_OK, "run of 2 at cutoff 3")
    stream = list(entropy)
    stream[2:4] = [7, 7]
    status, count, _ = run(desc, good, stream=stream, cutoff=0)
    checks.equal("admission", (status, count), (ST_ENTROPY, 0), "cutoff 0 during the reseed")

    # windows of the supplied buffers, 8 * ceil(k / 8) bytes of m shares and whole words of salt
    small = with_layout(sets["small"][0], stress_layout(960, 384))
    small_block = small.block()
    supplied = descriptor(2, SUPPLIED | 0x08)
    bottom, top = 0x10000 + 0x8000, 0x10000 + 0x8000 * 9
    for word, size in [(3, 8), (4, 8), (8, 16)]:
        edge = list(supplied)
        edge[word] = top - size
        checks.equal("admission", run(edge, small_block, window=(bottom, top), ka=1)[0], ST_OK,
                     f"supplied buffer w{word} of {size} bytes ends at the window end")
        edge[word] = top - size + 8
        status, _, output = run(edge, small_block, window=(bottom, top), ka=1)
        checks.equal("admission", (status, output.cpl[0] >> 52 & 1), (ST_WINDOW, 1),
                     f"supplied buffer w{word} one word past the window end")
    unused = descriptor(2, 0x08)
    unused[3], unused[4], unused[8] = top, top + 8, 0xFFFF_FFF8
    checks.equal("admission", run(unused, small_block, window=(bottom, top))[0], ST_OK,
                 "encaps without SUPPLIED ignores w3, w4 and w8")
    unused = descriptor(1, SUPPLIED)
    unused[5], unused[8] = top, 0xFFFF_FFF8
    checks.equal("admission", run(unused, small_block, window=(bottom, top), ka=1)[0], ST_OK,
                 "keygen with SUPPLIED ignores w5 and w8")
    unused[4] = top - 8 * ((small.layout.sizes["dk"] + 7) // 8) + 8
    checks.equal("admission", run(unused, small_block, window=(bottom, top), ka=1)[0], ST_WINDOW,
                 "keygen with SUPPLIED checks dk share 1")

    # record bit 52 whatever the status once DESC has passed
    for what, desc_flags, param, window, stream, expected in [
            ("PARAM", SUPPLIED, [good[0] | 1 << 63] + good[1:], None, entropy, ST_PARAM),
            ("parameter block WINDOW", SUPPLIED, good, (top, top + 0x1000), entropy, ST_WINDOW),
            ("ENTROPY in the reseed words", SUPPLIED, good, None,
             entropy[:5] + [entropy[5]] * 16 + entropy[21:], ST_ENTROPY),
            ("ENTROPY after the reseed words", SUPPLIED, good, None,
             entropy[:30] + [entropy[30]] * 16, ST_ENTROPY),
            ("OK without SUPPLIED", 0, good, None, entropy, ST_OK)]:
        status, count, output = run(descriptor(1, desc_flags), param, window=window, stream=stream,
                                    ka=1)
        checks.equal("admission", (status, output.cpl[0] >> 52 & 1),
                     (expected, int(bool(desc_flags))), f"record bit 52 with {what}")
        if expected != ST_OK:
            checks.equal("admission", count, 0, f"record bit 52 with {what} writes")

    # sigma_bytes up to 32, its field as long as the buffer layout places it
    for sigma_bytes, expected in [(1, ST_OK), (32, ST_OK), (33, ST_PARAM), (63, ST_PARAM)]:
        # room for 64 bytes of sigma, so that only the length rule can fail
        layout = ref.Layout(params.n, params.l, offsets={"seed_kem": 100}, sizes={"dk": 132})
        words = params.block()
        words[12:16] = layout.words()
        words[2] = words[2] & ~(0x3F << 40) | sigma_bytes << 40
        checks.equal("admission", run(descriptor(1), words)[0], expected, f"sigma_bytes {sigma_bytes}")
    for sigma_bytes, gap, expected in [(16, 0, ST_OK), (17, 0, ST_PARAM), (24, 8, ST_OK),
                                       (25, 8, ST_PARAM)]:
        # sigma before seed_KEM at the conformant offsets of HQC-1
        layout = ref.Layout(params.n, params.l, offsets={"sigma": 32, "seed_kem": 48 + gap},
                            sizes={"dk": 80 + gap}, sigma_bytes=16)
        words = params.block()
        words[12:16] = layout.words()
        words[2] = words[2] & ~(0x3F << 40) | sigma_bytes << 40
        checks.equal("admission", run(descriptor(1), words)[0], expected,
                     f"sigma of {sigma_bytes} bytes with {16 + gap} bytes before seed_KEM")
    layout = ref.Layout(params.n, params.l, seed_bytes=8, offsets={"seed_kem": 16, "sigma": 24},
                        sizes={"dk": 40})
    words = params.block()
    words[12:16] = layout.words()
    checks.equal("admission", run(descriptor(1), words)[0], ST_OK,
                 "sigma_bytes 0 takes seed_bytes")
    words[2] |= 17 << 40
    checks.equal("admission", run(descriptor(1), words)[0], ST_PARAM,
                 "sigma of 17 bytes past the end of dk")

    # model errors
    result, _, _ = model.job(keygen, good, entropy[:39])
    checks.equal("admission", result, 3, "short entropy stream")
    result, _, _ = model.job(desc, good, entropy)
    checks.equal("admission", result, 2, "ek missing from the image")
    result, _, _ = model.job(keygen, good, entropy, capacity=10)
    checks.equal("admission", result, 4, "write list too small")


def check_layout_rules(checks, params, case):
    """PARAM rules of w12 to w15, each near its limit on both sides."""
    n, l = params.n, params.l

    def block(layout):
        words = params.block()
        words[12:16] = layout.words()
        return words

    def layout(**kwargs):
        return ref.Layout(n, l, **kwargs)

    case(block(layout()), "default layout", ST_OK)
    case(params.block(), "default layout from the parameter set", ST_OK)
    for opcode in (2, 3):
        case(block(layout(sizes={"ct": 16385}, offsets={"salt": 16385 - 16})),
             f"ciphertext of 16,385 bytes, opcode {opcode}", ST_PARAM, opcode)
    case(block(layout(sizes={"ct": 16385}, offsets={"salt": 16385 - 16})),
         "ciphertext of 16,385 bytes in a keygen", ST_PARAM)
    case(block(layout(sizes={"ct": 16384}, offsets={"salt": 16384 - 16})),
         "ciphertext of 16,384 bytes", ST_OK)
    # fields 64 bytes apart, so that only the length rule can fail
    spaced = layout(offsets={"s": 64, "sigma": 64, "seed_kem": 128},
                    sizes={"ek": 64 + params.layout.s_bytes, "dk": 192})
    for seed_bytes, expected in [(0, ST_PARAM), (1, ST_OK), (32, ST_OK), (33, ST_PARAM),
                                 (63, ST_PARAM)]:
        words = block(spaced)
        words[13] = words[13] & ~(0x3F << 48) | seed_bytes << 48
        case(words, f"seed_bytes {seed_bytes}", expected)
    for salt_bytes, expected in [(0, ST_PARAM), (1, ST_OK), (16, ST_OK), (17, ST_PARAM),
                                 (31, ST_PARAM)]:
        words = block(layout(salt_bytes=max(min(salt_bytes, 16), 1)))
        words[13] = words[13] & ~(0x1F << 56) | salt_bytes << 56
        if salt_bytes > 16:
            words[15] = words[15] & ~(0xFFFF << 48) | (params.layout.s_bytes + params.layout.v_bytes
                                                       + salt_bytes) << 48
        case(words, f"salt_bytes {salt_bytes}", expected)

    # every field as the last one of its buffer, ending at the buffer end and one byte past it
    buffers = {"ek": ["seed_ek", "s"], "dk": ["seed_dk", "sigma", "seed_kem"],
               "ct": ["u", "v", "salt"]}
    probe = layout(seed_bytes=19, salt_bytes=9)
    for buffer, names in buffers.items():
        for last in names:
            order = [name for name in names if name != last] + [last]
            offsets, offset = {}, 1
            for name in order:
                offsets[name] = offset
                offset += probe.length(name)
            for size, expected in [(offset, ST_OK), (offset - 1, ST_PARAM)]:
                case(block(layout(seed_bytes=19, salt_bytes=9, offsets=offsets,
                                  sizes={buffer: size})),
                     f"{last} ends {offset - size} bytes past {buffer}", expected)
        # each pair of fields touching, then overlapping by one byte
        for first_name in names:
            for second in names:
                if first_name == second:
                    continue
                rest = [name for name in names if name not in (first_name, second)]
                offsets, offset = {}, 3
                for name in [first_name, second] + rest:
                    offsets[name] = offset
                    offset += probe.length(name) + 2
                offsets[second] = offsets[first_name] + probe.length(first_name)
                case(block(layout(seed_bytes=19, salt_bytes=9, offsets=offsets,
                                  sizes={buffer: offset})),
                     f"{second} right after {first_name}", ST_OK)
                offsets[second] -= 1
                case(block(layout(seed_bytes=19, salt_bytes=9, offsets=offsets,
                                  sizes={buffer: offset})),
                     f"{second} overlapping {first_name} by one byte", ST_PARAM)
    # offsets near the top of the 16-bit range must not wrap
    case(block(layout(offsets={"seed_ek": 65535}, sizes={"ek": 65535})), "seed_ek at 65535",
         ST_PARAM)
    case(block(layout(offsets={"seed_ek": 65503}, sizes={"ek": 65535})), "seed_ek ending at 65535",
         ST_OK)

    # hash orders
    def order_case(shift, value, what, expected):
        words = block(layout())
        words[12] = words[12] & ~(0xFFFF << shift) | value << shift
        case(words, what, expected)

    order_case(0, 0o01 | 1 << 15, "H order (s, seed_ek), domain first", ST_OK)
    order_case(0, 0o00, "H order (seed_ek, seed_ek)", ST_PARAM)
    order_case(0, 0o11, "H order (s, s)", ST_PARAM)
    order_case(0, 0o21, "H order with code 2", ST_PARAM)
    order_case(0, 0o110, "H order with unused position 2 nonzero", ST_PARAM)
    order_case(0, 0o40010, "H order with unused position 4 nonzero", ST_PARAM)
    for perm in itertools.permutations(range(3)):
        value = perm[0] | perm[1] << 3 | perm[2] << 6
        order_case(16, value, f"G order {perm}", ST_OK)
    order_case(16, 0o010, "G order (0, 1, 0)", ST_PARAM)
    order_case(16, 0o310, "G order with code 3", ST_PARAM)
    order_case(16, 0o1210, "G order with unused position 3 nonzero", ST_PARAM)
    order_case(32, 0o01234 | 1 << 15, "J order reversed, domain first", ST_OK)
    order_case(32, 0o43210 & ~0o7000 | 0o2000, "J order (0, 1, 2, 2, 4)", ST_PARAM)
    order_case(32, 0o53210, "J order with code 5", ST_PARAM)
    order_case(32, 0o73210, "J order with code 7", ST_PARAM)

    # reserved bits of w12 and w13
    for word, bit in [(12, 50), (12, 55), (12, 63), (13, 54), (13, 55), (13, 61), (13, 63)]:
        words = block(layout())
        words[word] |= 1 << bit
        case(words, f"reserved bit {bit} of w{word}", ST_PARAM)
    for bit, what in [(48, "I"), (49, "XOF")]:
        words = block(layout())
        words[12] |= 1 << bit
        case(words, f"domain byte first for {what}", ST_OK)


def write_dpi_cases(path, sets):
    """Jobs for the testbench that runs the model over DPI, with the expected results taken from the
    Python reference. Share buffers are expected as share 0 xor share 1 at the share-0 address."""
    rng = random.Random(71)
    lines = []

    def case(name, desc, params, entropy, image, writes, record, keys, ctx=0, index=0,
             window=(0, 0xFFFF_FFF8), ka=None):
        lines.append(name)
        lines.append(f"ctx {ctx} {index}")
        lines.append(f"window {window[0]:x} {window[1]:x} 16")
        if ka is not None:
            lines.append(f"ka {ka}")
        lines.extend([f"desc {i} {w:x}" for i, w in enumerate(desc)])
        lines.extend([f"param {i} {w:x}" for i, w in enumerate(params.block())])
        lines.extend([f"image {a:x} {d:x}" for a, d in image.items()])
        lines.extend([f"entropy {w:x}" for w in entropy])
        lines.extend([f"write {a:x} {d:x} {s:x}" for a, (d, s) in writes.items()])
        lines.append(f"cpl {record[0]:x} {record[1]:x}")
        key_words = ref.bytes_to_words(keys) if keys else [0] * 4
        lines.append(f"keys {2 if keys else 0} " + " ".join(f"{w:x}" for w in key_words + [0] * 4))
        lines.append("end")

    def word_writes(placed):
        """Byte map to 8-byte aligned words with strobes."""
        out = {}
        for addr, byte in placed.items():
            data, strb = out.get(addr & ~7, (0, 0))
            out[addr & ~7] = (data | byte << (8 * (addr & 7)), strb | 1 << (addr & 7))
        return out

    params, codes = sets["hqc1"]
    desc = descriptor(1, tag=0xA5A5_0001)
    lay = params.layout
    entropy = entropy_words(rng, 24 + 4 * ((lay.seed_bytes + 7) // 8) + 2)
    ek, dk, _ = ref.keygen(params, entropy)
    writes = word_writes({desc[2] + o: b for o, b in lay.place(ek).items()})
    writes.update(word_writes({desc[3] + o: b for o, b in lay.place(dk).items()}))
    case("keygen", desc, params, entropy, {}, writes, expected_record(desc, ST_OK, 5, 3), None,
         ctx=5, index=3, window=(0x10000, 0x10000 + 0x8000 * 8))

    params, codes = sets["small"]
    params = with_layout(params, stress_layout(params.n, params.l))
    lay = params.layout
    desc = descriptor(1, tag=0xA5A5_0005)
    entropy = entropy_words(rng, 24 + 4 * ((lay.seed_bytes + 7) // 8) + 2)
    ek, dk, _ = ref.keygen(params, entropy)
    writes = word_writes({desc[2] + o: b for o, b in lay.place(ek).items()})
    writes.update(word_writes({desc[3] + o: b for o, b in lay.place(dk).items()}))
    case("keygen-layout", desc, params, entropy, {}, writes, expected_record(desc, ST_OK, 2, 1),
         None, ctx=2, index=1)

    desc = descriptor(2, flags=0x18, tag=0xA5A5_0002)
    image = buffer_words(lay, "ek", ek, rng, desc[2])
    draws = entropy_words(rng, 24 + 3 + 2)
    ct, key = ref.encaps(params, codes, ek, draws)
    writes = word_writes({desc[5] + o: b for o, b in lay.place(ct).items()})
    writes.update(word_writes({desc[6] + i: b for i, b in enumerate(key)}))
    case("encaps", desc, params, draws, image, writes, expected_record(desc, ST_OK, 9, 0), key, ctx=9)

    desc = descriptor(3, flags=0x10, tag=0xA5A5_0003)
    bad = dict(ct)
    bad["u"] = bytes([ct["u"][0] ^ 1]) + ct["u"][1:]
    mask = {field: rng_bytes(rng, len(value)) for field, value in dk.items()}
    other = {field: ref.xor(mask[field], value) for field, value in dk.items()}
    image = buffer_words(lay, "ek", ek, rng, desc[2])
    image.update(buffer_words(lay, "ct", bad, rng, desc[5]))
    image.update(buffer_words(lay, "dk", mask, rng, desc[3]))
    image.update(buffer_words(lay, "dk", other, rng, desc[4]))
    key, valid = ref.decaps(params, codes, ek, dk, bad)
    assert not valid
    case("decaps", desc, params, entropy_words(rng, 24), image, {}, expected_record(desc, ST_OK, 15, 65535),
         key, ctx=15, index=65535)

    desc = descriptor(2, flags=0x08, tag=0xA5A5_0004)
    case("window", desc, params, entropy_words(rng, 28), {}, {},
         expected_record(desc, ST_WINDOW, 1, 2), None, ctx=1, index=2, window=(0x18000, 0x30000))

    # known-answer jobs at the conformant HQC-1 block
    params, codes = sets["hqc1std"]
    lay = params.layout
    desc = descriptor(1, flags=SUPPLIED | 0x01, tag=0xA5A5_0011)
    kem = (rng_bytes(rng, 32), rng_bytes(rng, 32))
    image = {}
    for share in range(2):
        image.update(buffer_words(lay, "dk", {"seed_kem": kem[share], "sigma": bytes(16)}, rng,
                                  desc[3 + share]))
    ek, dk, _ = ref.keygen(params, None, {"seed_kem": kem})
    writes = word_writes({desc[2] + o: b for o, b in lay.place(ek).items()})
    writes.update(word_writes({desc[3] + o: b for o, b in lay.place(dk).items()}))
    case("keygen-ka", desc, params, entropy_words(rng, 48), image, writes,
         expected_record(desc, ST_OK, 4, 6, supplied=True), None, ctx=4, index=6, ka=1)

    desc = descriptor(2, flags=SUPPLIED | 0x18, tag=0xA5A5_0012)
    message = (rng_bytes(rng, params.k), rng_bytes(rng, params.k))
    salt = rng_bytes(rng, 16)
    image = buffer_words(lay, "ek", ek, rng, desc[2])
    for address, data in [(desc[3], message[0]), (desc[4], message[1]), (desc[8], salt)]:
        image.update({address + i: int.from_bytes(data[i:i + 8], "little")
                      for i in range(0, len(data), 8)})
    ct, key = ref.encaps(params, codes, ek, None, {"m": message, "salt": salt})
    writes = word_writes({desc[5] + o: b for o, b in lay.place(ct).items()})
    writes.update(word_writes({desc[6] + i: b for i, b in enumerate(key)}))
    case("encaps-ka", desc, params, entropy_words(rng, 24), image, writes,
         expected_record(desc, ST_OK, 11, 9, supplied=True), key, ctx=11, index=9, ka=1)

    desc = descriptor(1, flags=SUPPLIED, tag=0xA5A5_0013)
    case("desc-ka", desc, params, entropy_words(rng, 24), {}, {},
         expected_record(desc, ST_DESC, 6, 0), None, ctx=6)

    desc = descriptor(3, flags=SUPPLIED | 0x10, tag=0xA5A5_0014)
    case("decaps-ka", desc, params, entropy_words(rng, 24), {}, {},
         expected_record(desc, ST_DESC, 6, 1), None, ctx=6, index=1, ka=1)

    desc = descriptor(2, flags=SUPPLIED | 0x10, tag=0xA5A5_0015)
    case("window-ka", desc, params, entropy_words(rng, 24), {}, {},
         expected_record(desc, ST_WINDOW, 7, 2, supplied=True), None, ctx=7, index=2,
         window=(0x18000, desc[8]), ka=1)

    pathlib.Path(path).write_text("\n".join(lines) + "\n")


SECTIONS = ["shake", "sponge", "ring", "codes", "samplers", "keygen", "kem", "twin", "known-answer",
            "admission", "writes", "decaps-values"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--dpi-cases", help="write the jobs of the DPI testbench here")
    args = parser.parse_args()

    model = Model(args.lib)
    checks = Checks()
    sets = parameter_sets()
    check_shake(model, checks)
    check_sponge(model, checks)
    check_ring(model, checks)
    check_codes(model, checks, sets)
    check_samplers(model, checks)
    check_keygen(model, checks, sets)
    check_kem(model, checks, sets)
    extra = random_sets(6, 83)
    check_keygen(model, checks, extra)
    check_kem(model, checks, extra, decodable=False)
    mixed = random_sets(6, 89, new_fields=True)
    check_keygen(model, checks, mixed)
    check_kem(model, checks, mixed, decodable=False)
    check_twin(model, checks, sets)
    check_decaps_values(model, checks, sets)
    check_decaps_values(model, checks, mixed)
    check_known_answer(model, checks, sets)
    check_known_answer(model, checks, mixed, decodable=False)
    check_admission(model, checks, sets)
    if args.dpi_cases:
        write_dpi_cases(args.dpi_cases, sets)
    if not checks.summary(SECTIONS):
        print(f"model self-test failed with {checks.failures} mismatches")
        return 1
    print("PASS model self-test")
    return 0


if __name__ == "__main__":
    sys.exit(main())
