#!/usr/bin/env python3
"""Run the registered test targets and summarize them."""
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")


def load_known():
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main(names):
    if not names:
        print("no test targets registered")
        print("0 passed, 1 failed")
        return 1
    known = load_known()
    build = os.environ.get("BUILD", "build")
    log_dir = os.path.join(ROOT, build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    passed, failed, known_failed, surprises = [], [], [], []
    workers = max(1, int(os.environ.get("TEST_WORKERS", "1")))
    # Start the longest run first so the pool drains evenly
    names = sorted(names, key=lambda name: name != "top")

    def run_one(name):
        log_path = os.path.join(log_dir, name + ".log")
        print(f"[{time.strftime('%H:%M:%S')}] test-{name} started", flush=True)
        start = time.time()
        with open(log_path, "w") as log:
            rc = subprocess.call(["make", "--no-print-directory", f"test-{name}"],
                                 cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        return name, rc, time.time() - start, log_path

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for name, rc, took, log_path in pool.map(run_one, names):
            tail = open(log_path).read().strip().splitlines()[-3:]
            verdict = "PASS" if rc == 0 else "FAIL"
            if rc == 0:
                passed.append(name)
                if name in known:
                    surprises.append(name)
            elif name in known:
                verdict = "KNOWN FAIL"
                known_failed.append(name)
            else:
                failed.append(name)
            print(f"[{time.strftime('%H:%M:%S')}] test-{name} {verdict} in {took:.0f} s;"
                  f" last lines of {os.path.relpath(log_path, ROOT)}:", flush=True)
            for line in tail:
                print("      " + line)
    for name in known_failed:
        print(f"known failure, listed in dv/known_failures.txt: test-{name}: {known[name]}")
    for name in surprises:
        print(f"test-{name} passed but is listed as a known failure; remove it from the list")
    print(f"{len(known_failed)} of the failures are known and do not fail the run")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
