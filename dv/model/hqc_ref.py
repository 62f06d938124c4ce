import hashlib

import numpy as np

RESEED_WORDS = 24


def shake(data, domain, length, first=False):
    data = bytes([domain]) + bytes(data) if first else bytes(data) + bytes([domain])
    return hashlib.shake_256(data).digest(length)


class Stream:
    """XOF(seed) read front to back."""

    def __init__(self, seed, domain, first=False):
        self.source = bytes([domain]) + bytes(seed) if first else bytes(seed) + bytes([domain])
        self.buffer = b""
        self.offset = 0

    def take(self, count):
        while self.offset + count > len(self.buffer):
            self.buffer = hashlib.shake_256(self.source).digest(max(2 * len(self.buffer), 1024))
        chunk = self.buffer[self.offset:self.offset + count]
        self.offset += count
        return chunk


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

def fixed_weight_rejection(seed, domain, n, threshold, omega, with_x=True, first=False):
    stream = Stream(seed, domain, first)

    def draw():
        chosen = []
        while len(chosen) < omega:
            value = int.from_bytes(stream.take(3), "little")
            if value >= threshold:
                continue
            sample = value % n
            if sample in chosen:
                continue
            chosen.append(sample)
        return chosen

    y = draw()
    return (y, draw()) if with_x else (y, None)


def fixed_weight(seed, domain, n, omega_r, first=False):
    stream = Stream(seed, domain, first)
    vectors = []
    for _ in range(3):
        support = []
        for i in range(omega_r):
            r = int.from_bytes(stream.take(4), "little")
            support.append(i + ((r * (n - i)) >> 32))
        for i in reversed(range(omega_r)):
            if support[i] in support[i + 1:]:
                support[i] = i
        vectors.append(support)
    return vectors


def sample_vect(seed, domain, n, first=False):
    data = shake(seed, domain, 8 * words_of(n), first)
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
    """Parameter-block words w12 to w15. Orders list field names by input position."""

    def __init__(self, n, l, seed_bytes=32, salt_bytes=16, offsets=None, sizes=None,
                 orders=None, first=None):
        self.seed_bytes = seed_bytes
        self.salt_bytes = salt_bytes
        self.s_bytes = (n + 7) // 8
        self.v_bytes = l // 8
        s, v = self.s_bytes, self.v_bytes
        default = {"seed_ek": 0, "s": seed_bytes, "seed_dk": 0, "sigma": seed_bytes,
                   "seed_kem": 2 * seed_bytes, "u": 0, "v": s, "salt": s + v}
        self.offsets = dict(default, **(offsets or {}))
        default_sizes = {"ek": seed_bytes + s, "dk": 3 * seed_bytes, "ct": s + v + salt_bytes}
        self.sizes = dict(default_sizes, **(sizes or {}))
        self.orders = {"h": H_FIELDS, "g": G_FIELDS, "j": J_FIELDS}
        self.orders.update(orders or {})
        self.first = {"h": False, "g": False, "j": False, "i": False, "xof": False}
        self.first.update(first or {})

    def length(self, name):
        return {"seed_ek": self.seed_bytes, "seed_dk": self.seed_bytes, "sigma": self.seed_bytes,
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


def hash_fields(layout, which, fields, domain, length):
    data = b"".join(bytes(fields[name]) for name in layout.orders[which])
    return shake(data, domain, length, layout.first[which])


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
    def __init__(self, n, omega, omega_r, n1, k, delta, rm_dup, field_poly, generator,
                 domains=(0x03, 0x04, 0x02, 0x05, 0x01), layout=None):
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

    def block(self):
        words = [0] * 16
        words[0] = self.n | self.omega << 16 | self.omega_r << 24 | self.l << 32
        words[1] = self.n_mu | self.threshold << 32
        words[2] = (self.n1 | self.k << 8 | self.delta << 16 | self.rm_dup << 24
                    | (self.field_poly & 0xFF) << 32)
        words[3] = (self.dom_g | self.dom_h << 8 | self.dom_i << 16 | self.dom_j << 24
                    | self.dom_xof << 32)
        poly = bytes(self.generator[:2 * self.delta]).ljust(64, b"\0")
        for i in range(8):
            words[4 + i] = int.from_bytes(poly[8 * i:8 * i + 8], "little")
        words[12:16] = self.layout.words()
        return words


# operations

def draw(draws, first, length):
    """Shares of a secret of length bytes from its 2W + 1 words, and the words taken."""
    count = (length + 7) // 8
    share0 = words_to_bytes(draws[first:first + count])[:length]
    share1 = words_to_bytes(draws[first + count + 1:first + 2 * count + 1])[:length]
    return share0, share1, 2 * count + 1


def xor(left, right):
    return bytes(a ^ b for a, b in zip(left, right))


def keygen(p, entropy):
    """ek fields, dk fields (recombined) and the drawn shares of sigma and seed_KEM."""
    lay = p.layout
    draws = entropy[RESEED_WORDS:]
    kem0, kem1, used = draw(draws, 0, lay.seed_bytes)
    sigma0, sigma1, _ = draw(draws, used, lay.seed_bytes)
    seed_kem = xor(kem0, kem1)
    sigma = xor(sigma0, sigma1)

    seeds = shake(seed_kem, p.dom_i, 2 * lay.seed_bytes, lay.first["i"])
    seed_dk, seed_ek = seeds[:lay.seed_bytes], seeds[lay.seed_bytes:]
    y, x = fixed_weight_rejection(seed_dk, p.dom_xof, p.n, p.threshold, p.omega,
                                  first=lay.first["xof"])
    h = sample_vect(seed_ek, p.dom_xof, p.n, lay.first["xof"])
    s = mul_sparse(h, y, p.n) ^ support_bits(x, p.n)

    ek = {"seed_ek": seed_ek, "s": pack(s, lay.s_bytes)}
    dk = {"seed_dk": seed_dk, "sigma": sigma, "seed_kem": seed_kem}
    shares = {"sigma": (sigma0, sigma1), "seed_kem": (kem0, kem1)}
    return ek, dk, shares


def hash_ek(p, ek):
    return hash_fields(p.layout, "h", ek, p.dom_h, 32)


def encrypt(p, codes, ek, message, theta):
    """u and v as packed fields; s enters the products with the bits at and above n cleared."""
    lay = p.layout
    first = lay.first["xof"]
    r2, e, r1 = fixed_weight(theta, p.dom_xof, p.n, p.omega_r, first)
    h = sample_vect(ek["seed_ek"], p.dom_xof, p.n, first)
    s = unpack(ek["s"], p.n)
    u = mul_sparse(h, r2, p.n) ^ support_bits(r1, p.n)
    t = mul_sparse(s, r2, p.n) ^ support_bits(e, p.n)
    v = codes.encode(message) ^ t[:p.l]
    return pack(u, lay.s_bytes), pack(v, lay.v_bytes)


def encaps(p, codes, ek, entropy):
    """Ciphertext fields and K from the ek fields as read."""
    lay = p.layout
    draws = entropy[RESEED_WORDS:]
    m0, m1, used = draw(draws, 0, p.k)
    message = xor(m0, m1)
    salt = words_to_bytes(draws[used:used + (lay.salt_bytes + 7) // 8])[:lay.salt_bytes]

    fields = {"hash_ek": hash_ek(p, ek), "m": message, "salt": salt}
    digest = hash_fields(lay, "g", fields, p.dom_g, 64)
    key, theta = digest[:32], digest[32:]
    u, v = encrypt(p, codes, ek, message, theta)
    return {"u": u, "v": v, "salt": salt}, key


def decaps(p, codes, ek, dk, ct):
    """K and whether the re-encryption matched, from the fields as read; dk recombined."""
    lay = p.layout
    digest_ek = hash_ek(p, ek)
    y, _ = fixed_weight_rejection(dk["seed_dk"], p.dom_xof, p.n, p.threshold, p.omega,
                                  with_x=False, first=lay.first["xof"])
    u = unpack(ct["u"], p.n)
    received = unpack(ct["v"], p.l) ^ mul_sparse(u, y, p.n)[:p.l]
    message = codes.decode(received)

    fields = {"hash_ek": digest_ek, "sigma": dk["sigma"], "u": ct["u"], "v": ct["v"],
              "salt": ct["salt"]}
    rejected = hash_fields(lay, "j", fields, p.dom_j, 32)
    if message is None:
        return rejected, False
    digest = hash_fields(lay, "g", {"hash_ek": digest_ek, "m": message, "salt": ct["salt"]},
                         p.dom_g, 64)
    again = encrypt(p, codes, ek, message, digest[32:])
    if again == (bytes(ct["u"]), bytes(ct["v"])):
        return digest[:32], True
    return rejected, False
