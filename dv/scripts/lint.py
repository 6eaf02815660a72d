#!/usr/bin/env python3
"""Lint every unit and every shipped build with Verilator -Wall and slang, check the Verible format of the RTL
and its checkers, and compile the register header."""
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

from flow import ROOT, builds, fail

LIBS = ["rtl/common", "rtl/units"]


def run(cmd):
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    except OSError as err:
        return 127, f"cannot run {cmd[0]}: {err}"
    return proc.returncode, proc.stdout


# The header check holds static assertions on the interface specification's values
def header_checks():
    compiler = os.environ.get("CC", "gcc")
    return [("header sw/gb_regs.h", [compiler, "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                     "-fsyntax-only", "-Isw", "dv/sw/gb_regs_check.c"])]


def unit_checks(path):
    module = os.path.splitext(os.path.basename(path))[0]
    lib_v = sum((["-y", lib] for lib in LIBS), [])
    lib_s = sum((["-y", lib] for lib in LIBS), []) + ["--libext", ".v"]
    return [
        (f"verilator {module}", ["verilator", "--lint-only", "-Wall", "-Irtl/include", *lib_v,
                                 "--top-module", module, path]),
        (f"slang {module}", ["slang", "-q", "-Irtl/include", *lib_s, "--top", module, path]),
    ]


# A file that verible-verilog-format would change fails, and so does a missing formatter
def format_checks():
    sources = sorted(set(glob.glob(os.path.join(ROOT, "rtl/**/*.v"), recursive=True)
                         + glob.glob(os.path.join(ROOT, "rtl/**/*.sv"), recursive=True)
                         + glob.glob(os.path.join(ROOT, "rtl/include/*.vh"))))
    return [(f"verible {os.path.relpath(path, ROOT)}",
             ["verible-verilog-format", "--verify", os.path.relpath(path, ROOT)]) for path in sources]


def build_checks(name, flist, ksr):
    params = [f"-GKSR={ksr}"]
    checks = [
        (f"verilator build {name}", ["verilator", "--lint-only", "-Wall", *params,
                                     "-f", flist, "--top-module", "gb_top"]),
        (f"slang build {name}", ["slang", "-q", *params, "-f", flist, "--top", "gb_top"]),
    ]
    if os.path.exists(os.path.join(ROOT, "rtl/gb_sva.f")):
        own = f"rtl/gb_sva_{name}.f"
        extra = ["-f", own] if os.path.exists(os.path.join(ROOT, own)) else []
        checks.append((f"verilator checkers {name}",
                       ["verilator", "--lint-only", "--assert", "-Wno-fatal", *params, "-f", flist,
                        "-f", "rtl/gb_sva.f", *extra, "--top-module", "gb_top"]))
    return checks


def main(args):
    try:
        shipped = builds(args)
    except ValueError as err:
        return fail(f"FAIL {err}")
    checks = header_checks() + format_checks()
    for name, flist, ksr in shipped:
        checks += build_checks(name, flist, ksr)
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl/common/*.v")) + glob.glob(os.path.join(ROOT, "rtl/units/*.v"))):
        checks += unit_checks(os.path.relpath(path, ROOT))
    print(f"[{time.strftime('%H:%M:%S')}] {len(checks)} lint checks", flush=True)
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=int(os.environ.get("JOBS", "2")) * 2) as pool:
        futures = {pool.submit(run, cmd): name for name, cmd in checks}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            rc, out = future.result()
            if rc == 0:
                passed += 1
                print(f"PASS {name}", flush=True)
            else:
                failed += 1
                print(f"FAIL {name}", flush=True)
                print("\n".join("    " + line for line in out.strip().splitlines()[:40]))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
