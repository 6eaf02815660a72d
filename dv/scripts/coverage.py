#!/usr/bin/env python3
"""Measure line and branch coverage of make test, and the test plan's cover points over make test and the long targets."""
import collections
import concurrent.futures
import fcntl
import fnmatch
import glob
import os
import re
import subprocess
import sys
import threading
import time

from flow import BUILD, ROOT, fail
from mutants import UNITS

WORK = os.path.join(BUILD, "coverage")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
LONG_POINTS = os.path.join(ROOT, "dv", "coverage", "long_points.tsv")
TARGET = 90.0
# A coverage build of the top level peaks near 3 GB, so one builds at a time, started when COV_TOP_MIN_GB
# are free. COV_TOP_WORKERS top-level tests run at once and unit tests fill the other COV_WORKERS
TOP_MIN_GB = float(os.environ.get("COV_TOP_MIN_GB", "6"))
MEMORY_WAIT_MINUTES = int(os.environ.get("COV_MEMORY_WAIT", "60"))
HOOK = ["dv/coverage/gb_cov_dump.sv", os.path.join(ROOT, "dv/coverage/gb_cov_dump.cpp")]
PLAN_GLOB = "rtl/sva/gb_cov_*.sv"
PLAN_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$")
# Plan points kept in a unit's own checker, because only that unit's testbench reaches them
PLAN_EXTRA = [("rtl/sva/gb_spad_chk.sv", "grant_at_bound")]
# Plan checkers also bound into a unit's own testbench, for points that the top-level traffic does not reach
PLAN_UNIT = {"spad": ["rtl/sva/gb_cov_spad.sv"]}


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


def find_exclusions():
    """Return the rows of the exclusion table as (table line, file, first line, last line, reason), each
    block found by the text of its lines, and a message for every row that is malformed or whose
    lines do not occur exactly once in its file."""
    rows = []
    errors = []
    sources = {}
    for number, line in enumerate(open(EXCLUSIONS), start=1):
        if line.startswith("#") or not line.strip() or line.startswith("file\t"):
            continue
        fields = [field.strip() for field in line.rstrip("\n").split("\t")]
        where = f"dv/coverage/exclusions.tsv:{number}"
        if len(fields) < 3 or not all(fields):
            errors.append(f"{where}: expected a file, a reason and the text of each excluded line")
            continue
        path, reason, texts = fields[0], fields[1], fields[2:]
        if re.fullmatch(r"[\d\s,-]+", reason):
            errors.append(f"{where}: line numbers where the reason belongs; "
                          "give the reason, then the text of each line")
            continue
        if path not in sources:
            try:
                with open(os.path.join(ROOT, path)) as handle:
                    sources[path] = [text.strip() for text in handle.read().split("\n")]
            except OSError as err:
                sources[path] = err.strerror
        source = sources[path]
        if isinstance(source, str):
            errors.append(f"{where}: cannot read {path}: {source}")
            continue
        size = len(texts)
        starts = [i + 1 for i in range(len(source) - size + 1) if source[i:i + size] == texts]
        if len(starts) != 1:
            found = f"at lines {', '.join(map(str, starts))}" if starts else "nowhere"
            block = f"the line '{texts[0]}'" if size == 1 else f"the {size} lines from '{texts[0]}'"
            errors.append(f"{where}: {block} must occur once in {path}, found {found} ({reason})")
            continue
        rows.append((number, path, starts[0], starts[0] + size - 1, reason))
    return rows, errors


def read_exclusions():
    """Return {file: set of lines}; a row that find_exclusions rejects raises ValueError."""
    rows, errors = find_exclusions()
    if errors:
        raise ValueError("\n".join(errors))
    excluded = collections.defaultdict(set)
    for _, path, first, last, _ in rows:
        excluded[path].update(range(first, last + 1))
    return excluded


def check_exclusions():
    """Print where each exclusion lands and every row that does not match its file."""
    try:
        rows, errors = find_exclusions()
    except OSError as err:
        return fail(f"cannot read the coverage exclusions: {err}")
    for number, path, first, last, reason in rows:
        span = f"{first}-{last}" if last > first else str(first)
        print(f"dv/coverage/exclusions.tsv:{number}: {path}:{span} {reason}")
    for error in errors:
        print(error)
    print(f"{len(rows)} passed, {len(errors)} failed")
    return 1 if errors else 0


def read_long_points():
    """Return {label: (long target, reason)} of the plan points that only a long target reaches;
    a row without a target or a reason raises ValueError."""
    points = {}
    for number, line in enumerate(open(LONG_POINTS), start=1):
        if line.startswith("#") or not line.strip() or line.startswith("point\t"):
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != 3 or not re.fullmatch(r"c_\w+", fields[0]) or \
                not re.fullmatch(r"test-top-[\w-]+", fields[1]) or not fields[2].strip():
            raise ValueError(f"dv/coverage/long_points.tsv:{number}: expected a point, a test-top target and a reason")
        points[fields[0]] = (fields[1], fields[2].strip())
    return points


def ranges(numbers):
    """Write sorted line numbers as ranges: 3-5,9."""
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}-{b}" if b > a else str(a) for a, b in spans)


def plan_points():
    """Return [(file, label)] of the test plan's cover points, in source order."""
    points = []
    for path in sorted(glob.glob(os.path.join(ROOT, PLAN_GLOB))):
        for line in open(path):
            match = PLAN_LABEL.match(line)
            if match:
                points.append((os.path.relpath(path, ROOT), match.group(1)))
    return points + PLAN_EXTRA


def in_plan(path, label=None):
    """Tell whether a cover point, or any point of a file, belongs to the test plan."""
    return fnmatch.fnmatch(path, PLAN_GLOB) or any(path == f and label in (None, n) for f, n in PLAN_EXTRA)


def available_gb():
    """Return the memory available to new processes, in GB."""
    for line in open("/proc/meminfo"):
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return 0.0


def wait_for_memory(target, need_gb, limit_minutes):
    """Wait until need_gb GB are available; return False if that takes longer than limit_minutes."""
    start = time.time()
    while available_gb() < need_gb:
        waited = (time.time() - start) / 60
        if waited >= limit_minutes:
            return False
        if int(waited * 60) % 300 < 30:
            print(f"[{time.strftime('%H:%M:%S')}] {target} waits for {need_gb:.0f} GB, "
                  f"{available_gb():.1f} GB available", flush=True)
        time.sleep(30)
    return True


def build_locked(command):
    """Run a top-level Verilator build once no other holds the lock and the memory is free."""
    os.makedirs(WORK, exist_ok=True)
    with open(os.path.join(WORK, "top-build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not wait_for_memory(command[0], TOP_MIN_GB, MEMORY_WAIT_MINUTES):
            print(f"build not started: less than {TOP_MIN_GB:.0f} GB available for {MEMORY_WAIT_MINUTES} minutes")
            return 1
        print(f"[{time.strftime('%H:%M:%S')}] build started with {available_gb():.1f} GB available", flush=True)
        return subprocess.call(command)


# Tests of make test without a Verilator build
NOT_VERILATED = ("model", "top-mem")

FOLDER_LOCKS = {}
FOLDER_LOCKS_GUARD = threading.Lock()


def prepare(test, folder=None, build_lock=True):
    """Write the bind file of one test and return (make command, environment, data folder, build folders)."""
    data = os.path.join(WORK, "data", folder or test)
    for path in glob.glob(os.path.join(data, "cov-*.dat")):
        os.remove(path)
    os.makedirs(data, exist_ok=True)
    target = f"test-{test}"
    dry = subprocess.run(["make", "-n", target, f"BUILD={WORK}"], cwd=ROOT, stdout=subprocess.PIPE,
                         stderr=subprocess.STDOUT, text=True).stdout
    tops = sorted(set(re.findall(r"--top-module (\S+)", dry)))

    # Share one bind file between the tests of a build, whose Verilator command must stay the same so
    # that the model is built once, and keep its time stamp, so Verilator can skip an unchanged build
    os.makedirs(os.path.join(WORK, "bind"), exist_ok=True)
    bind = os.path.join(WORK, "bind", "_".join(tops or ["none"]) + ".sv")
    text = "".join(f"bind {top} gb_cov_dump u_cov_dump ();\n" for top in tops)
    if not os.path.exists(bind) or open(bind).read() != text:
        with open(bind, "w") as handle:
            handle.write(text)
    extra = " ".join(["--coverage-line", "--coverage-user", *HOOK, *PLAN_UNIT.get(test, []), bind])
    command = ["make", "--no-print-directory", target, f"BUILD={WORK}", f"VL_EXTRA={extra}"]
    if build_lock and test.startswith("top"):
        # Top-level builds go one at a time through the build lock, while earlier tests simulate
        verilator = os.environ.get("VERILATOR", "verilator")
        command.append(f"VERILATOR={sys.executable} {os.path.abspath(__file__)} build-lock {verilator}")
    folders = sorted(set(re.findall(r"-Mdir (\S+)", dry)))
    return command, dict(os.environ, GB_COV_DIR=data), data, folders


def run_test(test, folder=None, reuse=False):
    """Build and run one test with coverage; return (test, rc, seconds, data files)."""
    data = os.path.join(WORK, "data", folder or test)
    old = sorted(glob.glob(os.path.join(data, "cov-*.dat")))
    if reuse and old:
        print(f"[{time.strftime('%H:%M:%S')}] test-{test} not run, {len(old)} data files kept from an earlier run",
              flush=True)
        return test, 0, 0.0, old
    command, env, data, folders = prepare(test, folder)

    # Tests that build into one folder run one after the other
    with FOLDER_LOCKS_GUARD:
        locks = [FOLDER_LOCKS.setdefault(d, threading.Lock()) for d in folders]
    for lock in locks:
        lock.acquire()
    print(f"[{time.strftime('%H:%M:%S')}] test-{test} started", flush=True)
    start = time.time()
    try:
        with open(os.path.join(WORK, (folder or test) + ".log"), "w") as handle:
            rc = subprocess.call(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env)
    finally:
        for lock in locks:
            lock.release()
    return test, rc, time.time() - start, sorted(glob.glob(os.path.join(data, "cov-*.dat")))


def parse(path):
    """Yield (fields, count) of each point in a Verilator coverage data file."""
    for line in open(path, errors="replace"):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            yield fields, int(match.group(2))


def merge(files, merged):
    """Merge coverage data files into merged; return False if there is nothing to merge or the tool fails."""
    return bool(files) and subprocess.call(["verilator_coverage", "-write", merged, *files]) == 0


def plan_counts(path):
    """Return {(file, label): hits summed over instances} of the test plan's points in one data file."""
    counts = collections.defaultdict(int)
    for fields, count in parse(path):
        label = fields.get("o") or fields.get("h", "").split(".")[-1]
        if fields.get("t") == "user" and in_plan(fields.get("f", ""), label):
            counts[(fields["f"], label)] += count
    return counts


def main(tests):
    tests = [t for t in tests if t not in NOT_VERILATED]
    long_targets = os.environ.get("COV_LONG", "").split()
    reuse = os.environ.get("COV_REUSE", "0") not in ("", "0")
    try:
        excluded = read_exclusions()
    except OSError as err:
        return fail(f"cannot read the coverage exclusions: {err}")
    except ValueError as err:
        return fail(f"coverage exclusions that do not match their files, so no data is read:\n{err}")
    try:
        long_only = read_long_points()
    except (OSError, ValueError) as err:
        return fail(f"cannot read the points reached only by long targets: {err}")
    plan = plan_points()
    if not plan:
        return fail(f"no cover points found in {PLAN_GLOB}")
    bad = [t for t in long_targets if not t.startswith("top-")]
    if bad:
        return fail(f"COV_LONG takes top-level targets without test- (top-uc45, top-corners): {' '.join(bad)}")
    os.makedirs(WORK, exist_ok=True)
    # Tests that share a top-level model build it once in this run, as in make test
    stamp = os.path.join(WORK, "started")
    open(stamp, "w").close()
    os.environ["TOP_BUILT_AFTER"] = stamp
    failed_runs = []
    workers = max(1, int(os.environ.get("COV_WORKERS", "4")))
    top_workers = min(workers, max(1, int(os.environ.get("COV_TOP_WORKERS", "2"))))
    missing = []
    files = []
    long_files = {}
    print(f"[{time.strftime('%H:%M:%S')}] {len(tests)} tests of make test, long targets: "
          f"{' '.join(long_targets) or 'none'}, {workers} workers, {top_workers} of them for top-level tests",
          flush=True)
    runs = [(t, None) for t in sorted(tests, key=lambda t: not t.startswith("top"))]
    runs += [(t, "long-" + t) for t in long_targets]
    top_pool = concurrent.futures.ThreadPoolExecutor(max_workers=top_workers)
    unit_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, workers - top_workers))
    futures = {(top_pool if t.startswith("top") else unit_pool).submit(run_test, t, f, reuse): (t, f)
               for t, f in runs}
    for future in concurrent.futures.as_completed(futures):
        test, folder = futures[future]
        _, rc, took, data = future.result()
        state = "passed" if rc == 0 else f"FAILED (exit code {rc}), its coverage still counts"
        print(f"[{time.strftime('%H:%M:%S')}] test-{test} {state} in {took:.0f} s, {len(data)} data files",
              flush=True)
        if rc != 0:
            failed_runs.append((test, folder or test))
        if not data:
            missing.append(test)
        if folder:
            long_files[test] = data
        else:
            files += data
    top_pool.shutdown()
    unit_pool.shutdown()

    # Merge make test's runs, then count each point once over all instances
    merged = os.path.join(WORK, "merged.dat")
    if not merge(files, merged):
        return fail("no coverage data of make test to merge")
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
        elif kind in ("user", "covergroup") and not in_plan(path, fields.get("o") or fields.get("h", "").split(".")[-1]):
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
    # List what a unit below the target left uncovered, as file and line ranges
    for unit in sorted(table):
        if all(table[unit][k][1] and 100.0 * table[unit][k][0] / table[unit][k][1] >= TARGET
               for k in ("line", "branch")):
            continue
        gaps = collections.defaultdict(set)
        for (owner, path, number), hit in lines.items():
            if owner == unit and not hit:
                gaps[path].add(number)
        for (owner, kind, path, line, _, _), count in points.items():
            if owner == unit and kind == "branch" and count == 0:
                gaps[path].add(int(line))
        for path in sorted(gaps):
            print(f"{unit} uncovered in {path}: {ranges(sorted(gaps[path]))}")
    for point in unhit:
        print(f"checker cover point never hit: {point}")

    # Test plan cover points over make test and each long target
    sources = [("make test", plan_counts(merged))]
    for target, data in long_files.items():
        part = os.path.join(WORK, f"long-{target}.dat")
        if merge(data, part):
            sources.append((target, plan_counts(part)))
    merged_long = [name for name, _ in sources[1:]]
    print(f"test plan cover points, hits over make test and the long targets merged: "
          f"{' '.join(merged_long) or 'none'}")
    print(f"{'point':34} {'total':>9} " + " ".join(f"{name:>16}" for name, _ in sources))
    not_hit = []
    no_data = []
    for path, label in plan:
        counts = [found.get((path, label)) for _, found in sources]
        if all(c is None for c in counts):
            no_data.append(label)
            print(f"{label:34} {'no data':>9}")
            continue
        total = sum(c or 0 for c in counts)
        print(f"{label:34} {total:9} " + " ".join(f"{'-' if c is None else c:>16}" for c in counts))
        if total == 0:
            not_hit.append(label)
    # A point that only a long target reaches is listed with its target and reason, and with
    # COV_POINTS=report no point fails for lack of hits
    report_only = os.environ.get("COV_POINTS", "check") == "report"
    unknown = sorted(set(long_only) - {label for _, label in plan})
    for label in unknown:
        print(f"dv/coverage/long_points.tsv names {label}, which is not a test plan cover point")
    waived = [label for label in not_hit if label in long_only]
    unmet = [label for label in not_hit if label not in long_only]
    for label in waived:
        target, reason = long_only[label]
        print(f"test plan cover point not hit: {label}, not checked, because only {target} reaches it: {reason}")
    for label in unmet:
        print(f"test plan cover point not hit: {label}" + (" (not checked, COV_POINTS=report)" if report_only else ""))
    for path, label in plan:
        if label in long_only and sources[0][1].get((path, label)):
            print(f"{label} is listed in dv/coverage/long_points.tsv but make test hit it; remove it from the list")
    for label in no_data:
        print(f"test plan cover point missing from every data file: {label}")
    print(f"{len(plan) - len(not_hit) - len(no_data)} of {len(plan)} test plan cover points hit")
    if waived:
        print(f"{len(waived)} test plan cover points not hit and not checked, listed in dv/coverage/long_points.tsv")
    if report_only and unmet:
        print(f"{len(unmet)} test plan cover points not hit and not checked in this run (COV_POINTS=report)")
    passed += len(plan) - len(not_hit) - len(no_data)
    failed += len(no_data) + len(unknown) + (0 if report_only else len(unmet))
    for test in missing:
        print(f"test-{test} wrote no coverage data (it did not start, or its testbench does not call final())")
    # A test that fails under coverage is no pass, although its data counts above
    for test, name in failed_runs:
        print(f"test-{test} failed in its coverage build, log in "
              f"{os.path.relpath(os.path.join(WORK, name + '.log'), ROOT)}")
    failed += len(missing) + len(failed_runs)
    print(f"merged data in {os.path.relpath(merged, ROOT)}, annotated sources in "
          f"{os.path.relpath(os.path.join(WORK, 'annotated'), ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["build-lock"]:
        sys.exit(build_locked(sys.argv[2:]))
    if sys.argv[1:] == ["--check-exclusions"]:
        sys.exit(check_exclusions())
    sys.exit(main(sys.argv[1:]))
