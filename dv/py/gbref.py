"""Goby-FHE Python reference arithmetic and file formats."""

import hashlib
import random
import struct
import zlib

COEF_BITS = 36
COEF_MASK = (1 << COEF_BITS) - 1
KEYSETS = 16
IMG_BYTES = 33280
IMG_MAGIC = 0x53504247
IMG_VERSION = 1
IMG_PRIME_BEAT0 = 1
IMG_TABLE_BEAT0 = 61
IMG_KEYDIR_BEAT0 = 511
IMG_CRC_OFFSET = 519 * 64 + 60

ERROR_ETA = 21
SECRET_WEIGHT = 64

OP_KS, OP_ROT, OP_PARAM_LOAD = 1, 2, 3
ST = {
    "OK": 0x00, "ABORTED": 0x01, "MEM_ERROR": 0x02, "WRITE_ERROR": 0x03,
    "BAD_OPCODE": 0x04, "BAD_SLOT": 0x05, "BAD_KEYSET": 0x06, "BAD_LEVEL": 0x07,
    "BAD_ROTS": 0x08, "UNSUPPORTED": 0x09, "TOO_LARGE": 0x0A, "DESC_ERROR": 0x0B,
    "PARAM_CRC": 0x0C, "PARAM_ILLEGAL": 0x0D, "PARAM_READ": 0x0E,
    "BAD_PARTITION": 0x0F, "OVERLAP": 0x10,
}
ILL = {
    "MAGIC": 0x01, "LOGN": 0x02, "COUNTS": 0x03, "Q_RANGE": 0x04, "Q_MOD": 0x05,
    "BARRETT": 0x06, "PSI": 0x07, "PSI_INV": 0x08, "TABLE": 0x09, "KEYDIR": 0x0A,
}


# Primes and roots

def is_prime(n):
    if n < 2:
        return False
    bases = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)
    for p in bases:
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in bases:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def ntt_primes(logn, count, below=1 << 36, exclude=()):
    """Primes q = 1 mod 2N below a bound, largest first."""
    step = 2 << logn
    q = (below - 2) // step * step + 1
    found = []
    while q > 1 << 35 and len(found) < count:
        if q not in exclude and is_prime(q):
            found.append(q)
        q -= step
    if len(found) < count:
        raise ValueError("not enough primes")
    return found


def find_psi(q, logn):
    n = 1 << logn
    for g in range(2, q):
        psi = pow(g, (q - 1) // (2 * n), q)
        if pow(psi, n, q) == q - 1:
            return psi
    raise ValueError("no root")


def barrett_mu(q):
    return (1 << 72) // q


def bitrev(x, bits):
    return int(format(x, "0%db" % bits)[::-1], 2)


# Transforms

_POWERS = {}


def _rev_powers(root, q, logn):
    key = (root, q, logn)
    table = _POWERS.get(key)
    if table is None:
        n = 1 << logn
        natural = [1] * n
        for i in range(1, n):
            natural[i] = natural[i - 1] * root % q
        table = [natural[bitrev(i, logn)] for i in range(n)]
        _POWERS[key] = table
    return table


def ntt(a, q, psi, logn):
    """Natural order in, bit-reversed out: out[j] = a(psi^(2*bitrev(j)+1))."""
    n = 1 << logn
    a = list(a)
    w = _rev_powers(psi, q, logn)
    t, m = n, 1
    while m < n:
        t >>= 1
        for i in range(m):
            s = w[m + i]
            j1 = 2 * i * t
            for j in range(j1, j1 + t):
                u = a[j]
                v = a[j + t] * s % q
                a[j] = (u + v) % q
                a[j + t] = (u - v) % q
        m <<= 1
    return a


def intt(a, q, psi, logn):
    """Inverse of ntt: Gentleman-Sande, then one scaling by N^-1."""
    n = 1 << logn
    a = list(a)
    w = _rev_powers(pow(psi, -1, q), q, logn)
    t, m = 1, n >> 1
    while m >= 1:
        for i in range(m):
            s = w[m + i]
            j1 = 2 * i * t
            for j in range(j1, j1 + t):
                u = a[j]
                v = a[j + t]
                a[j] = (u + v) % q
                a[j + t] = (u - v) * s % q
        t <<= 1
        m >>= 1
    n_inv = pow(n, -1, q)
    return [x * n_inv % q for x in a]


def ntt_point(a, q, psi, logn, j):
    x = pow(psi, 2 * bitrev(j, logn) + 1, q)
    acc = 0
    for c in reversed(a):
        acc = (acc * x + c) % q
    return acc


def automorphism_map(logn, k):
    n = 1 << logn
    out = []
    for j in range(n):
        e = (2 * bitrev(j, logn) + 1) * k % (2 * n)
        out.append(bitrev((e - 1) // 2, logn))
    return out


def automorphism_coeff(a, k):
    """a(X^k) on integer coefficients."""
    n = len(a)
    out = [0] * n
    for i, c in enumerate(a):
        e = i * k % (2 * n)
        if e < n:
            out[e] += c
        else:
            out[e - n] -= c
    return out


def mul_sparse(a, s, modulus=None):
    """Negacyclic product of a dense polynomial by a sparse small one."""
    n = len(a)
    out = [0] * n
    for k, c in enumerate(s):
        if c == 0:
            continue
        rotated = [-x for x in a[n - k:]] + a[:n - k]
        if c == 1:
            out = [x + y for x, y in zip(out, rotated)]
        elif c == -1:
            out = [x - y for x, y in zip(out, rotated)]
        else:
            out = [x + c * y for x, y in zip(out, rotated)]
    if modulus is not None:
        out = [x % modulus for x in out]
    return out


# Packed limbs and segment files

def limb_bytes(logn):
    return (1 << logn) * 9 // 2


def pack_limb(coefs):
    out = bytearray()
    for g in range(0, len(coefs), 128):
        value = 0
        for i, c in enumerate(coefs[g:g + 128]):
            value |= (c & COEF_MASK) << (36 * i)
        out += value.to_bytes(576, "little")
    return bytes(out)


def unpack_limb(data, logn):
    n = 1 << logn
    coefs = []
    for g in range(0, n // 128):
        value = int.from_bytes(data[576 * g:576 * (g + 1)], "little")
        for _ in range(128):
            coefs.append(value & COEF_MASK)
            value >>= 36
    return coefs


class Memory:
    """Byte segments to hand to the model."""

    def __init__(self):
        self.segments = []

    def write(self, addr, data):
        self.segments.append((addr, bytes(data)))

    def write_poly(self, addr, limbs):
        self.write(addr, b"".join(pack_limb(limb) for limb in limbs))

    def save(self, path):
        with open(path, "wb") as f:
            for addr, data in self.segments:
                f.write(struct.pack("<QQ", addr, len(data)))
                f.write(data)


def read_segments(path):
    segments = []
    with open(path, "rb") as f:
        while True:
            header = f.read(16)
            if not header:
                break
            addr, length = struct.unpack("<QQ", header)
            segments.append((addr, f.read(length)))
    return segments


def poly_from(data, logn, limbs):
    size = limb_bytes(logn)
    return [unpack_limb(data[i * size:(i + 1) * size], logn) for i in range(limbs)]


# SHAKE128 key expansion

def expand_key_a(seed, keyset, digit, q, logn):
    """Returns (coefficients in NTT form, stream bytes consumed)."""
    n = 1 << logn
    message = bytes(seed) + bytes([keyset & 0xFF, digit & 0xFF])
    length = n * 5 * 2
    while True:
        stream = hashlib.shake_128(message).digest(length)
        out = []
        pos = 0
        while len(out) < n and pos + 5 <= len(stream):
            value = int.from_bytes(stream[pos:pos + 5], "little") & COEF_MASK
            pos += 5
            if value < q:
                out.append(value)
        if len(out) == n:
            return out, pos
        length *= 2


# Parameter image

class Image:
    """Parameter set as the image holds it."""

    def __init__(self, logn, q_primes, p_primes, seeds=None, rng=None, keysets=None):
        self.logn = logn
        self.n = 1 << logn
        self.nq = len(q_primes)
        self.np = len(p_primes)
        self.primes = list(q_primes) + list(p_primes)
        self.psi = [find_psi(q, logn) for q in self.primes]
        if seeds is None:
            rng = rng or random.Random(1)
            seeds = [bytes(rng.getrandbits(8) for _ in range(32)) for _ in self.primes]
        self.seeds = list(seeds)
        self.keysets = [(0, 0, 0, 0)] * KEYSETS
        for index, entry in enumerate(keysets or []):
            self.keysets[index] = entry
        self.magic = IMG_MAGIC
        self.version = IMG_VERSION
        self.mu = [barrett_mu(q) for q in self.primes]
        self.psi_inv = [pow(p, -1, q) for p, q in zip(self.psi, self.primes)]
        basis = len(self.primes)
        self.table = {}
        for k in range(basis):
            for t in range(basis):
                if k != t:
                    self.table[(k, t)] = pow(self.primes[k], -1, self.primes[t])

    def p_index(self, k):
        return self.nq + k

    def ext_basis(self, level):
        return list(range(level + 1)) + [self.p_index(k) for k in range(self.np)]

    def encode(self, header=None):
        image = bytearray(IMG_BYTES)
        magic, version, logn, nq, np = header or (
            self.magic, self.version, self.logn, self.nq, self.np)
        struct.pack_into("<IBBBB", image, 0, magic, version, logn, nq, np)
        for m, q in enumerate(self.primes):
            base = (IMG_PRIME_BEAT0 + m) * 64
            struct.pack_into("<QQQQ", image, base, q, self.mu[m], self.psi[m], self.psi_inv[m])
            image[base + 32:base + 64] = self.seeds[m]
        for (k, t), value in self.table.items():
            struct.pack_into("<Q", image, IMG_TABLE_BEAT0 * 64 + 8 * (60 * k + t), value)
        for s, (dnum, lmax, galois, b_base) in enumerate(self.keysets):
            struct.pack_into("<BBHIQ", image, IMG_KEYDIR_BEAT0 * 64 + 32 * s,
                             dnum, lmax, 0, galois, b_base)
        struct.pack_into("<I", image, IMG_CRC_OFFSET, zlib.crc32(bytes(image[:IMG_CRC_OFFSET])))
        return bytes(image)


# Sampling

def ternary(rng, n, weight=SECRET_WEIGHT):
    s = [0] * n
    for pos in rng.sample(range(n), weight):
        s[pos] = rng.choice((1, -1))
    return s


def binomial(rng, n, eta=ERROR_ETA):
    return [bin(rng.getrandbits(eta)).count("1") - bin(rng.getrandbits(eta)).count("1")
            for _ in range(n)]


def residues(poly, q):
    return [c % q for c in poly]


# Keys

def digit_partition(level, dnum):
    alpha = -(-(level + 1) // dnum)
    beta = -(-(level + 1) // alpha)
    digits = []
    for j in range(beta):
        first = j * alpha
        digits.append(list(range(first, min(first + alpha, level + 1))))
    return alpha, digits


_SMALL_NTT = {}


def small_ntt(img, m, poly):
    """NTT of a small integer polynomial mod q_m, cached for secrets and key targets."""
    key = (img.primes[m], img.psi[m], tuple(poly))
    limb = _SMALL_NTT.get(key)
    if limb is None:
        q = img.primes[m]
        limb = ntt(residues(poly, q), q, img.psi[m], img.logn)
        _SMALL_NTT[key] = limb
    return limb


def key_b_limbs(img, keyset, digit, secret, target, error):
    """b = -a*s + e + [P]_{q_m} * [m in digit] * target, every basis limb, NTT form."""
    dnum, lmax, _, _ = img.keysets[keyset]
    _, digits = digit_partition(lmax, dnum)
    own = set(digits[digit]) if digit < len(digits) else set()
    big_p = 1
    for k in range(img.np):
        big_p *= img.primes[img.p_index(k)]
    limbs = []
    for m, q in enumerate(img.primes):
        a, _ = expand_key_a(img.seeds[m], keyset, digit, q, img.logn)
        s_ntt = small_ntt(img, m, secret)
        e_ntt = ntt(residues(error, q), q, img.psi[m], img.logn)
        b = [(e - x * s) % q for x, s, e in zip(a, s_ntt, e_ntt)]
        if m < img.nq and m in own:
            t_ntt = small_ntt(img, m, target)
            scale = big_p % q
            b = [(x + scale * t) % q for x, t in zip(b, t_ntt)]
        limbs.append(b)
    return limbs


# Descriptors and records

def descriptor(opcode, slot=0, keyset=0, rots=0, level=0, rescale=False, add_c1=False,
               fence=False, irq=False, input_addr=0, c0=0, c1=0, dest=0, stride=0, host_tag=0):
    flags = int(rescale) | int(add_c1) << 1 | int(fence) << 2 | int(irq) << 3
    raw = struct.pack("<BBBBB3xQQQQQI", opcode, slot & 7, (keyset & 15) | (rots & 15) << 4,
                      level & 63, flags, input_addr, c0, c1, dest, stride, host_tag)
    return raw + bytes(64 - len(raw))


def parse_record(line):
    fields = dict(item.split("=") for item in line.split()[1:])
    return {key: int(value) for key, value in fields.items()}


# CRT

class Crt:
    """Reconstruction over a list of primes."""

    def __init__(self, primes):
        self.primes = list(primes)
        self.modulus = 1
        for q in self.primes:
            self.modulus *= q
        self.weights = []
        for q in self.primes:
            rest = self.modulus // q
            self.weights.append(rest * pow(rest, -1, q))

    def combine(self, limbs):
        n = len(limbs[0])
        out = [0] * n
        for weight, limb in zip(self.weights, limbs):
            out = [x + weight * c for x, c in zip(out, limb)]
        return [x % self.modulus for x in out]


def centered(x, modulus):
    x %= modulus
    return x - modulus if x > modulus // 2 else x


# Key switching, written from the arithmetic guide

def _prod_mod(values, q):
    r = 1
    for v in values:
        r = r * v % q
    return r


def basis_convert(img, src, coeff_limbs, targets):
    """Fast basis conversion of coefficient-form limbs over src to each target."""
    ys = []
    for i, x in zip(src, coeff_limbs):
        q = img.primes[i]
        c = _prod_mod((img.table[(k, i)] for k in src if k != i), q)
        ys.append([v * c % q for v in x])
    out = {}
    for t in targets:
        qt = img.primes[t]
        weights = [_prod_mod((img.primes[k] for k in src if k != i), qt) for i in src]
        columns = list(zip(*ys))
        out[t] = [sum(y * w for y, w in zip(col, weights)) % qt for col in columns]
    return out


def modup(img, level, dnum, digit, x_ntt):
    """Extended digit over ext_basis(level) in NTT form and in coefficient form."""
    _, digits = digit_partition(level, dnum)
    src = digits[digit]
    coeff = {i: intt(x_ntt[i], img.primes[i], img.psi[i], img.logn) for i in src}
    targets = [m for m in img.ext_basis(level) if m not in src]
    conv = basis_convert(img, src, [coeff[i] for i in src], targets)
    ext_ntt, ext_coeff = [], []
    for m in img.ext_basis(level):
        if m in src:
            ext_ntt.append(list(x_ntt[m]))
            ext_coeff.append(coeff[m])
        else:
            ext_coeff.append(conv[m])
            ext_ntt.append(ntt(conv[m], img.primes[m], img.psi[m], img.logn))
    return ext_ntt, ext_coeff


def moddown(img, level, acc, c, fused):
    """acc over ext_basis(level); c over limbs 0..level or None."""
    special = [img.p_index(k) for k in range(img.np)]
    src = list(special)
    sources = [acc[level + 1 + k] for k in range(img.np)]
    if fused:
        src.append(level)
        q = img.primes[level]
        big_p = _prod_mod((img.primes[k] for k in special), q)
        top = acc[level]
        if c is not None:
            top = [(a + big_p * x) % q for a, x in zip(top, c[level])]
        sources.append(top)
    coeff = [intt(x, img.primes[m], img.psi[m], img.logn) for m, x in zip(src, sources)]
    outputs = level if fused else level + 1
    conv = basis_convert(img, src, coeff, range(outputs))
    out = []
    for i in range(outputs):
        q = img.primes[i]
        conv_ntt = ntt(conv[i], q, img.psi[i], img.logn)
        scale = _prod_mod((img.table[(k, i)] for k in src), q)
        r = [(a - b) * scale % q for a, b in zip(acc[i], conv_ntt)]
        if c is not None:
            cs = img.table[(level, i)] if fused else 1
            r = [(v + cs * x) % q for v, x in zip(r, c[i])]
        out.append(r)
    return out


def key_switch(img, level, dnum, keyset_list, x_ntt, c0, c1, key_b, rescale):
    """Outputs (c0', c1') of each key set in keyset_list as (keyset, galois) pairs.

    key_b[(keyset, digit)] holds the b limbs over every basis index.
    galois None means no automorphism (a KS job)."""
    _, digits = digit_partition(level, dnum)
    basis = img.ext_basis(level)
    ext = [modup(img, level, dnum, j, x_ntt)[0] for j in range(len(digits))]
    results = []
    for keyset, galois in keyset_list:
        amap = automorphism_map(img.logn, galois) if galois is not None else None
        acc0 = [[0] * img.n for _ in basis]
        acc1 = [[0] * img.n for _ in basis]
        for j in range(len(digits)):
            for pos, m in enumerate(basis):
                q = img.primes[m]
                limb = ext[j][pos]
                if amap is not None:
                    limb = [limb[v] for v in amap]
                a, _ = expand_key_a(img.seeds[m], keyset, j, q, img.logn)
                b = key_b[(keyset, j)][m]
                acc0[pos] = [(s + x * y) % q for s, x, y in zip(acc0[pos], limb, b)]
                acc1[pos] = [(s + x * y) % q for s, x, y in zip(acc1[pos], limb, a)]
        c0_term = c0 if amap is None else [[limb[v] for v in amap] for limb in c0]
        out0 = moddown(img, level, acc0, c0_term, rescale)
        out1 = moddown(img, level, acc1, c1, rescale)
        results.append((out0, out1))
    return results
