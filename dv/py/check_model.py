#!/usr/bin/env python3
"""Goby-FHE model cross-checks in Python integers."""

import argparse
import os
import random
import re
import subprocess
import sys
import time
import zlib
from fractions import Fraction

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gbref  # noqa: E402
import gen_params  # noqa: E402

SLOT = 0
CHECK_SLOT = 5
DESC_BASE = 0x0100_0000
BAD_IMAGE_BASE = 0x0200_0000
JOB_BASE = 0x2000_0000
JOB_STRIDE = 0x0200_0000
MODUP_NTT = 0x4000_0000
MODUP_COEFF = 0x4100_0000
SCRATCH = 0x5000_0000
ROT_STRIDE = 0x0040_0000

# Key directory: DNUM, LMAX, GALOIS
KEYSETS = [
    (1, 11, 1),     # dnum 1, one digit of 12 limbs
    (3, 10, 1),     # digits 4, 4, 3
    (2, 1, 1),      # level 1
    (2, 4, 1),      # digits 3, 2
    (3, 5, 5),      # rotations
    (3, 5, 8191),
]

# name, opcode, key set, R, level, rescale, add_c1, exact Python recomputation
JOBS = [
    ("ks dnum=1 l=11", gbref.OP_KS, 0, 0, 11, False, True, False),
    ("ks fused K=12 l=10 short digit", gbref.OP_KS, 1, 0, 10, True, True, True),
    ("ks l=9 without c1", gbref.OP_KS, 1, 0, 9, False, False, False),
    ("ks rescale at level 1", gbref.OP_KS, 2, 0, 1, True, True, True),
    ("ks l=4 short digit", gbref.OP_KS, 3, 0, 4, False, True, True),
    ("rot R=2 l=5 rescale", gbref.OP_ROT, 4, 2, 5, True, False, True),
]

# name, key set, R, level, rescale: rotations of an encrypted message
MESSAGE_JOBS = [
    ("rot message R=2 l=5 rescale", 4, 2, 5, True),
    ("rot message R=2 l=5 plain", 4, 2, 5, False),
]
MESSAGE_SCALE = 1 << 56
MESSAGE_MAX = 255


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, info=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print("%s %s%s" % ("PASS" if ok else "FAIL", name, (" (" + info + ")") if info else ""),
              flush=True)


def bound(img, level, dnum, rescale):
    """ModDown error bound of the arithmetic guide."""
    _, digits = gbref.digit_partition(level, dnum)
    big_p = 1
    for k in range(img.np):
        big_p *= img.primes[img.p_index(k)]
    spread = 0
    for digit in digits:
        q_digit = 1
        for i in digit:
            q_digit *= img.primes[i]
        spread += len(digit) * q_digit
    h = gbref.SECRET_WEIGHT
    if rescale:
        return (Fraction(1, 2) + Fraction(img.n * gbref.ERROR_ETA * spread,
                                          big_p * img.primes[level]) + (img.np + 1) * (1 + h))
    return Fraction(img.n * gbref.ERROR_ETA * spread, big_p) + img.np * (1 + h)


def crt_error(img, level, rescale, secret, galois, x, c0, c1, out0, out1):
    """Largest |c0' + c1'*s - expected| over the output basis, with the expected value
    (c0 + c1*s + x*s^2), its rotation, or its quotient by q_l rounded."""
    n = img.n
    crt_in = gbref.Crt(img.primes[:level + 1])
    big_x = crt_in.combine(x)
    big_c0 = crt_in.combine(c0)
    modulus = crt_in.modulus
    if galois is None:
        total = gbref.mul_sparse(gbref.mul_sparse(big_x, secret), secret)
        total = [a + b for a, b in zip(total, big_c0)]
        if c1 is not None:
            total = [a + b for a, b in zip(total, gbref.mul_sparse(crt_in.combine(c1), secret))]
    else:
        rotated_s = gbref.automorphism_coeff(secret, galois)
        total = gbref.mul_sparse(gbref.automorphism_coeff(big_x, galois), rotated_s)
        total = [a + b for a, b in zip(total, gbref.automorphism_coeff(big_c0, galois))]
    total = [a % modulus for a in total]
    out_limbs = level if rescale else level + 1
    crt_out = gbref.Crt(img.primes[:out_limbs])
    if rescale:
        ql = img.primes[level]
        expected = [(2 * m + ql) // (2 * ql) for m in total]
    else:
        expected = total
    coeff0 = [gbref.intt(out0[i], img.primes[i], img.psi[i], img.logn) for i in range(out_limbs)]
    coeff1 = [gbref.intt(out1[i], img.primes[i], img.psi[i], img.logn) for i in range(out_limbs)]
    big0 = crt_out.combine(coeff0)
    big1 = crt_out.combine(coeff1)
    phase = gbref.mul_sparse(big1, secret)
    worst = 0
    for i in range(n):
        diff = gbref.centered(big0[i] + phase[i] - expected[i], crt_out.modulus)
        worst = max(worst, abs(diff))
    return worst


def decrypt(img, out_limbs, secret, out0, out1):
    """c0' + c1'*s over the output basis, centered."""
    crt = gbref.Crt(img.primes[:out_limbs])
    coeff0 = [gbref.intt(out0[i], img.primes[i], img.psi[i], img.logn) for i in range(out_limbs)]
    coeff1 = [gbref.intt(out1[i], img.primes[i], img.psi[i], img.logn) for i in range(out_limbs)]
    phase = gbref.mul_sparse(crt.combine(coeff1), secret)
    return [gbref.centered(a + b, crt.modulus) for a, b in zip(crt.combine(coeff0), phase)], \
        crt.modulus


def message_error(img, level, rescale, secret, galois, plain, message, out0, out1):
    """Largest distance of the decrypted output from sigma_k(scale*m + e), divided by q_l
    when fused, and whether rounding it back recovers sigma_k(m)."""
    out_limbs = level if rescale else level + 1
    got, modulus = decrypt(img, out_limbs, secret, out0, out1)
    rotated = gbref.automorphism_coeff(plain, galois)
    divisor = img.primes[level] if rescale else 1
    expected = [(2 * v + divisor) // (2 * divisor) for v in rotated]
    worst = max(abs(gbref.centered(g - e, modulus)) for g, e in zip(got, expected))
    decoded = [(2 * g * divisor + MESSAGE_SCALE) // (2 * MESSAGE_SCALE) for g in got]
    return worst, decoded == gbref.automorphism_coeff(message, galois)


def run_selftest(res, command):
    """Stream the C++ self-test and fold its counts into ours."""
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, text=True)
    last = ""
    for line in proc.stdout:
        if re.match(r"^\d+ passed, \d+ failed$", line.strip()):
            last = line.strip()
        else:
            print("selftest: " + line.rstrip(), flush=True)
    proc.wait()
    match = re.match(r"^(\d+) passed, (\d+) failed$", last)
    if match is None:
        res.check("model self-test ran to its summary", False, "exit code %d" % proc.returncode)
        return
    res.passed += int(match.group(1))
    res.failed += int(match.group(2))
    if proc.returncode != 0 and int(match.group(2)) == 0:
        res.check("model self-test exit code", False, "exit code %d" % proc.returncode)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cli", help="model command line binary; without it only the "
                        "self-test runs")
    parser.add_argument("--work", default="build/model/py", help="folder for generated files")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--selftest", help="model self-test binary, run first")
    parser.add_argument("--cases", help="folder of generated inputs for the self-test")
    parser.add_argument("--sweep", type=int, action="append", default=[],
                        help="run the self-test's level sweep at this log2 N instead")
    args = parser.parse_args()
    res = Results()
    if args.selftest:
        if args.sweep:
            for logn in args.sweep:
                run_selftest(res, [args.selftest, "--sweep", str(logn)])
        else:
            run_selftest(res, [args.selftest] + ([args.cases] if args.cases else []))
    if args.cli:
        cross_check(args, res)
    elif not args.selftest:
        res.check("something to run", False, "give --selftest or --cli")
    print("%d passed, %d failed" % (res.passed, res.failed))
    return 0 if res.failed == 0 else 1


def cross_check(args, res):
    """Model against Python integers, hashlib and zlib through the command line tool."""
    os.makedirs(args.work, exist_ok=True)
    rng = random.Random(args.seed)
    start = time.time()

    # Check the Python transforms on their own
    img = gen_params.make_image(12, 12, 12, KEYSETS, args.seed)
    top = len(img.primes) - 1
    q_top = max(img.primes)
    m_top = img.primes.index(q_top)
    sample = [rng.randrange(q_top) for _ in range(img.n)]
    sample[:4] = [q_top - 1] * 4
    transformed = gbref.ntt(sample, q_top, img.psi[m_top], img.logn)
    res.check("python ntt matches evaluation",
              all(transformed[j] == gbref.ntt_point(sample, q_top, img.psi[m_top], img.logn, j)
                  for j in (0, 1, 2, 1000, img.n - 1)))
    res.check("python ntt then intt identity",
              gbref.intt(transformed, q_top, img.psi[m_top], img.logn) == sample)
    res.check("python packing round trip",
              gbref.unpack_limb(gbref.pack_limb(sample), img.logn) == sample)

    # Check that automorphisms move whole lines with an affine lane map
    structured = True
    for k in (3, 5, 25, 2 * img.n - 1):
        amap = gbref.automorphism_map(img.logn, k)
        for line in range(img.n // 256):
            sources = amap[256 * line:256 * line + 256]
            offsets = {(gbref.bitrev(w & 255, 8) - k * gbref.bitrev(u, 8)) % 256
                       for u, w in enumerate(sources)}
            structured = structured and len({w >> 8 for w in sources}) == 1 and len(offsets) == 1
    res.check("python automorphism moves lines with an affine lane map", structured)

    # Image, secret and keys
    print("building image and keys, %d basis primes, top prime %d" % (top + 1, q_top), flush=True)
    mem = gbref.Memory()
    image = img.encode()
    mem.write(gen_params.IMAGE_ADDR, image)
    secret = gbref.ternary(rng, img.n)
    keys = gen_params.make_keys(mem, img, secret, rng)
    print("keys done after %.1f s" % (time.time() - start), flush=True)

    script = ["engine 1 4864", "mem-load %s" % os.path.join(args.work, "in.seg")]
    expect = []
    desc_index = [0]

    def add_desc(raw, handler, queue=0, errors=()):
        addr = DESC_BASE + 64 * desc_index[0]
        mem.write(addr, raw)
        script.extend(errors)
        script.append("job %d %d %d" % (queue, desc_index[0], addr))
        if errors:
            script.append("err-clear")
        expect.append(handler)
        desc_index[0] += 1

    def expect_record(name, status, detail=0, gen=None, rots=0, slot=SLOT):
        def handler(line):
            rec = gbref.parse_record(line)
            ok = rec["status"] == status and rec["detail"] == detail and rec["rots_done"] == rots
            ok = ok and (gen is None or rec["gen"] == gen) and rec["slot"] == slot
            res.check(name, ok, line.strip())
        return handler

    # Load the job slot
    add_desc(gbref.descriptor(gbref.OP_PARAM_LOAD, slot=SLOT, input_addr=gen_params.IMAGE_ADDR,
                              host_tag=1),
             expect_record("load job slot", gbref.ST["OK"], gen=1))

    # Jobs
    size = gbref.limb_bytes(img.logn)
    job_data = []
    for index, (name, opcode, keyset, rots, level, rescale, add_c1, exact) in enumerate(JOBS):
        base = JOB_BASE + index * JOB_STRIDE
        addrs = {"input": base, "c0": base + 0x400000, "c1": base + 0x800000,
                 "dest": base + 0xC00000}
        x = gen_params.random_poly(rng, img, level + 1)
        c0 = gen_params.random_poly(rng, img, level + 1)
        c1 = gen_params.random_poly(rng, img, level + 1)
        x_ntt = gen_params.to_ntt(img, x)
        c0_ntt = gen_params.to_ntt(img, c0)
        c1_ntt = gen_params.to_ntt(img, c1)
        mem.write_poly(addrs["input"], x_ntt)
        mem.write_poly(addrs["c0"], c0_ntt)
        mem.write_poly(addrs["c1"], c1_ntt)
        job_data.append((x, c0, c1, x_ntt, c0_ntt, c1_ntt, addrs))
        raw = gbref.descriptor(opcode, slot=SLOT, keyset=keyset, rots=rots, level=level,
                               rescale=rescale, add_c1=add_c1, input_addr=addrs["input"],
                               c0=addrs["c0"], c1=addrs["c1"], dest=addrs["dest"],
                               stride=ROT_STRIDE, host_tag=100 + index)
        add_desc(raw, expect_record(name + " status", gbref.ST["OK"], gen=1,
                                    rots=rots if opcode == gbref.OP_ROT else 0))
        out_limbs = level if rescale else level + 1
        for r in range(max(rots, 1)):
            dest = addrs["dest"] + r * ROT_STRIDE
            script.append("mem-save %s %d %d" % (os.path.join(args.work, "job%d_%d.seg" % (index, r)),
                                                 dest, 2 * out_limbs * size))

    # Rotations of an encrypted message, c0 = -c1*s + scale*m + e
    message_data = []
    for index, (name, keyset, rots, level, rescale) in enumerate(MESSAGE_JOBS):
        base = JOB_BASE + (len(JOBS) + index) * JOB_STRIDE
        addrs = {"input": base, "c0": base + 0x400000, "dest": base + 0xC00000}
        message = [rng.randint(-MESSAGE_MAX, MESSAGE_MAX) for _ in range(img.n)]
        plain = [MESSAGE_SCALE * m + e for m, e in zip(message, gbref.binomial(rng, img.n))]
        c1 = gen_params.random_poly(rng, img, level + 1)
        c0 = []
        for i in range(level + 1):
            q = img.primes[i]
            mask = gbref.mul_sparse(c1[i], secret, q)
            c0.append([(p - x) % q for p, x in zip(plain, mask)])
        mem.write_poly(addrs["input"], gen_params.to_ntt(img, c1))
        mem.write_poly(addrs["c0"], gen_params.to_ntt(img, c0))
        message_data.append((message, plain, addrs))
        raw = gbref.descriptor(gbref.OP_ROT, slot=SLOT, keyset=keyset, rots=rots, level=level,
                               rescale=rescale, input_addr=addrs["input"], c0=addrs["c0"],
                               dest=addrs["dest"], stride=ROT_STRIDE, host_tag=200 + index)
        add_desc(raw, expect_record(name + " status", gbref.ST["OK"], gen=1, rots=rots))
        out_limbs = level if rescale else level + 1
        for r in range(rots):
            script.append("mem-save %s %d %d" % (os.path.join(args.work, "msg%d_%d.seg" % (index, r)),
                                                 addrs["dest"] + r * ROT_STRIDE,
                                                 2 * out_limbs * size))

    # Launch rejections and a key read error
    job1 = job_data[1][6]
    add_desc(gbref.descriptor(gbref.OP_KS, slot=SLOT, keyset=1, level=7,
                              input_addr=job1["input"], c0=job1["c0"], dest=SCRATCH),
             expect_record("reject partition", gbref.ST["BAD_PARTITION"], gen=1))
    add_desc(gbref.descriptor(gbref.OP_KS, slot=SLOT, keyset=0, level=12,
                              input_addr=job1["input"], c0=job1["c0"], dest=SCRATCH),
             expect_record("reject level", gbref.ST["BAD_LEVEL"], gen=1))
    add_desc(gbref.descriptor(gbref.OP_KS, slot=SLOT, keyset=9, level=1,
                              input_addr=job1["input"], c0=job1["c0"], dest=SCRATCH),
             expect_record("reject key set", gbref.ST["BAD_KEYSET"], gen=1))
    key_limb = img.keysets[0][3] + 13 * size
    add_desc(gbref.descriptor(gbref.OP_KS, slot=SLOT, keyset=0, level=11,
                              input_addr=job1["input"], c0=job1["c0"], dest=SCRATCH),
             expect_record("key read error", gbref.ST["MEM_ERROR"], detail=3 | 1 << 2, gen=1),
             errors=["err-read 2 %d 1024 3" % (key_limb + 2048)])
    script.append("mem-save %s %d %d" % (os.path.join(args.work, "scratch.seg"), SCRATCH,
                                         24 * size))

    # Image checks on their own slot
    def load_check(name, raw_image, status, detail, gen, errors=()):
        addr = BAD_IMAGE_BASE + 0x10000 * load_check.count
        load_check.count += 1
        mem.write(addr, raw_image)
        add_desc(gbref.descriptor(gbref.OP_PARAM_LOAD, slot=CHECK_SLOT, input_addr=addr,
                                  host_tag=7),
                 expect_record("image " + name, status, detail=detail, gen=gen, slot=CHECK_SLOT),
                 queue=2, errors=errors)
    load_check.count = 0

    def mutated(change, header=None):
        copy = gen_params.make_image(12, 12, 12, KEYSETS, args.seed)
        change(copy)
        return copy.encode(header=header)

    illegal = gbref.ST["PARAM_ILLEGAL"]
    load_check("good", image, gbref.ST["OK"], 0, 1)
    header = (gbref.IMG_MAGIC, gbref.IMG_VERSION, img.logn, img.nq, img.np)
    load_check("magic", mutated(lambda i: None, (0x12345678,) + header[1:]), illegal,
               gbref.ILL["MAGIC"], 1)
    load_check("version", mutated(lambda i: None, header[:1] + (2,) + header[2:]), illegal,
               gbref.ILL["MAGIC"], 1)
    load_check("logn", mutated(lambda i: None, header[:2] + (17,) + header[3:]), illegal,
               gbref.ILL["LOGN"], 1)
    load_check("counts", mutated(lambda i: None, header[:3] + (49, img.np)), illegal,
               gbref.ILL["COUNTS"], 1)

    def set_prime(index, value):
        def change(i):
            i.primes[index] = value
        return change
    load_check("q at 2^35", mutated(set_prime(3, 1 << 35)), illegal, gbref.ILL["Q_RANGE"], 1)
    load_check("q not 1 mod 2N", mutated(set_prime(4, img.primes[4] + 2 * img.n // 2)), illegal,
               gbref.ILL["Q_MOD"], 1)

    def bump_mu(i):
        i.mu[20] += 1
    load_check("barrett", mutated(bump_mu), illegal, gbref.ILL["BARRETT"], 1)

    def square_psi(i):
        i.psi[7] = i.psi[7] ** 2 % i.primes[7]
        i.psi_inv[7] = pow(i.psi[7], -1, i.primes[7])
    load_check("psi of order N", mutated(square_psi), illegal, gbref.ILL["PSI"], 1)

    def bad_psi_inv(i):
        i.psi_inv[15] = i.psi[15]
    load_check("psi inverse", mutated(bad_psi_inv), illegal, gbref.ILL["PSI_INV"], 1)

    def bad_table(i):
        i.table[(0, 13)] = (i.table[(0, 13)] + 1) % i.primes[13]
    load_check("table", mutated(bad_table), illegal, gbref.ILL["TABLE"], 1)

    def bad_lmax(i):
        i.keysets[9] = (2, 12, 1, 0)
    load_check("key set above L", mutated(bad_lmax), illegal, gbref.ILL["KEYDIR"], 1)

    def even_galois(i):
        i.keysets[9] = (2, 3, 4, 0)
    load_check("even Galois element", mutated(even_galois), illegal, gbref.ILL["KEYDIR"], 1)
    load_check("alpha above K", mutated(lambda i: None, header[:4] + (4,)), illegal,
               gbref.ILL["KEYDIR"], 1)
    broken = bytearray(image)
    broken[200 * 64 + 5] ^= 0x40
    load_check("crc", bytes(broken), gbref.ST["PARAM_CRC"], 0, 1)
    addr = BAD_IMAGE_BASE + 0x10000 * load_check.count
    load_check("read error", image, gbref.ST["PARAM_READ"], 2, 1,
               errors=["err-read 0 %d 64 2" % (addr + 64 * 400)])
    load_check("good again", image, gbref.ST["OK"], 0, 2)
    script.append("slot %d" % CHECK_SLOT)
    expect.append(lambda line: res.check("check slot state", line.split()[2:] ==
                                         ["valid=1", "active=0", "gen=2"], line.strip()))

    # ModUp excess, own limbs and target transforms
    modups = [(1, 10, 3, 0), (1, 10, 3, 2), (0, 11, 1, 0)]
    for index, (job, level, dnum, digit) in enumerate(modups):
        addrs = job_data[job][6]
        ntt_addr = MODUP_NTT + index * 0x400000
        coeff_addr = MODUP_COEFF + index * 0x400000
        script.append("modup %d %d %d %d %d %d %d" % (SLOT, level, dnum, digit, addrs["input"],
                                                      ntt_addr, coeff_addr))
        expect.append(lambda line: None)
        limbs = level + 1 + img.np
        script.append("mem-save %s %d %d %d %d" % (
            os.path.join(args.work, "modup%d.seg" % index), ntt_addr, limbs * size,
            coeff_addr, limbs * size))

    # Transforms, key expansion and CRC through the command line
    script.append("mem-load %s" % os.path.join(args.work, "sample.seg"))
    script.append("ntt %d %d %d" % (SLOT, m_top, SCRATCH))
    script.append("mem-save %s %d %d" % (os.path.join(args.work, "ntt.seg"), SCRATCH, size))
    script.append("intt %d %d %d" % (SLOT, m_top, SCRATCH))
    script.append("mem-save %s %d %d" % (os.path.join(args.work, "intt.seg"), SCRATCH, size))
    expect.extend([lambda line: None, lambda line: None])
    kexp_cases = [(0, 0, 0), (3, 1, top), (15, 5, m_top)]
    for index, (keyset, digit, m) in enumerate(kexp_cases):
        addr = SCRATCH + 0x100000 * (index + 1)
        script.append("kexp %d %d %d %d %d" % (SLOT, keyset, digit, m, addr))
        script.append("mem-save %s %d %d" % (os.path.join(args.work, "kexp%d.seg" % index), addr,
                                             size))

        def kexp_handler(line, keyset=keyset, digit=digit, m=m, index=index):
            coefs, used = gbref.expand_key_a(img.seeds[m], keyset, digit, img.primes[m],
                                             img.logn)
            data = gbref.read_segments(os.path.join(args.work, "kexp%d.seg" % index))[0][1]
            got = gbref.unpack_limb(data, img.logn)
            res.check("key expansion keyset %d digit %d limb %d against hashlib" %
                      (keyset, digit, m), got == coefs and line.split()[1] == "bytes=%d" % used,
                      line.strip())
        expect.append(kexp_handler)
    script.append("mem-load %s" % os.path.join(args.work, "sample.seg"))
    script.append("auto %d 25 %d 1" % (SLOT, SCRATCH))
    script.append("mem-save %s %d %d" % (os.path.join(args.work, "auto.seg"), SCRATCH, size))
    expect.append(lambda line: None)
    script.append("crc %d %d" % (gen_params.IMAGE_ADDR, gbref.IMG_CRC_OFFSET))
    expect.append(lambda line: res.check(
        "image crc against zlib", int(line.split()[1]) == zlib.crc32(image[:gbref.IMG_CRC_OFFSET]),
        line.strip()))

    # Run the model
    mem.save(os.path.join(args.work, "in.seg"))
    sample_mem = gbref.Memory()
    sample_mem.write(SCRATCH, gbref.pack_limb(sample))
    sample_mem.save(os.path.join(args.work, "sample.seg"))
    script_path = os.path.join(args.work, "script.txt")
    with open(script_path, "w") as f:
        f.write("\n".join(script) + "\n")
    print("running the model after %.1f s" % (time.time() - start), flush=True)
    run = subprocess.run([args.cli, "run", script_path], capture_output=True, text=True)
    lines = run.stdout.splitlines()
    res.check("model command line ran", run.returncode == 0 and len(lines) == len(expect),
              "rc %d, %d lines for %d expected %s" % (run.returncode, len(lines), len(expect),
                                                      run.stderr.strip()))
    for handler, line in zip(expect, lines):
        handler(line)
    print("model done after %.1f s" % (time.time() - start), flush=True)

    # Transforms against Python
    got = gbref.unpack_limb(gbref.read_segments(os.path.join(args.work, "ntt.seg"))[0][1],
                            img.logn)
    res.check("model ntt against python, prime %d" % q_top, got == transformed)
    got = gbref.unpack_limb(gbref.read_segments(os.path.join(args.work, "intt.seg"))[0][1],
                            img.logn)
    res.check("model ntt then intt identity", got == sample)

    # Automorphism as an NTT-domain index map: sigma_25(a) in NTT form
    got = gbref.unpack_limb(gbref.read_segments(os.path.join(args.work, "auto.seg"))[0][1],
                            img.logn)
    coeff = gbref.intt(sample, q_top, img.psi[m_top], img.logn)
    rotated = gbref.ntt([c % q_top for c in gbref.automorphism_coeff(coeff, 25)], q_top,
                        img.psi[m_top], img.logn)
    res.check("model automorphism against coefficient form", got == rotated)

    # ModUp excess: a multiple of Q_j in [0, alpha_j)
    for index, (job, level, dnum, digit) in enumerate(modups):
        segments = gbref.read_segments(os.path.join(args.work, "modup%d.seg" % index))
        limbs = level + 1 + img.np
        ext_ntt = gbref.poly_from(segments[0][1], img.logn, limbs)
        ext_coeff = gbref.poly_from(segments[1][1], img.logn, limbs)
        _, digits = gbref.digit_partition(level, dnum)
        own = digits[digit]
        x = job_data[job][0]
        basis = img.ext_basis(level)
        ok_own = all(ext_coeff[i] == x[i] for i in own)
        ok_ntt = all(ext_ntt[pos] == gbref.ntt(ext_coeff[pos], img.primes[m], img.psi[m], img.logn)
                     for pos, m in enumerate(basis) if m not in own and pos % 4 == 0)
        crt_digit = gbref.Crt([img.primes[i] for i in own])
        crt_ext = gbref.Crt([img.primes[m] for m in basis])
        value = crt_digit.combine([x[i] for i in own])
        extended = crt_ext.combine(ext_coeff)
        excess_ok = True
        worst = 0
        for v, e in zip(value, extended):
            quotient, remainder = divmod(e - v, crt_digit.modulus)
            excess_ok = excess_ok and remainder == 0 and 0 <= quotient < len(own)
            worst = max(worst, quotient)
        res.check("modup l=%d dnum=%d digit %d own limbs" % (level, dnum, digit), ok_own)
        res.check("modup l=%d dnum=%d digit %d targets in NTT form" % (level, dnum, digit), ok_ntt)
        res.check("modup l=%d dnum=%d digit %d excess multiple of Q_j below alpha" %
                  (level, dnum, digit), excess_ok, "largest excess %d, alpha %d" % (worst, len(own)))

    # Key read error wrote nothing
    data = gbref.read_segments(os.path.join(args.work, "scratch.seg"))[0][1]
    res.check("key read error leaves the destination untouched", data == bytes(len(data)))

    # Jobs: CRT bound and exact recomputation
    for index, (name, opcode, keyset, rots, level, rescale, add_c1, exact) in enumerate(JOBS):
        x, c0, c1, x_ntt, c0_ntt, c1_ntt, addrs = job_data[index]
        dnum = img.keysets[keyset][0]
        out_limbs = level if rescale else level + 1
        limit = bound(img, level, dnum, rescale)
        outputs = []
        for r in range(max(rots, 1)):
            data = gbref.read_segments(os.path.join(args.work, "job%d_%d.seg" % (index, r)))[0][1]
            out0 = gbref.poly_from(data, img.logn, out_limbs)
            out1 = gbref.poly_from(data[out_limbs * size:], img.logn, out_limbs)
            outputs.append((out0, out1))
            galois = img.keysets[keyset + r][2] if opcode == gbref.OP_ROT else None
            worst = crt_error(img, level, rescale, secret, galois, x, c0,
                              c1 if add_c1 else None, out0, out1)
            res.check("%s output %d within the ModDown bound" % (name, r), worst <= limit,
                      "error %d, bound %.1f" % (worst, float(limit)))
        if exact:
            if opcode == gbref.OP_ROT:
                sets = [(keyset + r, img.keysets[keyset + r][2]) for r in range(rots)]
            else:
                sets = [(keyset, None)]
            expected = gbref.key_switch(img, level, dnum, sets, x_ntt, c0_ntt,
                                        c1_ntt if add_c1 and opcode == gbref.OP_KS else None,
                                        keys, rescale)
            res.check("%s bit-exact to the python recomputation" % name, expected == outputs)
        print("job %d checked after %.1f s" % (index, time.time() - start), flush=True)

    # Each rotation decrypts to the rotated message times the scale
    for index, (name, keyset, rots, level, rescale) in enumerate(MESSAGE_JOBS):
        message, plain, _ = message_data[index]
        out_limbs = level if rescale else level + 1
        limit = bound(img, level, img.keysets[keyset][0], rescale)
        for r in range(rots):
            data = gbref.read_segments(os.path.join(args.work, "msg%d_%d.seg" % (index, r)))[0][1]
            out0 = gbref.poly_from(data, img.logn, out_limbs)
            out1 = gbref.poly_from(data[out_limbs * size:], img.logn, out_limbs)
            galois = img.keysets[keyset + r][2]
            worst, decoded = message_error(img, level, rescale, secret, galois, plain, message,
                                           out0, out1)
            res.check("%s output %d decrypts to sigma_%d of the message within the bound" %
                      (name, r, galois), worst <= limit,
                      "error %d, bound %.1f" % (worst, float(limit)))
            res.check("%s output %d decodes to sigma_%d of the message" % (name, r, galois),
                      decoded)
        print("message job %d checked after %.1f s" % (index, time.time() - start), flush=True)


if __name__ == "__main__":
    sys.exit(main())
