#!/usr/bin/env python3
import argparse
import ctypes
import hashlib
import pathlib
import random
import sys

import numpy as np

import hqc_ref as ref

U64 = ctypes.c_uint64
U32 = ctypes.c_uint32

ST_OK, ST_DESC, ST_PARAM, ST_WINDOW, ST_ENTROPY = 0, 1, 2, 3, 5
PUBLIC, SHARE0, SHARE1 = 0, 1, 2


class Setup(ctypes.Structure):
    _fields_ = [("ctx", U32), ("desc_index", U32), ("window_valid", U32), ("win_base", U32),
                ("win_end", U32), ("entropy_cutoff", U32)]


class Write(ctypes.Structure):
    _fields_ = [("addr", U64), ("data", U64), ("kind", U32), ("partner", U32)]


class Input(ctypes.Structure):
    _fields_ = [("setup", Setup), ("desc", ctypes.POINTER(U64)), ("param", ctypes.POINTER(U64)),
                ("image_addr", ctypes.POINTER(U64)), ("image_data", ctypes.POINTER(U64)),
                ("image_count", ctypes.c_size_t), ("entropy", ctypes.POINTER(U64)),
                ("entropy_count", ctypes.c_size_t)]


class Output(ctypes.Structure):
    _fields_ = [("writes", ctypes.POINTER(Write)), ("write_capacity", ctypes.c_size_t),
                ("write_count", ctypes.c_size_t), ("cpl", U64 * 2), ("key", (U64 * 4) * 2),
                ("key_beats", U32), ("entropy_used", U32), ("decaps_match", U32)]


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
        self.lib.dpk_hash.argtypes = [ctypes.c_char_p, ctypes.c_size_t, ctypes.c_uint8,
                                      ctypes.c_void_p, ctypes.c_size_t]
        self.lib.dpk_model_check_desc.restype = U32
        self.lib.dpk_model_check_param.restype = U32

    def hash(self, data, domain, length):
        out = ctypes.create_string_buffer(max(length, 1))
        self.lib.dpk_hash(bytes(data), len(data), domain, out, length)
        return out.raw[:length]

    def mul_sparse(self, dense_words, support, n):
        m = ref.words_of(n)
        out = (U64 * m)()
        self.lib.dpk_ring_mul_sparse(out, words(dense_words), (U32 * len(support))(*support),
                                     U32(len(support)), U32(n))
        return list(out)

    def fixed_weight_rejection(self, seed, domain, n, threshold, omega):
        y, x = (U32 * omega)(), (U32 * omega)()
        self.lib.dpk_sample_fixed_weight_rej(bytes(seed), ctypes.c_uint8(domain), U32(n),
                                             U32(threshold), U32(omega), y, x)
        return (list(y), list(x))

    def fixed_weight(self, seed, domain, n, omega_r):
        vectors = [(U32 * omega_r)() for _ in range(3)]
        self.lib.dpk_sample_fixed_weight(bytes(seed), ctypes.c_uint8(domain), U32(n), U32(omega_r),
                                         *vectors)
        return [list(v) for v in vectors]

    def sample_vect(self, seed, domain, n):
        out = (U64 * ref.words_of(n))()
        self.lib.dpk_sample_vect(bytes(seed), ctypes.c_uint8(domain), U32(n), out)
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
            capacity=8192):
        image = image or {}
        setup = Setup(ctx, desc_index, 1 if window else 0, window[0] if window else 0,
                      window[1] if window else 0, cutoff)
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
    return sets


PRIMITIVE_POLYS = [0x1D, 0x2B, 0x2D, 0x4D, 0x5F, 0x63, 0x65, 0x69, 0x71, 0x87, 0x8D, 0xA9, 0xC3, 0xCF,
                   0xE7, 0xF5]


def random_sets(count, seed):
    """Valid parameter blocks of random shape, with odd message lengths and domain bytes."""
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
        sets[f"random{len(sets)}"] = (params, codes)
    return sets


def descriptor(opcode, flags=0, tag=0x1234_5678, base=0x10000):
    desc = [0] * 16
    desc[0] = opcode | flags << 8 | tag << 32
    for w in range(1, 8):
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
        for trial in range(3):
            seed = rng_bytes(rng, 32)
            domain = rng.getrandbits(8)
            limit = threshold if trial < 2 else threshold // 7
            got = model.fixed_weight_rejection(seed, domain, n, limit, omega)
            expected = ref.fixed_weight_rejection(seed, domain, n, limit, omega)
            checks.equal("samplers", got, expected, f"rejection n {n} threshold {limit}")
            # a threshold equal to the first value must reject it
            first = int.from_bytes(hashlib.shake_256(seed + bytes([domain])).digest(3), "little")
            if trial == 0 and first > 0:
                got = model.fixed_weight_rejection(seed, domain, n, first, omega)
                expected = ref.fixed_weight_rejection(seed, domain, n, first, omega)
                checks.equal("samplers", got, expected, f"rejection n {n} at the threshold")
            got = model.fixed_weight(seed, domain, n, omega_r)
            checks.equal("samplers", got, ref.fixed_weight(seed, domain, n, omega_r),
                         f"fixed weight n {n} omega_r {omega_r}")
            got = model.sample_vect(seed, domain, n)
            checks.equal("samplers", got, ref.bits_to_words(ref.sample_vect(seed, domain, n),
                                                            ref.words_of(n)), f"vector n {n}")


def split_writes(writes):
    public, shares = {}, {}
    for write in writes:
        if write.kind == PUBLIC:
            public[write.addr] = write.data
        elif write.kind == SHARE0:
            partner = writes[write.partner]
            shares[(write.addr, partner.addr)] = write.data ^ partner.data
    return public, shares


def expected_record(desc, status, ctx, index):
    return [(desc[0] >> 32) | status << 32 | (desc[0] & 0xFF) << 40 | ctx << 48, index << 32]


def check_keygen(model, checks, sets):
    rng = random.Random(41)
    for name, (params, _) in sets.items():
        for trial in range(2):
            ctx = rng.randrange(16)
            index = rng.randrange(1 << 16)
            desc = descriptor(1, flags=trial, tag=rng.getrandbits(32))
            entropy = entropy_words(rng, 40 + 24 * trial)
            result, output, writes = model.job(desc, params.block(), entropy, ctx=ctx, desc_index=index)
            checks.equal("keygen", result, 0, f"{name} model result")
            ek, dk = ref.keygen(params, entropy)
            public, shares = split_writes(writes)
            expected_public = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
            expected_shares = {(desc[3] + 8 * i, desc[4] + 8 * i): w for i, w in enumerate(dk)}
            checks.equal("keygen", public, expected_public, f"{name} ek")
            checks.equal("keygen", shares, expected_shares, f"{name} dk share xor")
            checks.equal("keygen", len(writes), len(ek) + 2 * len(dk), f"{name} write count")
            checks.equal("keygen", list(output.cpl), expected_record(desc, ST_OK, ctx, index),
                         f"{name} record")
            checks.equal("keygen", output.key_beats, 0, f"{name} key beats")
            checks.equal("keygen", output.entropy_used, 40, f"{name} entropy words")


def key_outputs(output, writes, desc):
    public, shares = split_writes(writes)
    memory = [shares.get((desc[6] + 8 * i, desc[7] + 8 * i)) for i in range(4)]
    port = [output.key[0][i] ^ output.key[1][i] for i in range(4)] if output.key_beats == 2 else None
    return public, memory, port


def check_kem(model, checks, sets, decodable=True):
    rng = random.Random(53)
    for name, (params, codes) in sets.items():
        entropy = entropy_words(rng, 40)
        ek, dk = ref.keygen(params, entropy)
        for trial in range(2):
            flags = [0x08, 0x18, 0x10][trial + (name == "small")]
            desc = descriptor(2, flags=flags)
            image = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
            if trial == 1:
                # bits above n of s enter H(ek) but not the products
                image[desc[2] + 8 * (4 + params.m - 1)] |= 1 << 63
            ek_read = [image[desc[2] + 8 * i] for i in range(len(ek))]
            draws = entropy_words(rng, 24 + 2 * ((params.k + 7) // 8) + 2)
            result, output, writes = model.job(desc, params.block(), draws, image=image)
            checks.equal("kem", result, 0, f"{name} encaps result")
            ct, key = ref.encaps(params, codes, ek_read, draws)
            key_words = ref.bytes_to_words(key)
            public, memory, port = key_outputs(output, writes, desc)
            checks.equal("kem", public, {desc[5] + 8 * i: w for i, w in enumerate(ct)},
                         f"{name} ciphertext")
            checks.equal("kem", memory, key_words if flags & 0x08 else [None] * 4, f"{name} K buffers")
            checks.equal("kem", port, key_words if flags & 0x10 else None, f"{name} K port")
            checks.equal("kem", list(output.cpl), expected_record(desc, ST_OK, 0, 0), f"{name} record")
            checks.equal("kem", output.entropy_used, len(draws), f"{name} entropy words")

            # decapsulation of the same ciphertext and of tampered ones
            for tamper in ["none", "u", "v", "salt", "u above n"]:
                bad = list(ct)
                if tamper == "u":
                    bad[0 if trial == 0 else params.m - 1] ^= 1
                elif tamper == "v":
                    bad[params.m if trial == 0 else params.m + params.lw - 1] ^= 1 << 63
                elif tamper == "salt":
                    bad[-1] ^= 1 << 40
                elif tamper == "u above n":
                    if params.n % 64 == 0:
                        continue
                    bad[params.m - 1] |= 1 << 63
                ddesc = descriptor(3, flags=flags, tag=0xDEC0)
                mask = entropy_words(rng, 12)
                dimage = dict(image)
                dimage.update({ddesc[5] + 8 * i: w for i, w in enumerate(bad)})
                dimage.update({ddesc[3] + 8 * i: mask[i] for i in range(12)})
                dimage.update({ddesc[4] + 8 * i: mask[i] ^ dk[i] for i in range(12)})
                dimage.update({ddesc[2] + 8 * i: w for i, w in enumerate(ek_read)})
                result, output, writes = model.job(ddesc, params.block(), entropy_words(rng, 24),
                                                   image=dimage)
                checks.equal("kem", result, 0, f"{name} decaps result")
                expected_key, valid = ref.decaps(params, codes, ek_read, dk, bad)
                # random shapes may carry more noise than their code corrects
                if decodable or tamper != "none":
                    checks.equal("kem", valid, tamper == "none", f"{name} reference verdict {tamper}")
                checks.equal("kem", output.decaps_match, int(valid), f"{name} decaps verdict {tamper}")
                key_words = ref.bytes_to_words(expected_key)
                public, memory, port = key_outputs(output, writes, ddesc)
                checks.equal("kem", public, {}, f"{name} decaps public writes")
                checks.equal("kem", memory, key_words if flags & 0x08 else [None] * 4,
                             f"{name} decaps K buffers {tamper}")
                checks.equal("kem", port, key_words if flags & 0x10 else None,
                             f"{name} decaps K port {tamper}")
                if tamper == "none" and decodable:
                    checks.equal("kem", expected_key, key, f"{name} decaps returns the encaps key")


def check_admission(model, checks, sets):
    params, _ = sets["hqc1"]
    good = params.block()
    rng = random.Random(61)
    entropy = entropy_words(rng, 64)
    ek, _ = ref.keygen(params, entropy)

    def run(desc, param, window=None, cutoff=16, stream=entropy):
        image = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
        image.update({desc[5] + 8 * i: 0 for i in range(params.m + params.lw + 2)})
        image.update({desc[b] + 8 * i: 0 for b in (3, 4) for i in range(12)})
        result, output, writes = model.job(desc, param, stream, image=image, window=window,
                                           cutoff=cutoff, ctx=3, desc_index=7)
        checks.equal("admission", result, 0, "model result")
        return (output.cpl[0] >> 32) & 0xFF, len(writes), output

    def desc_case(change, expected, what, opcode=1, flags=0):
        desc = descriptor(opcode, flags)
        change(desc)
        status, count, output = run(desc, good)
        checks.equal("admission", status, expected, what)
        if expected != ST_OK:
            checks.equal("admission", count, 0, f"{what} writes")
            checks.equal("admission", list(output.cpl), expected_record(desc, expected, 3, 7),
                         f"{what} record")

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
    for w in range(1, 8):
        desc_case(or_word(w, 1 << 32), ST_DESC, f"w{w} upper half")
        desc_case(or_word(w, 4), ST_DESC, f"w{w} misaligned")
    for w in range(8, 16):
        desc_case(set_word(w, 1 << (w * 3 % 64)), ST_DESC, f"w{w} nonzero")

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
    param_case(field(0, 24, 8, 150), ST_PARAM, "omega_r 150")
    param_case(field(0, 24, 8, 149), ST_OK, "omega_r 149")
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
    for word, bit in [(0, 48), (0, 63), (1, 24), (1, 31), (1, 56), (2, 40), (3, 40), (3, 63),
                      (12, 0), (15, 63)]:
        param_case(p_or(word, 1 << bit), ST_PARAM, f"reserved bit {bit} of w{word}")
    param_case(lambda p: None, ST_OK, "HIDING with m 277", flags=0x04)

    # n range and the Barrett pair, with the smallest code (l = 384)
    tiny = sets["small"][0].block()
    for n, expected in [(63, ST_PARAM), (64, ST_PARAM), (383, ST_PARAM), (384, ST_OK),
                        (512, ST_PARAM), (1000, ST_OK), (65535, ST_OK)]:
        param = list(tiny)
        n_mu = (1 << 24) // n
        param[0] = param[0] & ~0xFFFF | n
        param[1] = n_mu | (n_mu * n & 0xFFFFFF) << 32
        status, _, _ = run(descriptor(1), param)
        checks.equal("admission", status, expected, f"n {n}")
        if n == 1000:
            status, _, _ = run(descriptor(1, 0x04), param)
            checks.equal("admission", status, ST_OK, "HIDING with m 16")
    status, _, _ = run(descriptor(1, 0x04), tiny)
    checks.equal("admission", status, ST_PARAM, "HIDING with m 15")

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
    stream[36] = stream[35]
    checks.equal("admission", run(keygen, good, stream=stream, cutoff=2)[0], ST_OK,
                 "no run across the share domains of sigma")
    stream = list(entropy)
    stream[37] = stream[36]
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

    # model errors
    result, _, _ = model.job(keygen, good, entropy[:39])
    checks.equal("admission", result, 3, "short entropy stream")
    result, _, _ = model.job(desc, good, entropy)
    checks.equal("admission", result, 2, "ek missing from the image")
    result, _, _ = model.job(keygen, good, entropy, capacity=10)
    checks.equal("admission", result, 4, "write list too small")


def write_dpi_cases(path, sets):
    """Jobs for the testbench that runs the model over DPI, with the expected results taken from the
    Python reference. Share buffers are expected as share 0 xor share 1 at the share-0 address."""
    rng = random.Random(71)
    lines = []

    def case(name, desc, params, entropy, image, writes, record, keys, ctx=0, index=0,
             window=(0, 0xFFFF_FFF8)):
        lines.append(name)
        lines.append(f"ctx {ctx} {index}")
        lines.append(f"window {window[0]:x} {window[1]:x} 16")
        lines.extend([f"desc {i} {w:x}" for i, w in enumerate(desc)])
        lines.extend([f"param {i} {w:x}" for i, w in enumerate(params.block())])
        lines.extend([f"image {a:x} {d:x}" for a, d in image.items()])
        lines.extend([f"entropy {w:x}" for w in entropy])
        lines.extend([f"write {a:x} {d:x}" for a, d in writes.items()])
        lines.append(f"cpl {record[0]:x} {record[1]:x}")
        key_words = ref.bytes_to_words(keys) if keys else [0] * 4
        lines.append(f"keys {2 if keys else 0} " + " ".join(f"{w:x}" for w in key_words + [0] * 4))
        lines.append("end")

    params, codes = sets["hqc1"]
    desc = descriptor(1, tag=0xA5A5_0001)
    entropy = entropy_words(rng, 40)
    ek, dk = ref.keygen(params, entropy)
    writes = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
    writes.update({desc[3] + 8 * i: w for i, w in enumerate(dk)})
    case("keygen", desc, params, entropy, {}, writes, expected_record(desc, ST_OK, 5, 3), None,
         ctx=5, index=3, window=(0x10000, 0x10000 + 0x8000 * 8))

    params, codes = sets["small"]
    ek, dk = ref.keygen(params, entropy_words(rng, 40))
    desc = descriptor(2, flags=0x18, tag=0xA5A5_0002)
    image = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
    draws = entropy_words(rng, 28)
    ct, key = ref.encaps(params, codes, ek, draws)
    writes = {desc[5] + 8 * i: w for i, w in enumerate(ct)}
    writes.update({desc[6] + 8 * i: w for i, w in enumerate(ref.bytes_to_words(key))})
    case("encaps", desc, params, draws, image, writes, expected_record(desc, ST_OK, 9, 0), key, ctx=9)

    desc = descriptor(3, flags=0x10, tag=0xA5A5_0003)
    ct[0] ^= 1
    mask = entropy_words(rng, 12)
    image = {desc[2] + 8 * i: w for i, w in enumerate(ek)}
    image.update({desc[5] + 8 * i: w for i, w in enumerate(ct)})
    image.update({desc[3] + 8 * i: mask[i] for i in range(12)})
    image.update({desc[4] + 8 * i: mask[i] ^ dk[i] for i in range(12)})
    key, valid = ref.decaps(params, codes, ek, dk, ct)
    assert not valid
    case("decaps", desc, params, entropy_words(rng, 24), image, {}, expected_record(desc, ST_OK, 15, 65535),
         key, ctx=15, index=65535)

    desc = descriptor(2, flags=0x08, tag=0xA5A5_0004)
    case("window", desc, params, entropy_words(rng, 28), {}, {},
         expected_record(desc, ST_WINDOW, 1, 2), None, ctx=1, index=2, window=(0x18000, 0x30000))

    pathlib.Path(path).write_text("\n".join(lines) + "\n")


SECTIONS = ["shake", "ring", "codes", "samplers", "keygen", "kem", "admission"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True)
    parser.add_argument("--dpi-cases", help="write the jobs of the DPI testbench here")
    args = parser.parse_args()

    model = Model(args.lib)
    checks = Checks()
    sets = parameter_sets()
    check_shake(model, checks)
    check_ring(model, checks)
    check_codes(model, checks, sets)
    check_samplers(model, checks)
    check_keygen(model, checks, sets)
    check_kem(model, checks, sets)
    extra = random_sets(6, 83)
    check_keygen(model, checks, extra)
    check_kem(model, checks, extra, decodable=False)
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
