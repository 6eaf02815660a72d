#!/usr/bin/env python3
"""Measure line, branch and cover-point coverage of the unit tests and the quick top-level suite."""
import collections
import concurrent.futures
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import time

from flow import BUILD, ROOT, fail
from mutants import UNITS

WORK = os.path.join(BUILD, "coverage")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
TARGET = 90.0
HOOK = ["dv/coverage/gb_cov_dump.sv", os.path.join(ROOT, "dv/coverage/gb_cov_dump.cpp")]


def unit_of(path):
    # A bound checker counts with the unit it checks
    match = re.fullmatch(r"rtl/sva/(gb_\w+)_chk\.sv", path)
    if match:
        found = glob.glob(os.path.join(ROOT, "rtl", "*", match.group(1) + ".v"))
        path = os.path.relpath(found[0], ROOT) if found else path
    for unit, (_, globs, _) in UNITS.items():
        if any(fnmatch.fnmatch(path, g) for g in globs):
            return unit
    return "top" if path == "rtl/gb_top.v" else "common"


def read_exclusions():
    """Return {file: set of lines}; a row without a reason raises ValueError."""
    excluded = collections.defaultdict(set)
    for number, line in enumerate(open(EXCLUSIONS), start=1):
        if line.startswith("#") or not line.strip() or line.startswith("file\t"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 3 or not fields[2].strip() or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
            raise ValueError(f"dv/coverage/exclusions.tsv:{number}: expected file, lines and a reason")
        first, _, last = fields[1].partition("-")
        excluded[fields[0]].update(range(int(first), int(last or first) + 1))
    return excluded


def run_test(test):
    """Build and run one test with coverage; return (test, rc, seconds, data files)."""
    data = os.path.join(WORK, "data", test)
    shutil.rmtree(data, ignore_errors=True)
    os.makedirs(data)
    target = f"test-{test}"
    dry = subprocess.run(["make", "-n", target, f"BUILD={WORK}"], cwd=ROOT, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True).stdout
    tops = sorted(set(re.findall(r"--top-module (\S+)", dry)))
    bind = os.path.join(data, "bind.sv")
    with open(bind, "w") as handle:
        handle.write("".join(f"bind {top} gb_cov_dump u_cov_dump ();\n" for top in tops))
    extra = " ".join(["--coverage-line", "--coverage-user", *HOOK, bind])
    log = os.path.join(WORK, test + ".log")
    print(f"[{time.strftime('%H:%M:%S')}] {target} started", flush=True)
    start = time.time()
    with open(log, "w") as handle:
        rc = subprocess.call(["make", "--no-print-directory", target, f"BUILD={WORK}", f"VL_EXTRA={extra}"],
                             cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                             env=dict(os.environ, GB_COV_DIR=data))
    return test, rc, time.time() - start, sorted(glob.glob(os.path.join(data, "cov-*.dat")))


def parse(path):
    """Yield (fields, count) of each point in a Verilator coverage data file."""
    for line in open(path, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            yield fields, int(match.group(2))


def main(tests):
    tests = [t for t in tests if t not in ("model", "top-mem")]
    try:
        excluded = read_exclusions()
    except (OSError, ValueError) as err:
        return fail(f"cannot read the coverage exclusions: {err}")
    os.makedirs(WORK, exist_ok=True)
    workers = max(1, int(os.environ.get("TEST_WORKERS", "1")))
    missing = []
    files = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for test, rc, took, data in pool.map(run_test, sorted(tests, key=lambda t: not t.startswith("top"))):
            state = "passed" if rc == 0 else f"FAILED (exit code {rc}), its coverage still counts"
            print(f"[{time.strftime('%H:%M:%S')}] test-{test} {state} in {took:.0f} s, {len(data)} data files",
                  flush=True)
            if not data:
                missing.append(test)
            files += data

    # Merge every run, then count each point once over all instances
    merged = os.path.join(WORK, "merged.dat")
    if not files or subprocess.call(["verilator_coverage", "-write", merged, *files]) != 0:
        return fail("no coverage data to merge")
    subprocess.call(["verilator_coverage", "-annotate", os.path.join(WORK, "annotated"), merged],
                    stdout=subprocess.DEVNULL)
    lines = collections.defaultdict(int)
    points = collections.defaultdict(int)
    for fields, count in parse(merged):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not path.startswith("rtl/") or (path.startswith("rtl/sva/") and kind in ("line", "branch")):
            continue
        unit = unit_of(path)
        if kind == "line":
            # A line is covered when a block that holds it ran, in any instance
            for part in fields.get("S", fields["l"]).split(","):
                first, _, last = part.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    if number not in excluded[path]:
                        lines[(unit, path, number)] |= count > 0
        elif kind == "branch" and int(fields["l"]) not in excluded[path]:
            key = (unit, "branch", path, fields["l"], fields.get("n"), fields.get("o"))
            points[key] = max(points[key], count)
        elif kind in ("user", "covergroup"):
            name = fields.get("bin") or fields.get("h", "").split(".")[-1]
            key = (unit, "cover", path, fields["l"], fields.get("n"), name)
            points[key] = max(points[key], count)

    # Line and branch figures per unit, and the cover points of the bound checkers
    table = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    for (unit, _, _), hit in lines.items():
        table[unit]["line"][0] += hit
        table[unit]["line"][1] += 1
    unhit = []
    for (unit, kind, path, line, _, name), count in sorted(points.items()):
        table[unit][kind][0] += count > 0
        table[unit][kind][1] += 1
        if kind == "cover" and count == 0:
            unhit.append(f"{path}:{line} {name}")
    passed = failed = 0
    print(f"{'unit':8} {'lines':>16} {'branches':>16} {'cover points':>14}   target {TARGET:.0f} %")
    for unit in sorted(table):
        row = [f"{unit:8}"]
        verdicts = []
        for kind in ("line", "branch"):
            hit, total = table[unit][kind]
            percent = 100.0 * hit / total if total else 0.0
            row.append(f"{hit:5}/{total:5} {percent:5.1f}%")
            verdicts.append(total > 0 and percent >= TARGET)
        hit, total = table[unit]["cover"]
        row.append(f"{hit:6}/{total:<6}")
        row.append("met" if all(verdicts) else "missed")
        passed += sum(verdicts)
        failed += len(verdicts) - sum(verdicts)
        print(" ".join(row))
    for point in unhit:
        print(f"cover point never hit: {point}")
    for test in missing:
        print(f"test-{test} wrote no coverage data (its testbench does not call final())")
    failed += len(missing)
    print(f"merged data in {os.path.relpath(merged, ROOT)}, annotated sources in "
          f"{os.path.relpath(os.path.join(WORK, 'annotated'), ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
