#!/usr/bin/env python3
"""Run the gb_bconv testbench, then check the ModUp excess invariant over the CRT."""
import argparse
import re
import subprocess
import sys


def crt(residues, primes):
    """Return the integer in [0, prod(primes)) with the given residues."""
    modulus = 1
    for prime in primes:
        modulus *= prime
    value = 0
    for residue, prime in zip(residues, primes):
        part = modulus // prime
        value += residue * part * pow(part, -1, prime)
    return value % modulus, modulus


def check_excess(path, stride):
    """Every converted value must equal x + e*Q for one e in [0, S) across all targets."""
    passed = failed = 0
    cases = []
    with open(path) as handle:
        case = None
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "case":
                case = {"name": words[1], "sources": int(words[2]), "src": [], "tgt": []}
            elif words[0] == "src":
                case["src"].append((int(words[1]), [int(w) for w in words[2:]]))
            elif words[0] == "tgt":
                case["tgt"].append((int(words[1]), [int(w) for w in words[2:]]))
            elif words[0] == "end":
                cases.append(case)
    for case in cases:
        primes = [p for p, _ in case["src"]]
        coefs = len(case["src"][0][1])
        bad = 0
        worst = 0
        for index in range(0, coefs, stride):
            x, modulus = crt([vals[index] for _, vals in case["src"]], primes)
            found = None
            for excess in range(case["sources"]):
                lifted = x + excess * modulus
                if all(vals[index] == lifted % qt for qt, vals in case["tgt"]):
                    found = excess
                    break
            if found is None:
                bad += 1
            else:
                worst = max(worst, found)
        ok = bad == 0
        print(f"  excess {case['name']}: {len(case['tgt'])} targets, largest e = {worst} "
              f"of at most {case['sources'] - 1}, {'ok' if ok else f'{bad} coefficients outside'}",
              flush=True)
        if ok:
            passed += 1
        else:
            failed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--dump", required=True)
    parser.add_argument("--suite", default="quick")
    parser.add_argument("--logn", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    cmd = [args.sim, "+verilator+rand+reset+2", f"+suite={args.suite}", f"+logn={args.logn}",
           f"+seed={args.seed}", f"+dump={args.dump}"]
    print("running " + " ".join(cmd), flush=True)
    proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    sim_passed = sim_failed = None
    for line in proc.stdout:
        match = re.match(r"^(\d+) passed, (\d+) failed$", line.strip())
        if match:
            sim_passed, sim_failed = int(match.group(1)), int(match.group(2))
        else:
            print(line, end="", flush=True)
    rc = proc.wait()
    if sim_passed is None:
        print(f"testbench ended with code {rc} and no summary")
        sim_passed, sim_failed = 0, 1
    elif rc != 0 and sim_failed == 0:
        print(f"testbench ended with code {rc}")
        sim_failed = 1

    print("checking the excess invariant", flush=True)
    try:
        ex_passed, ex_failed = check_excess(args.dump, 1 if args.logn <= 12 else 16)
    except (OSError, KeyError, ValueError) as err:
        print(f"cannot check the excess invariant: {err}")
        ex_passed, ex_failed = 0, 1
    if ex_passed + ex_failed == 0:
        print("no conversion was dumped for the excess check")
        ex_failed = 1

    passed = sim_passed + ex_passed
    failed = sim_failed + ex_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
