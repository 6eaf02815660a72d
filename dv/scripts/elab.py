#!/usr/bin/env python3
"""Elaborate each shipped build and unit in Yosys and reject latches, loops and bad drivers."""
import concurrent.futures
import glob
import os
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILDS = {"gb_ks.f": "-G KSR=0", "gb_ksr.f": "-G KSR=1"}


def flist_files(flist):
    files = []
    for line in open(os.path.join(ROOT, flist)):
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            files.append(line)
    return files


def script_for(top, files, params=""):
    return "\n".join([
        # Read the behavioral RAM bodies; the macro mapping is checked by the flow
        f"read_slang -U SYNTHESIS -I rtl/include {params} --top {top} " + " ".join(files),
        f"hierarchy -check -top {top}",
        "proc",
        "flatten",
        "opt_clean",
        "check -assert -noinit",
        "select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr",
        "stat -top " + top,
    ]) + "\n"


def elaborate(name, script):
    with tempfile.NamedTemporaryFile("w", suffix=".ys", delete=False) as handle:
        handle.write(script)
        path = handle.name
    proc = subprocess.run(["yosys", "-q", "-l", "/dev/stdout", "-s", path], cwd=ROOT,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          env=dict(os.environ, TMPDIR="/tmp"))
    os.unlink(path)
    return proc.returncode, proc.stdout


def main():
    jobs = []
    units = sorted(glob.glob(os.path.join(ROOT, "rtl/units/*.v")))
    common = sorted(glob.glob(os.path.join(ROOT, "rtl/common/*.v")))
    all_files = [os.path.relpath(p, ROOT) for p in common + units]
    for path in common + units:
        module = os.path.splitext(os.path.basename(path))[0]
        jobs.append((f"unit {module}", script_for(module, all_files)))
    builds = [f for f in BUILDS if os.path.exists(os.path.join(ROOT, "rtl", f))]
    for flist in builds:
        jobs.append((f"build {flist}", script_for("gb_top", flist_files(f"rtl/{flist}"), BUILDS[flist])))
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=int(os.environ.get("JOBS", "2"))) as pool:
        futures = {pool.submit(elaborate, name, script): name for name, script in jobs}
        for future in futures:
            name = futures[future]
            rc, out = future.result()
            bad = [l for l in out.splitlines() if "Warning" in l or "ERROR" in l]
            if rc == 0 and not bad:
                passed += 1
                print(f"PASS {name}", flush=True)
            else:
                failed += 1
                print(f"FAIL {name}", flush=True)
                print("\n".join("    " + line for line in (bad or out.strip().splitlines())[:30]))
    if not builds:
        failed += 1
        print("FAIL no shipped build to elaborate")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
