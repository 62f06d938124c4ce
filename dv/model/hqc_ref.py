import hashlib

import numpy as np

RESEED_WORDS = 24


def shake(data, domain, length):
    return hashlib.shake_256(bytes(data) + bytes([domain])).digest(length)


class Stream:
    """XOF(seed) read front to back."""

    def __init__(self, seed, domain):
        self.source = bytes(seed) + bytes([domain])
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

def fixed_weight_rejection(seed, domain, n, threshold, omega, with_x=True):
    stream = Stream(seed, domain)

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


def fixed_weight(seed, domain, n, omega_r):
    stream = Stream(seed, domain)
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


def sample_vect(seed, domain, n):
    data = shake(seed, domain, 8 * words_of(n))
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


# parameter sets

class Params:
    def __init__(self, n, omega, omega_r, n1, k, delta, rm_dup, field_poly, generator,
                 domains=(0x03, 0x04, 0x02, 0x05, 0x01)):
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
        return words


# operations

def keygen(p, entropy):
    draws = entropy[RESEED_WORDS:]
    seed_kem = [draws[j] ^ draws[4 + j] for j in range(4)]
    sigma = [draws[8 + j] ^ draws[12 + j] for j in range(4)]

    seeds = shake(words_to_bytes(seed_kem), p.dom_i, 64)
    seed_dk, seed_ek = seeds[:32], seeds[32:]
    y, x = fixed_weight_rejection(seed_dk, p.dom_xof, p.n, p.threshold, p.omega)
    h = sample_vect(seed_ek, p.dom_xof, p.n)
    s = mul_sparse(h, y, p.n) ^ support_bits(x, p.n)

    ek = bytes_to_words(seed_ek) + bits_to_words(s, p.m)
    dk = bytes_to_words(seed_dk) + sigma + seed_kem
    return ek, dk


def hash_ek(p, ek):
    return shake(words_to_bytes(ek), p.dom_h, 32)


def encrypt(p, codes, ek, message, theta):
    r2, e, r1 = fixed_weight(theta, p.dom_xof, p.n, p.omega_r)
    h = sample_vect(words_to_bytes(ek[:4]), p.dom_xof, p.n)
    s = words_to_bits(ek[4:], p.n)
    u = mul_sparse(h, r2, p.n) ^ support_bits(r1, p.n)
    t = mul_sparse(s, r2, p.n) ^ support_bits(e, p.n)
    v = codes.encode(message) ^ t[:p.l]
    return bits_to_words(u, p.m), bits_to_words(v, p.lw)


def encaps(p, codes, ek, entropy):
    draws = entropy[RESEED_WORDS:]
    count = (p.k + 7) // 8
    message = words_to_bytes([draws[j] ^ draws[count + j] for j in range(count)])[:p.k]
    salt = draws[2 * count:2 * count + 2]

    digest = shake(hash_ek(p, ek) + message + words_to_bytes(salt), p.dom_g, 64)
    key, theta = digest[:32], digest[32:]
    u, v = encrypt(p, codes, ek, message, theta)
    return u + v + salt, key


def decaps(p, codes, ek, dk, ct):
    seed_dk = words_to_bytes(dk[:4])
    sigma = words_to_bytes(dk[4:8])
    u, v, salt = ct[:p.m], ct[p.m:p.m + p.lw], ct[p.m + p.lw:]
    digest_ek = hash_ek(p, ek)

    y, _ = fixed_weight_rejection(seed_dk, p.dom_xof, p.n, p.threshold, p.omega, with_x=False)
    received = words_to_bits(v, p.l) ^ mul_sparse(words_to_bits(u, p.n), y, p.n)[:p.l]
    message = codes.decode(received)

    rejected = shake(digest_ek + sigma + words_to_bytes(ct), p.dom_j, 32)
    if message is None:
        return rejected, False
    digest = shake(digest_ek + message + words_to_bytes(salt), p.dom_g, 64)
    again = encrypt(p, codes, ek, message, digest[32:])
    if again[0] == list(u) and again[1] == list(v):
        return digest[:32], True
    return rejected, False
