import hashlib

import numpy as np

RESEED_WORDS = 24

# sponge modes, per hash bits of hash_sha3 and hash_rate72
SHA3 = 1
RATE72 = 2

# hash bits of the mode fields
HASH_BITS = {"g": 0, "h": 1, "i": 2, "j": 3, "xof": 4}

ROUND_CONSTANTS = [
    0x0000000000000001, 0x0000000000008082, 0x800000000000808A, 0x8000000080008000,
    0x000000000000808B, 0x0000000080000001, 0x8000000080008081, 0x8000000000008009,
    0x000000000000008A, 0x0000000000000088, 0x0000000080008009, 0x000000008000000A,
    0x000000008000808B, 0x800000000000008B, 0x8000000000008089, 0x8000000000008003,
    0x8000000000008002, 0x8000000000000080, 0x000000000000800A, 0x800000008000000A,
    0x8000000080008081, 0x8000000000008080, 0x0000000080000001, 0x8000000080008008]

# rotation of lane x + 5 y
ROTATIONS = [0, 1, 62, 28, 27, 36, 44, 6, 55, 20, 3, 10, 43, 25, 39, 41, 45, 15, 21, 8, 18, 2, 61,
             56, 14]

MASK64 = (1 << 64) - 1


def keccak_f1600(lanes):
    for constant in ROUND_CONSTANTS:
        column = [lanes[x] ^ lanes[x + 5] ^ lanes[x + 10] ^ lanes[x + 15] ^ lanes[x + 20]
                  for x in range(5)]
        for x in range(5):
            rotated = ((column[(x + 1) % 5] << 1) | (column[(x + 1) % 5] >> 63)) & MASK64
            delta = column[(x + 4) % 5] ^ rotated
            for y in range(0, 25, 5):
                lanes[x + y] ^= delta
        moved = [0] * 25
        for x in range(5):
            for y in range(5):
                value, amount = lanes[x + 5 * y], ROTATIONS[x + 5 * y]
                moved[y + 5 * ((2 * x + 3 * y) % 5)] = ((value << amount) | (value >> (64 - amount))
                                                        ) & MASK64 if amount else value
        for y in range(0, 25, 5):
            for x in range(5):
                lanes[x + y] = moved[x + y] ^ (~moved[(x + 1) % 5 + y] & moved[(x + 2) % 5 + y])
        lanes[0] ^= constant


class Sponge:
    """Keccak-f[1600] sponge with SHAKE's or SHA3's suffix and a rate of 136 or 72 bytes."""

    def __init__(self, data, mode=0):
        self.rate = 72 if mode & RATE72 else 136
        padded = bytearray(data) + bytes([0x06 if mode & SHA3 else 0x1F])
        padded += bytes(-len(padded) % self.rate)
        padded[-1] |= 0x80
        self.lanes = [0] * 25
        for start in range(0, len(padded), self.rate):
            for i in range(self.rate // 8):
                self.lanes[i] ^= int.from_bytes(padded[start + 8 * i:start + 8 * i + 8], "little")
            keccak_f1600(self.lanes)
        self.block = self.output_block()
        self.position = 0

    def output_block(self):
        return b"".join(lane.to_bytes(8, "little") for lane in self.lanes[:self.rate // 8])

    def squeeze(self, count):
        out = bytearray()
        while len(out) < count:
            if self.position == self.rate:
                keccak_f1600(self.lanes)
                self.block = self.output_block()
                self.position = 0
            step = min(count - len(out), self.rate - self.position)
            out += self.block[self.position:self.position + step]
            self.position += step
        return bytes(out)


def sponge(data, length, mode=0):
    """First length bytes of the sponge, through hashlib where a standard function covers them."""
    data = bytes(data)
    if mode == 0:
        return hashlib.shake_256(data).digest(length)
    if mode == SHA3 and length <= 32:
        return hashlib.sha3_256(data).digest()[:length]
    if mode == SHA3 | RATE72 and length <= 64:
        return hashlib.sha3_512(data).digest()[:length]
    return Sponge(data, mode).squeeze(length)


def shake(data, domain, length, first=False, mode=0):
    data = bytes([domain]) + bytes(data) if first else bytes(data) + bytes([domain])
    return sponge(data, length, mode)


class Stream:
    """XOF(seed) read front to back."""

    def __init__(self, seed, domain, first=False, mode=0):
        self.source = bytes([domain]) + bytes(seed) if first else bytes(seed) + bytes([domain])
        self.sponge = Sponge(self.source, mode) if mode else None
        self.buffer = b""
        self.offset = 0

    def take(self, count):
        while self.offset + count > len(self.buffer):
            if self.sponge:
                self.buffer += self.sponge.squeeze(max(len(self.buffer), 1024))
            else:
                self.buffer = hashlib.shake_256(self.source).digest(max(2 * len(self.buffer), 1024))
        chunk = self.buffer[self.offset:self.offset + count]
        self.offset += count
        return chunk

    def align(self):
        """Skip to the next 64-bit word of the stream."""
        self.take(-self.offset % 8)


def words_of(bits):
    return (bits + 63) // 64


def words_to_bytes(words):
    return b"".join(int(w).to_bytes(8, "little") for w in words)


def bytes_to_words(data):
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


def bits_to_words(bits, count):
    padded = np.zeros(64 * count, dtype=np.uint8)
    padded[:min(len(bits), 64 * count)] = bits[:64 * count]
    return bytes_to_words(np.packbits(padded, bitorder="little").tobytes())


def words_to_bits(words, length):
    bits = np.unpackbits(np.frombuffer(words_to_bytes(words), dtype=np.uint8), bitorder="little")
    return bits[:length].copy()


# samplers

def fixed_weight_rejection(seed, domain, n, threshold, omega, with_x=True, first=False,
                           big_endian=False, chunked=False, mode=0):
    """SampleFixedWeightVect$. With chunked, the values come from the first 3 omega bytes of chunks
    of whole stream words, and x starts at the chunk after the one that completed y."""
    stream = Stream(seed, domain, first, mode)
    order = "big" if big_endian else "little"

    def values():
        while True:
            if chunked:
                chunk = stream.take(3 * omega)
                stream.align()
                for start in range(0, 3 * omega, 3):
                    yield int.from_bytes(chunk[start:start + 3], order)
            else:
                yield int.from_bytes(stream.take(3), order)

    def draw():
        chosen = []
        source = values()
        while len(chosen) < omega:
            value = next(source)
            if value >= threshold:
                continue
            sample = value % n
            if sample in chosen:
                continue
            chosen.append(sample)
        return chosen

    y = draw()
    return (y, draw()) if with_x else (y, None)


def fixed_weight(seed, domain, n, omega_r, first=False, padded=False, mode=0):
    """SampleFixedWeightVect of r2, e and r1. With padded each vector starts at a new stream
    word."""
    stream = Stream(seed, domain, first, mode)
    vectors = []
    for _ in range(3):
        support = []
        for i in range(omega_r):
            r = int.from_bytes(stream.take(4), "little")
            support.append(i + ((r * (n - i)) >> 32))
        if padded:
            stream.align()
        for i in reversed(range(omega_r)):
            if support[i] in support[i + 1:]:
                support[i] = i
        vectors.append(support)
    return vectors


def sample_vect(seed, domain, n, first=False, mode=0):
    data = shake(seed, domain, 8 * words_of(n), first, mode)
    bits = np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")
    return bits[:n].copy()


# ring, a vector is an array of n bits

def support_bits(support, n):
    bits = np.zeros(n, dtype=np.uint8)
    bits[list(support)] ^= 1
    return bits


def mul_sparse(dense, support, n):
    product = np.zeros(n, dtype=np.uint8)
    for position in support:
        product ^= np.roll(dense, position)
    return product


# codes

class Codes:
    def __init__(self, n1, k, delta, rm_dup, rs_encode, rs_decode):
        self.n1 = n1
        self.k = k
        self.delta = delta
        self.rm_dup = rm_dup
        self.rs_encode = rs_encode
        self.rs_decode = rs_decode
        j = np.arange(128)
        self.sign = np.array([[(-1) ** bin(x & jj).count("1") for jj in j] for x in j], dtype=np.int64)

    def rm_symbol(self, symbol):
        return np.array([((symbol >> 7) ^ bin(symbol & 0x7F & j).count("1")) & 1 for j in range(128)],
                        dtype=np.uint8)

    def rm_encode(self, codeword):
        return np.concatenate([np.tile(self.rm_symbol(c), self.rm_dup) for c in codeword])

    def rm_decode(self, bits):
        symbols = []
        for i in range(self.n1):
            block = bits[128 * self.rm_dup * i:128 * self.rm_dup * (i + 1)].reshape(self.rm_dup, 128)
            sums = block.sum(axis=0).astype(np.int64)
            transform = self.sign @ sums
            transform[0] -= 64 * self.rm_dup
            x = int(np.argmax(np.abs(transform)))
            symbols.append(x | (0x80 if transform[x] >= 0 else 0))
        return bytes(symbols)

    def encode(self, message):
        return self.rm_encode(self.rs_encode(message))

    def decode(self, bits):
        return self.rs_decode(self.rm_decode(bits))


def reedsolo_codes(n1, k, delta, rm_dup, field_poly=0x1D):
    """Codes with their generator g_0 to g_(2 delta), lowest power first."""
    import reedsolo

    codec = reedsolo.RSCodec(nsym=2 * delta, nsize=255, fcr=1, prim=0x100 | field_poly, generator=2,
                             c_exp=8)

    # the library holds the highest power first
    def encode(message):
        return bytes(reversed(codec.encode(bytearray(reversed(message)))))

    def decode(codeword):
        try:
            message = codec.decode(bytearray(reversed(codeword)))[0]
            return bytes(reversed(message))
        except reedsolo.ReedSolomonError:
            return None

    generator = [int(c) for c in reversed(codec.gen[2 * delta])]
    return Codes(n1, k, delta, rm_dup, encode, decode), generator


# byte layouts

H_FIELDS = ("seed_ek", "s")
G_FIELDS = ("hash_ek", "m", "salt")
J_FIELDS = ("hash_ek", "sigma", "u", "v", "salt")


class Layout:
    """Parameter-block words w12 to w15. Orders list field names by input position. sigma_bytes is
    the field of w2, 0 giving seed_bytes."""

    def __init__(self, n, l, seed_bytes=32, salt_bytes=16, offsets=None, sizes=None,
                 orders=None, first=None, sigma_bytes=0):
        self.seed_bytes = seed_bytes
        self.salt_bytes = salt_bytes
        self.sigma_bytes = sigma_bytes
        self.sigma_length = sigma_bytes or seed_bytes
        self.s_bytes = (n + 7) // 8
        self.v_bytes = l // 8
        s, v = self.s_bytes, self.v_bytes
        default = {"seed_ek": 0, "s": seed_bytes, "seed_dk": 0, "sigma": seed_bytes,
                   "seed_kem": seed_bytes + self.sigma_length, "u": 0, "v": s, "salt": s + v}
        self.offsets = dict(default, **(offsets or {}))
        default_sizes = {"ek": seed_bytes + s, "dk": 2 * seed_bytes + self.sigma_length,
                         "ct": s + v + salt_bytes}
        self.sizes = dict(default_sizes, **(sizes or {}))
        self.orders = {"h": H_FIELDS, "g": G_FIELDS, "j": J_FIELDS}
        self.orders.update(orders or {})
        self.first = {"h": False, "g": False, "j": False, "i": False, "xof": False}
        self.first.update(first or {})

    def length(self, name):
        return {"seed_ek": self.seed_bytes, "seed_dk": self.seed_bytes, "sigma": self.sigma_length,
                "seed_kem": self.seed_bytes, "s": self.s_bytes, "u": self.s_bytes,
                "v": self.v_bytes, "salt": self.salt_bytes}[name]

    @staticmethod
    def order_word(names, codes, first):
        word = 1 << 15 if first else 0
        for position, name in enumerate(names):
            word |= codes.index(name) << (3 * position)
        return word

    def words(self):
        o = self.offsets
        w12 = (self.order_word(self.orders["h"], H_FIELDS, self.first["h"])
               | self.order_word(self.orders["g"], G_FIELDS, self.first["g"]) << 16
               | self.order_word(self.orders["j"], J_FIELDS, self.first["j"]) << 32
               | int(self.first["i"]) << 48 | int(self.first["xof"]) << 49)
        w13 = (o["seed_ek"] | o["s"] << 16 | self.sizes["ek"] << 32 | self.seed_bytes << 48
               | self.salt_bytes << 56)
        w14 = o["seed_dk"] | o["sigma"] << 16 | o["seed_kem"] << 32 | self.sizes["dk"] << 48
        w15 = o["u"] | o["v"] << 16 | o["salt"] << 32 | self.sizes["ct"] << 48
        return [w12, w13, w14, w15]

    def place(self, fields):
        """Byte offset to byte value for the named fields of one buffer."""
        placed = {}
        for name, value in fields.items():
            assert len(value) == self.length(name), name
            for i, byte in enumerate(value):
                assert self.offsets[name] + i not in placed, name
                placed[self.offsets[name] + i] = byte
        return placed


def hash_fields(layout, which, fields, domain, length, mode=0):
    data = b"".join(bytes(fields[name]) for name in layout.orders[which])
    return shake(data, domain, length, layout.first[which], mode)


def pack(bits, count):
    """Vector bits into count bytes, bit i in bit i mod 8 of byte i / 8."""
    padded = np.zeros(8 * count, dtype=np.uint8)
    padded[:min(len(bits), 8 * count)] = bits[:8 * count]
    return np.packbits(padded, bitorder="little").tobytes()


def unpack(data, length):
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    out = np.zeros(length, dtype=np.uint8)
    out[:min(length, len(bits))] = bits[:length]
    return out


# parameter sets

class Params:
    """A parameter block. hash_sha3 and hash_rate72 hold one bit per hash as in w3, bit 0 G, 1 H,
    2 I, 3 J and 4 XOF."""

    def __init__(self, n, omega, omega_r, n1, k, delta, rm_dup, field_poly, generator,
                 domains=(0x03, 0x04, 0x02, 0x05, 0x01), layout=None, ks_std=False, fw_be=False,
                 fw_chunk=False, fwr_pad=False, hash_sha3=0, hash_rate72=0):
        self.n, self.omega, self.omega_r = n, omega, omega_r
        self.n1, self.k, self.delta, self.rm_dup = n1, k, delta, rm_dup
        self.l = n1 * 128 * rm_dup
        self.m = words_of(n)
        self.lw = self.l // 64
        self.n_mu = (1 << 24) // n
        self.threshold = self.n_mu * n
        self.field_poly = field_poly
        self.generator = list(generator)
        self.dom_g, self.dom_h, self.dom_i, self.dom_j, self.dom_xof = domains
        self.layout = layout or Layout(n, self.l)
        self.ks_std, self.fw_be, self.fw_chunk, self.fwr_pad = ks_std, fw_be, fw_chunk, fwr_pad
        self.hash_sha3, self.hash_rate72 = hash_sha3, hash_rate72

    def mode(self, which):
        bit = HASH_BITS[which]
        return (SHA3 if self.hash_sha3 >> bit & 1 else 0) | (RATE72 if self.hash_rate72 >> bit & 1
                                                             else 0)

    def block(self):
        words = [0] * 16
        words[0] = self.n | self.omega << 16 | self.omega_r << 24 | self.l << 32
        words[1] = self.n_mu | self.threshold << 32
        words[2] = (self.n1 | self.k << 8 | self.delta << 16 | self.rm_dup << 24
                    | (self.field_poly & 0xFF) << 32 | self.layout.sigma_bytes << 40
                    | int(self.ks_std) << 48 | int(self.fw_be) << 49 | int(self.fw_chunk) << 50
                    | int(self.fwr_pad) << 51)
        words[3] = (self.dom_g | self.dom_h << 8 | self.dom_i << 16 | self.dom_j << 24
                    | self.dom_xof << 32 | self.hash_sha3 << 40 | self.hash_rate72 << 48)
        poly = bytes(self.generator[:2 * self.delta]).ljust(64, b"\0")
        for i in range(8):
            words[4 + i] = int.from_bytes(poly[8 * i:8 * i + 8], "little")
        words[12:16] = self.layout.words()
        return words


def params_from_block(block):
    """Params of a parameter block that passes the PARAM check."""
    def field(word, lsb, width):
        return word >> lsb & ((1 << width) - 1)

    def order(word, names):
        return (tuple(names[field(word, 3 * p, 3)] for p in range(len(names))),
                bool(word >> 15 & 1))

    w0, w1, w2, w3 = block[:4]
    w12, w13, w14, w15 = block[12:16]
    n1, k, delta, rm_dup, poly = (field(w2, 8 * i, 8) for i in range(5))
    orders, first = {}, {}
    for name, lsb, names in (("h", 0, H_FIELDS), ("g", 16, G_FIELDS), ("j", 32, J_FIELDS)):
        orders[name], first[name] = order(field(w12, lsb, 16), names)
    first["i"], first["xof"] = bool(field(w12, 48, 1)), bool(field(w12, 49, 1))
    offsets = {"seed_ek": field(w13, 0, 16), "s": field(w13, 16, 16),
               "seed_dk": field(w14, 0, 16), "sigma": field(w14, 16, 16),
               "seed_kem": field(w14, 32, 16), "u": field(w15, 0, 16), "v": field(w15, 16, 16),
               "salt": field(w15, 32, 16)}
    sizes = {"ek": field(w13, 32, 16), "dk": field(w14, 48, 16), "ct": field(w15, 48, 16)}
    n, l = field(w0, 0, 16), field(w0, 32, 16)
    layout = Layout(n, l, field(w13, 48, 6), field(w13, 56, 5), offsets, sizes, orders, first,
                    field(w2, 40, 6))
    generator = b"".join(w.to_bytes(8, "little") for w in block[4:12])[:2 * delta] + b"\x01"
    return Params(n, field(w0, 16, 8), field(w0, 24, 8), n1, k, delta, rm_dup, poly, generator,
                  tuple(field(w3, 8 * i, 8) for i in range(5)), layout, bool(field(w2, 48, 1)),
                  bool(field(w2, 49, 1)), bool(field(w2, 50, 1)), bool(field(w2, 51, 1)),
                  field(w3, 40, 5), field(w3, 48, 5))


# HQC-1, HQC-3 and HQC-5: n, omega, omega_r, n1, k, delta, rm_dup
STANDARD_SETS = {1: (17669, 66, 75, 46, 16, 15, 3), 3: (35851, 100, 114, 56, 24, 16, 5),
                 5: (57637, 131, 149, 90, 32, 29, 5)}


def standard_params(level):
    """The conformant parameter block of HQC-1, HQC-3 or HQC-5 and its codes."""
    n, omega, omega_r, n1, k, delta, rm_dup = STANDARD_SETS[level]
    codes, generator = reedsolo_codes(n1, k, delta, rm_dup, 0x1D)
    layout = Layout(n, n1 * 128 * rm_dup, 32, 16, sigma_bytes=k)
    params = Params(n, omega, omega_r, n1, k, delta, rm_dup, 0x1D, generator, (0, 1, 2, 3, 1),
                    layout, ks_std=True, fw_be=True, fw_chunk=True, fwr_pad=True, hash_sha3=0x0F,
                    hash_rate72=0x05)
    return params, codes


# operations

def draw(draws, first, length):
    """Shares of a secret of length bytes from its 2W + 1 words, and the words taken."""
    count = (length + 7) // 8
    share0 = words_to_bytes(draws[first:first + count])[:length]
    share1 = words_to_bytes(draws[first + count + 1:first + 2 * count + 1])[:length]
    return share0, share1, 2 * count + 1


def draws_needed(p, opcode, supplied=False):
    """Entropy words of a job up to its last draw, the reseed included."""
    if supplied or opcode == 3:
        return RESEED_WORDS
    if opcode == 2:
        return RESEED_WORDS + 1 + 2 * ((p.k + 7) // 8) + (p.layout.salt_bytes + 7) // 8
    needed = RESEED_WORDS + 1 + 2 * ((p.layout.seed_bytes + 7) // 8)
    if not p.ks_std:
        needed += 1 + 2 * ((p.layout.sigma_length + 7) // 8)
    return needed


def xor(left, right):
    return bytes(a ^ b for a, b in zip(left, right))


def key_vectors(p, seed_dk, with_x=True):
    """y and x from XOF(seed_dk)."""
    return fixed_weight_rejection(seed_dk, p.dom_xof, p.n, p.threshold, p.omega, with_x,
                                  p.layout.first["xof"], p.fw_be, p.fw_chunk, p.mode("xof"))


def keygen(p, entropy, supplied=None):
    """ek fields, dk fields (recombined) and the shares of sigma and seed_KEM. In known-answer mode
    supplied maps seed_kem, and sigma unless ks_std is set, to the two shares read from the dk
    buffers, and nothing is drawn."""
    lay = p.layout
    if supplied:
        kem0, kem1 = (bytes(share[:lay.seed_bytes]) for share in supplied["seed_kem"])
        if not p.ks_std:
            sigma0, sigma1 = (bytes(share[:lay.sigma_length]) for share in supplied["sigma"])
    else:
        draws = entropy[RESEED_WORDS:]
        kem0, kem1, used = draw(draws, 0, lay.seed_bytes)
        if not p.ks_std:
            sigma0, sigma1, _ = draw(draws, used, lay.sigma_length)
    seed_kem = xor(kem0, kem1)

    if p.ks_std:
        stream = shake(seed_kem, p.dom_xof, lay.seed_bytes + lay.sigma_length, lay.first["xof"],
                       p.mode("xof"))
        seed_pke, sigma = stream[:lay.seed_bytes], stream[lay.seed_bytes:]
        sigma0, sigma1 = sigma, bytes(len(sigma))
    else:
        seed_pke, sigma = seed_kem, xor(sigma0, sigma1)

    seeds = shake(seed_pke, p.dom_i, 2 * lay.seed_bytes, lay.first["i"], p.mode("i"))
    seed_dk, seed_ek = seeds[:lay.seed_bytes], seeds[lay.seed_bytes:]
    y, x = key_vectors(p, seed_dk)
    h = sample_vect(seed_ek, p.dom_xof, p.n, lay.first["xof"], p.mode("xof"))
    s = mul_sparse(h, y, p.n) ^ support_bits(x, p.n)

    ek = {"seed_ek": seed_ek, "s": pack(s, lay.s_bytes)}
    dk = {"seed_dk": seed_dk, "sigma": sigma, "seed_kem": seed_kem}
    shares = {"sigma": (sigma0, sigma1), "seed_kem": (kem0, kem1)}
    return ek, dk, shares


def hash_ek(p, ek):
    return hash_fields(p.layout, "h", ek, p.dom_h, 32, p.mode("h"))


def hash_g(p, digest_ek, message, salt):
    """K and theta."""
    digest = hash_fields(p.layout, "g", {"hash_ek": digest_ek, "m": message, "salt": salt},
                         p.dom_g, 64, p.mode("g"))
    return digest[:32], digest[32:]


def encrypt(p, codes, ek, message, theta):
    """u and v as packed fields; s enters the products with the bits at and above n cleared."""
    lay = p.layout
    first = lay.first["xof"]
    r2, e, r1 = fixed_weight(theta, p.dom_xof, p.n, p.omega_r, first, p.fwr_pad, p.mode("xof"))
    h = sample_vect(ek["seed_ek"], p.dom_xof, p.n, first, p.mode("xof"))
    s = unpack(ek["s"], p.n)
    u = mul_sparse(h, r2, p.n) ^ support_bits(r1, p.n)
    t = mul_sparse(s, r2, p.n) ^ support_bits(e, p.n)
    v = codes.encode(message) ^ t[:p.l]
    return pack(u, lay.s_bytes), pack(v, lay.v_bytes)


def encaps(p, codes, ek, entropy, supplied=None):
    """Ciphertext fields and K from the ek fields as read. In known-answer mode supplied holds the
    two shares of m (key "m") and the salt, and nothing is drawn."""
    lay = p.layout
    if supplied:
        message = xor(*(share[:p.k] for share in supplied["m"]))
        salt = bytes(supplied["salt"][:lay.salt_bytes])
    else:
        draws = entropy[RESEED_WORDS:]
        m0, m1, used = draw(draws, 0, p.k)
        message = xor(m0, m1)
        salt = words_to_bytes(draws[used:used + (lay.salt_bytes + 7) // 8])[:lay.salt_bytes]

    key, theta = hash_g(p, hash_ek(p, ek), message, salt)
    u, v = encrypt(p, codes, ek, message, theta)
    return {"u": u, "v": v, "salt": salt}, key


def decode_message(p, codes, seed_dk, ct):
    """m' = Decode(v + Truncate(u * y, l)), None where the library decoder gives up."""
    y, _ = key_vectors(p, seed_dk, with_x=False)
    u = unpack(ct["u"], p.n)
    return codes.decode(unpack(ct["v"], p.l) ^ mul_sparse(u, y, p.n)[:p.l])


def decaps(p, codes, ek, dk, ct):
    """K and whether the re-encryption matched, from the fields as read; dk recombined."""
    lay = p.layout
    digest_ek = hash_ek(p, ek)
    message = decode_message(p, codes, dk["seed_dk"], ct)

    fields = {"hash_ek": digest_ek, "sigma": dk["sigma"], "u": ct["u"], "v": ct["v"],
              "salt": ct["salt"]}
    rejected = hash_fields(lay, "j", fields, p.dom_j, 32, p.mode("j"))
    if message is None:
        return rejected, False
    key, theta = hash_g(p, digest_ek, message, ct["salt"])
    again = encrypt(p, codes, ek, message, theta)
    if again == (bytes(ct["u"]), bytes(ct["v"])):
        return key, True
    return rejected, False
