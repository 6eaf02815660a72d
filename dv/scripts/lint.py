#!/usr/bin/env python3
"""Lint every unit and every shipped build with Verilator -Wall and slang."""
import concurrent.futures
import glob
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILDS = {"gb_ks.f": ["-GKSR=0"], "gb_ksr.f": ["-GKSR=1"]}
LIBS = ["rtl/common", "rtl/units"]


def run(cmd):
    proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return proc.returncode, proc.stdout


def unit_checks(path):
    module = os.path.splitext(os.path.basename(path))[0]
    lib_v = sum((["-y", lib] for lib in LIBS), [])
    lib_s = sum((["-y", lib] for lib in LIBS), []) + ["--libext", ".v"]
    return [
        (f"verilator {module}", ["verilator", "--lint-only", "-Wall", "-Irtl/include", *lib_v,
                                 "--top-module", module, path]),
        (f"slang {module}", ["slang", "-q", "-Irtl/include", *lib_s, "--top", module, path]),
    ]


def build_checks(flist, params):
    checks = [
        (f"verilator build {flist}", ["verilator", "--lint-only", "-Wall", *params,
                                      "-f", f"rtl/{flist}", "--top-module", "gb_top"]),
        (f"slang build {flist}", ["slang", "-q", *params, "-f", f"rtl/{flist}", "--top", "gb_top"]),
    ]
    if os.path.exists(os.path.join(ROOT, "rtl/gb_sva.f")):
        checks.append((f"verilator checkers {flist}",
                       ["verilator", "--lint-only", "--assert", "-Wno-fatal", *params, "-f", f"rtl/{flist}",
                        "-f", "rtl/gb_sva.f", "--top-module", "gb_top"]))
    return checks


def main():
    checks = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl/common/*.v")) + glob.glob(os.path.join(ROOT, "rtl/units/*.v"))):
        checks += unit_checks(os.path.relpath(path, ROOT))
    builds = [f for f in BUILDS if os.path.exists(os.path.join(ROOT, "rtl", f))]
    for flist in builds:
        checks += build_checks(flist, BUILDS[flist])
    if not builds:
        print("no build file list (rtl/gb_ks.f) yet: only units are linted")
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=int(os.environ.get("JOBS", "2")) * 2) as pool:
        futures = {pool.submit(run, cmd): name for name, cmd in checks}
        for future in futures:
            name = futures[future]
            rc, out = future.result()
            if rc == 0:
                passed += 1
                print(f"PASS {name}", flush=True)
            else:
                failed += 1
                print(f"FAIL {name}", flush=True)
                print("\n".join("    " + line for line in out.strip().splitlines()[:40]))
    if not builds:
        failed += 1
        print("FAIL no shipped build to lint")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
