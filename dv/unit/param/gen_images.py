#!/usr/bin/env python3
"""Parameter image generator."""
import os
import random
import sys
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
from gbref import is_prime  # noqa: E402

BEATS = 520
MAGIC = 0x53504247
VERSION = 1
TABLE_BYTE0 = 61 * 64
KEYDIR_BYTE0 = 511 * 64
CRC_BYTE = 519 * 64 + 60

ST_OK, ST_CRC, ST_ILLEGAL, ST_READ = 0x00, 0x0C, 0x0D, 0x0E
ILL = {"MAGIC": 1, "LOGN": 2, "COUNTS": 3, "Q_RANGE": 4, "Q_MOD": 5, "BARRETT": 6, "PSI": 7,
       "PSI_INV": 8, "TABLE": 9, "KEYDIR": 10}

PRD_Q, PRD_MU, PRD_PSI, PRD_PSI_INV, PRD_SEED = 0, 1, 2, 3, 4
PRD_TABLE, PRD_PINV, PRD_PMOD, PRD_HEADER, PRD_KEYDIR = 5, 6, 7, 8, 9


def find_primes(logn, count, rng):
    """Primes q = 1 mod 2N in (2^35, 2^36), from a random start downwards."""
    two_n = 2 << logn
    k = ((1 << 36) - 1) // two_n - rng.randrange(0, 2000)
    primes = []
    while len(primes) < count:
        q = k * two_n + 1
        if q <= (1 << 35):
            raise RuntimeError("ran out of primes")
        if is_prime(q):
            primes.append(q)
        k -= 1
    return primes


def find_psi(q, logn, rng):
    n = 1 << logn
    while True:
        g = rng.randrange(2, q - 1)
        psi = pow(g, (q - 1) // (2 * n), q)
        if pow(psi, n, q) == q - 1:
            return psi


class Image:
    def __init__(self, logn, nq, np, seed):
        self.rng = random.Random(seed)
        self.logn, self.nq, self.np = logn, nq, np
        basis = nq + np
        self.q = find_primes(logn, basis, self.rng)
        self.rng.shuffle(self.q)
        self.mu = [(1 << 72) // q for q in self.q]
        self.psi = [find_psi(q, logn, self.rng) for q in self.q]
        self.psi_inv = [pow(p, -1, q) for p, q in zip(self.psi, self.q)]
        self.seed = [self.rng.getrandbits(256) for _ in range(basis)]
        self.keydir = []
        for e in range(16):
            if e % 3 == 2:
                self.keydir.append((0, self.rng.getrandbits(8), self.rng.getrandbits(32), self.rng.getrandbits(64)))
                continue
            dnum = self.rng.randrange(1, 7)
            lmax_limit = min(nq - 1, np * dnum - 1)
            lmax = self.rng.randrange(0, lmax_limit + 1)
            galois = (self.rng.randrange(0, 1 << logn) * 2 + 1) % (2 << logn)
            self.keydir.append((dnum, lmax, galois, self.rng.getrandbits(52) << 12))
        self.overrides = {}

    def table(self, k, t):
        if (k, t) in self.overrides:
            return self.overrides[(k, t)]
        return pow(self.q[k] % self.q[t], -1, self.q[t])

    def build(self, header=None, prime_patch=None, keydir=None, table_patch=None):
        data = bytearray(BEATS * 64)
        rng = random.Random(1234)
        for i in range(len(data)):
            data[i] = rng.getrandbits(8)
        magic, version, logn, nq, np = header or (MAGIC, VERSION, self.logn, self.nq, self.np)
        hdr = magic | (version << 32) | (logn << 40) | (nq << 48) | (np << 56)
        data[0:64] = bytes(64)
        data[0:8] = hdr.to_bytes(8, "little")
        for m in range(len(self.q)):
            fields = [self.q[m], self.mu[m], self.psi[m], self.psi_inv[m]]
            if prime_patch and m in prime_patch:
                fields = prime_patch[m]
            off = 64 * (1 + m)
            for j, v in enumerate(fields):
                data[off + 8 * j:off + 8 * j + 8] = v.to_bytes(8, "little")
            data[off + 32:off + 64] = self.seed[m].to_bytes(32, "little")
        basis = len(self.q)
        for k in range(basis):
            for t in range(basis):
                if k == t:
                    continue
                v = self.table(k, t)
                if table_patch and (k, t) in table_patch:
                    v = table_patch[(k, t)]
                off = TABLE_BYTE0 + 8 * (60 * k + t)
                data[off:off + 8] = v.to_bytes(8, "little")
        for e, (dnum, lmax, galois, bbase) in enumerate(keydir or self.keydir):
            off = KEYDIR_BYTE0 + 32 * e
            entry = dnum | (lmax << 8) | (galois << 32) | (bbase << 64)
            data[off:off + 32] = entry.to_bytes(32, "little")
        crc = zlib.crc32(bytes(data[:CRC_BYTE])) & 0xFFFFFFFF
        data[CRC_BYTE:CRC_BYTE + 4] = crc.to_bytes(4, "little")
        return data

    def derived(self):
        pinv, pmod = [], []
        for i in range(self.nq):
            qi = self.q[i]
            a, b = 1, 1
            for k in range(self.nq, self.nq + self.np):
                a = a * self.table(k, i) % qi
                b = b * (self.q[k] % qi) % qi
            pinv.append(a)
            pmod.append(b)
        # Check against the definitions, independent of the table
        p = 1
        for k in range(self.nq, self.nq + self.np):
            p *= self.q[k]
        for i in range(self.nq):
            assert pmod[i] == p % self.q[i]
            assert pinv[i] == pow(p, -1, self.q[i])
        return pinv, pmod


def write_image(path, data):
    with open(path, "w") as f:
        for b in range(BEATS):
            f.write(data[64 * b:64 * b + 64].hex() + "\n")


def main(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    manifest = open(os.path.join(out_dir, "manifest.txt"), "w")

    def emit(name, data, status, detail):
        write_image(os.path.join(out_dir, name + ".hex"), data)
        manifest.write(f"IMAGE {name} {status} {detail}\n")
        print(f"  {name}: status 0x{status:02x} detail {detail}", flush=True)

    def constants(name, img, data):
        pinv, pmod = img.derived()
        basis = img.nq + img.np
        header = int.from_bytes(data[0:8], "little")
        manifest.write(f"CONST {name} {PRD_HEADER} 0 0 {header:x}\n")
        for m in range(basis):
            manifest.write(f"CONST {name} {PRD_Q} {m} 0 {img.q[m]:x}\n")
            manifest.write(f"CONST {name} {PRD_MU} {m} 0 {img.mu[m]:x}\n")
            manifest.write(f"CONST {name} {PRD_PSI} {m} 0 {img.psi[m]:x}\n")
            manifest.write(f"CONST {name} {PRD_PSI_INV} {m} 0 {img.psi_inv[m]:x}\n")
            manifest.write(f"CONST {name} {PRD_SEED} {m} 0 {img.seed[m]:x}\n")
        rng = random.Random(7)
        pairs = [(k, t) for k in range(basis) for t in range(basis) if k != t]
        for k, t in rng.sample(pairs, min(len(pairs), 64)):
            manifest.write(f"CONST {name} {PRD_TABLE} {k} {t} {img.table(k, t):x}\n")
        for e in range(16):
            entry = int.from_bytes(data[KEYDIR_BYTE0 + 32 * e:KEYDIR_BYTE0 + 32 * e + 32], "little")
            manifest.write(f"CONST {name} {PRD_KEYDIR} {e} 0 {entry:x}\n")
        for i in range(img.nq):
            manifest.write(f"CONST {name} {PRD_PINV} {i} 0 {pinv[i]:x}\n")
            manifest.write(f"CONST {name} {PRD_PMOD} {i} 0 {pmod[i]:x}\n")

    print("generating parameter images", flush=True)
    small = Image(12, 3, 2, seed=11)
    data = small.build()
    emit("small_a", data, ST_OK, 0)
    constants("small_a", small, data)

    other = Image(13, 5, 3, seed=12)
    data = other.build()
    emit("small_b", data, ST_OK, 0)
    constants("small_b", other, data)

    full = Image(16, 48, 12, seed=13)
    data = full.build()
    emit("full", data, ST_OK, 0)
    constants("full", full, data)

    mid = Image(14, 10, 4, seed=14)
    data = mid.build()
    emit("mid", data, ST_OK, 0)
    constants("mid", mid, data)

    # One illegal image per check, each failing only at that check
    base = Image(12, 4, 3, seed=21)
    emit("ill_magic", base.build(header=(MAGIC ^ 1, VERSION, 12, 4, 3)), ST_ILLEGAL, ILL["MAGIC"])
    emit("ill_version", base.build(header=(MAGIC, 2, 12, 4, 3)), ST_ILLEGAL, ILL["MAGIC"])
    emit("ill_logn", base.build(header=(MAGIC, VERSION, 11, 4, 3)), ST_ILLEGAL, ILL["LOGN"])
    emit("ill_logn_high", base.build(header=(MAGIC, VERSION, 17, 4, 3)), ST_ILLEGAL, ILL["LOGN"])
    emit("ill_counts_q", base.build(header=(MAGIC, VERSION, 12, 49, 3)), ST_ILLEGAL, ILL["COUNTS"])
    emit("ill_counts_p", base.build(header=(MAGIC, VERSION, 12, 4, 0)), ST_ILLEGAL, ILL["COUNTS"])
    q, mu, psi, psi_inv = base.q[2], base.mu[2], base.psi[2], base.psi_inv[2]
    emit("ill_q_range", base.build(prime_patch={2: [q + (1 << 36), mu, psi, psi_inv]}), ST_ILLEGAL,
         ILL["Q_RANGE"])
    q_bad = q + (1 << 12)
    emit("ill_q_mod", base.build(prime_patch={2: [q_bad, (1 << 72) // q_bad, psi % q_bad, psi_inv % q_bad]}),
         ST_ILLEGAL, ILL["Q_MOD"])
    emit("ill_barrett", base.build(prime_patch={2: [q, mu + 1, psi, psi_inv]}), ST_ILLEGAL, ILL["BARRETT"])
    emit("ill_psi", base.build(prime_patch={2: [q, mu, psi * psi % q, psi_inv]}), ST_ILLEGAL, ILL["PSI"])
    emit("ill_psi_high", base.build(prime_patch={2: [q, mu, psi + q, psi_inv]}), ST_ILLEGAL, ILL["PSI"])
    emit("ill_psi_inv", base.build(prime_patch={2: [q, mu, psi, (psi_inv + 1) % q]}), ST_ILLEGAL,
         ILL["PSI_INV"])
    emit("ill_table", base.build(table_patch={(5, 1): (base.table(5, 1) + 1) % base.q[1]}), ST_ILLEGAL,
         ILL["TABLE"])
    emit("ill_table_high", base.build(table_patch={(0, 6): base.table(0, 6) + base.q[6]}), ST_ILLEGAL,
         ILL["TABLE"])
    keydir = list(base.keydir)
    keydir[4] = (1, 3, 1, 0)
    emit("ill_keydir_alpha", base.build(keydir=keydir), ST_ILLEGAL, ILL["KEYDIR"])
    keydir = list(base.keydir)
    keydir[7] = (2, 4, 1, 0)
    emit("ill_keydir_lmax", base.build(keydir=keydir), ST_ILLEGAL, ILL["KEYDIR"])
    keydir = list(base.keydir)
    keydir[0] = (1, 0, 2, 0)
    emit("ill_keydir_galois", base.build(keydir=keydir), ST_ILLEGAL, ILL["KEYDIR"])
    keydir = list(base.keydir)
    keydir[15] = (7, 0, 1, 0)
    emit("ill_keydir_dnum", base.build(keydir=keydir), ST_ILLEGAL, ILL["KEYDIR"])
    # Two failures report the lower code
    emit("ill_two", base.build(prime_patch={1: [base.q[1], base.mu[1], base.psi[1], 0]},
                               table_patch={(2, 3): 5}), ST_ILLEGAL, ILL["PSI_INV"])
    data = base.build()
    data[1000] ^= 0x10
    emit("bad_crc", data, ST_CRC, 0)
    emit("base_ok", base.build(), ST_OK, 0)
    manifest.close()
    print("done", flush=True)


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "build/param/images")
