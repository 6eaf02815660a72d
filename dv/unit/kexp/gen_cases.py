#!/usr/bin/env python3
"""Write gb_kexp test commands and their expected limbs from hashlib's SHAKE128."""
import hashlib
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
from gbref import is_prime  # noqa: E402

BLOCK_BYTES = 168
CHUNK_BYTES = 5
COEF_MASK = (1 << 36) - 1


def primes_near(start, step, count, upward):
    """NTT primes q = 1 mod 2^17 walking away from start."""
    found = []
    q = (start // step) * step + 1
    if upward and q <= start:
        q += step
    while len(found) < count:
        if is_prime(q) and (1 << 35) < q < (1 << 36):
            found.append(q)
        q = q + step if upward else q - step
    return found


def expand(seed, keyset, digit, q, n):
    """First n accepted values and the SHAKE blocks they need."""
    message = seed + bytes([keyset, digit])
    length = n * CHUNK_BYTES * 3 + BLOCK_BYTES
    stream = hashlib.shake_128(message).digest(length)
    values = []
    offset = 0
    while len(values) < n:
        if offset + CHUNK_BYTES > len(stream):
            length *= 2
            stream = hashlib.shake_128(message).digest(length)
        chunk = int.from_bytes(stream[offset:offset + CHUNK_BYTES], "little") & COEF_MASK
        offset += CHUNK_BYTES
        if chunk < q:
            values.append(chunk)
    blocks = (offset + BLOCK_BYTES - 1) // BLOCK_BYTES
    return values, blocks


def main():
    out_path = sys.argv[1]
    rng = random.Random(20261220)
    high = primes_near((1 << 36) - 1, 1 << 17, 4, upward=False)
    low = primes_near(1 << 35, 1 << 17, 4, upward=True)
    groups = []

    # Directed: primes just under 2^36 and just over 2^35
    groups.append(("directed_high", [(12, high[0]), (13, high[1])]))
    groups.append(("directed_low", [(12, low[0]), (13, low[1])]))
    # Many limbs in flight on every lane, both kinds of prime, both sizes
    groups.append(("random_mix", [(rng.choice((12, 13)), rng.choice(high + low)) for _ in range(60)]))
    # Saturated rate: more commands than lanes, N = 2^13, q just under 2^36
    groups.append(("rate", [(13, rng.choice(high)) for _ in range(72)]))
    # Heavy scratchpad backpressure, which stalls samplers and permutations
    groups.append(("backpressure", [(rng.choice((12, 13)), rng.choice(high + low)) for _ in range(36)]))
    # Larger ring degrees, up to 256 lines per limb
    groups.append(("large_limbs", [(14, high[2]), (15, low[2]), (16, high[3])]))
    # Reset in mid-traffic, then a fresh set
    groups.append(("reset_traffic", [(12, rng.choice(high + low)) for _ in range(30)]))

    tag = 0
    slot = 0
    with open(out_path, "w") as out:
        out.write(f"groups {len(groups)}\n")
        for name, commands in groups:
            out.write(f"group {name} {len(commands)}\n")
            print(f"  {name}: {len(commands)} commands", flush=True)
            for logn, q in commands:
                seed = bytes(rng.randrange(256) for _ in range(32))
                keyset = rng.randrange(256)
                digit = rng.randrange(256)
                n = 1 << logn
                values, blocks = expand(seed, keyset, digit, q, n)
                lines = n // 256
                if slot + lines > 0xFFFF:
                    slot = 0
                out.write(f"cmd {tag} {logn} {q:x} {keyset} {digit} {slot} {blocks} {seed[::-1].hex()}\n")
                out.write(" ".join(f"{v:x}" for v in values) + "\n")
                tag = (tag + 1) & 0xFFF
                slot += lines
    print(f"wrote {out_path}")


if __name__ == "__main__":
    main()
