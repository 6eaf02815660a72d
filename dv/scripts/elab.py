#!/usr/bin/env python3
"""Elaborate each shipped build in Yosys and reject latches, loops and bad drivers."""
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import tempfile
import time

from flow import ROOT, builds, fail, flist_files

# Scratchpad rows of the 4 MiB configuration, which elaborates in minutes rather than the full 4,864
SPAD_ROWS = 304


def script_for(tops, files, params=""):
    return "\n".join([
        # Read the behavioral RAM bodies; the macro mapping is checked by the flow
        f"read_slang -U SYNTHESIS -I rtl/include {params} " + " ".join(f"--top {t}" for t in tops)
        + " " + " ".join(files),
        "hierarchy -check" + (f" -top {tops[0]}" if len(tops) == 1 else ""),
        "proc",
        "flatten",
        "opt_clean",
        "check -assert -noinit",
        "select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr",
        "stat",
    ]) + "\n"


def elaborate(name, script):
    print(f"[{time.strftime('%H:%M:%S')}] {name} started\n", end="", flush=True)
    start = time.time()
    with tempfile.NamedTemporaryFile("w", suffix=".ys", delete=False) as handle:
        handle.write(script)
        path = handle.name
    proc = subprocess.run(["yosys", "-q", "-l", "/dev/stdout", "-s", path], cwd=ROOT,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          env=dict(os.environ, TMPDIR="/tmp"))
    os.unlink(path)
    return proc.returncode, proc.stdout, time.time() - start


def main(args):
    try:
        shipped = builds(args)
    except ValueError as err:
        return fail(f"FAIL {err}")
    jobs = []
    covered = set()
    for name, flist, ksr in shipped:
        files = flist_files(flist)
        covered.update(files)
        jobs.append((f"build {name}", script_for(["gb_top"], files, f"-G KSR={ksr} -G SPAD_ROWS={SPAD_ROWS}")))

    # Modules that no shipped build reads are elaborated on their own, each at its defaults
    sources = sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, "rtl/common/*.v"))
                     + glob.glob(os.path.join(ROOT, "rtl/units/*.v")))
    rest = [p for p in sources if p not in covered]
    modules = {os.path.splitext(os.path.basename(p))[0]: open(os.path.join(ROOT, p)).read() for p in rest}
    tops = [m for m in modules if not any(re.search(rf"\b{m}\b", text) for o, text in modules.items() if o != m)]
    if rest:
        jobs.append((f"modules outside every build ({', '.join(tops)})", script_for(tops, sources)))

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(jobs)) as pool:
        futures = {pool.submit(elaborate, name, script): name for name, script in jobs}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            rc, out, took = future.result()
            bad = [l for l in out.splitlines() if "Warning" in l or "ERROR" in l]
            if rc == 0 and not bad:
                passed += 1
                print(f"[{time.strftime('%H:%M:%S')}] PASS {name} in {took:.0f} s", flush=True)
            else:
                failed += 1
                why = f"exit code {rc}" if rc >= 0 else f"killed by signal {-rc}" + (", likely out of memory" if rc == -9 else "")
                print(f"[{time.strftime('%H:%M:%S')}] FAIL {name} in {took:.0f} s ({why})", flush=True)
                print("\n".join("    " + line for line in (bad or out.strip().splitlines())[:30]))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
