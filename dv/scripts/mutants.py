#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests."""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from flow import BUILD, ROOT, fail, known_failures

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Unit share of the 30 faults, its files and the test that must catch them
UNITS = {
    "modmul": (1, ["rtl/common/gb_modmul.v"], "modmul"),
    "ntt": (4, ["rtl/units/gb_ntt*.v", "rtl/units/gb_xpose*.v", "rtl/units/gb_twid*.v"], "ntt"),
    "bconv": (3, ["rtl/units/gb_bconv*.v"], "bconv"),
    "kmac": (2, ["rtl/units/gb_kmac*.v"], "kmac"),
    "mdown": (2, ["rtl/units/gb_mdown*.v"], "mdown"),
    "spad": (3, ["rtl/units/gb_spad*.v"], "spad"),
    "kexp": (2, ["rtl/units/gb_kexp*.v", "rtl/units/gb_keccak*.v"], "kexp"),
    "dma": (3, ["rtl/units/gb_dma*.v"], "dma"),
    "cmd": (3, ["rtl/units/gb_cmd*.v"], "cmd"),
    "param": (3, ["rtl/units/gb_param*.v", "rtl/units/gb_crc32*.v"], "param"),
    "seq": (3, ["rtl/units/gb_seq*.v"], "seq"),
    "auto": (1, ["rtl/units/gb_auto*.v"], "auto"),
    # Drawn later, beside the 30, for the rotation path that the KSR build added
    "rot": (2, ["rtl/units/gb_seq_auto_gen.v", "rtl/units/gb_seq_overlap.v"], "seq"),
    # Drawn later again, for the key b and key a streams that run ahead across rotations
    "runahead": (2, ["rtl/units/gb_seq_kexp_gen.v", "rtl/units/gb_seq_dma_gen.v"], "seq"),
    # and for the pass control of rotation jobs once it had a file of its own
    "pass": (2, ["rtl/units/gb_seq_pass.v"], "seq"),
    # and for the per-port open-read counts and the write completions counted by pass
    "board": (1, ["rtl/units/gb_seq_board.v"], "seq"),
    "tail": (2, ["rtl/units/gb_seq_ctx.v", "rtl/units/gb_seq_pass.v"], "seq"),
}
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")

# eqy configurations of the mutants that are proved equivalent rather than killed. A survivor
# named in PROVED counts only when its proof passes again in the same run, within PROOF_TIMEOUT.
EQY_DIR = os.path.join(ROOT, "dv", "mutants", "eqy")
PROVED = {"M07", "M16", "M27"}
PROOF_TIMEOUT = 600

CONTROL = re.compile(r"valid|ready|state|count|ptr|busy|done|grant|req|fire|credit|full|empty|abort|error|last|age|pending", re.I)

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-ge", r"(?<![<=])<(?![<=])", ">="),
    ("gt-to-le", r"(?<![->=])>(?![>=])", "<="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("xor-to-and", r"(?<=\s)\^(?=\s)", "&"),
    ("invert-if", r"if \((.*)\)", r"if (!(\1))"),
    ("invert-assign", r"(assign\s+\w+\s*=\s*)(.*);", r"\1~(\2);"),
]

SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|inout|wire|reg|localparam|parameter|integer|genvar|\)|\(|$)")


def strip_comment(text):
    return text.split("//")[0]


def candidates(unit):
    share, globs, test = UNITS[unit]
    rows = []
    for pattern in globs:
        for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
            rel = os.path.relpath(path, ROOT)
            for number, text in enumerate(open(path), start=1):
                body = strip_comment(text.rstrip("\n"))
                if SKIP.match(body) or "$" in body:
                    continue
                for name, pattern_op, repl in OPERATORS:
                    if re.search(pattern_op, body):
                        new = re.sub(pattern_op, repl, body, count=1)
                        if new != body:
                            kind = "control" if CONTROL.search(body) else "datapath"
                            rows.append((rel, number, kind, name, body.strip(), new.strip()))
                            break
    return rows


def shuf_pick(items, count, seed):
    if count <= 0 or not items:
        return []
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], stdout=subprocess.PIPE).stdout
    with open("/tmp/gb_shuf_seed", "wb") as handle:
        handle.write(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/gb_shuf_seed"],
                         input=lines, stdout=subprocess.PIPE, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [l for l in handle if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)

    # Keep the notes at the head of the table
    notes = [l for l in open(TABLE) if l.startswith("#")] if os.path.exists(TABLE) else []
    notes = notes or ["# Deliberate test bugs. Each row is a one-line fault that is applied to a copy of the\n",
                      "# design and run against the named test; none is ever applied to the product.\n"]
    with open(TABLE, "w") as handle:
        handle.writelines(notes)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(unit, seed):
    rows = read_table()
    if any(r["unit"] == unit for r in rows):
        print(f"{unit}: already drawn; later draws only add rows for new units")
        return 1
    share = UNITS[unit][0]
    pool = candidates(unit)
    control = [c for c in pool if c[2] == "control"]
    datapath = [c for c in pool if c[2] == "datapath"]
    want_control = (share + 1) // 2
    picks = shuf_pick(control, min(want_control, len(control)), seed)
    picks += shuf_pick(datapath, share - len(picks), seed + 1)
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for rel, number, kind, name, old, new in picks:
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": str(number), "class": kind,
                     "operator": name, "old": old, "new": new, "test": UNITS[unit][2]})
        print(f"M{next_id:02d} {unit} {rel}:{number} [{kind}] {name}: {old}  ->  {new}")
        next_id += 1
    write_table(rows)
    return 0


# A line that reports a failing check or the cycle watchdog; the run is stopped there and the mutant is killed
STOP = re.compile(r"\bFAIL\b|\bERROR\b|MISMATCH|mismatch at|Assertion failed|watchdog|timeout:|never completed")


def make(copy, target, timeout, stop=None, make_args=()):
    """Run make in copy; return (status, text) with status ok, error, stopped or time-out."""
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", os.path.join(BUILD, "ccache"))
    env.setdefault("CCACHE_BASEDIR", ROOT)
    proc = subprocess.Popen(["stdbuf", "-oL", "-eL", "make", "--no-print-directory", target, "BUILD=build", *make_args],
                            cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace", start_new_session=True, env=env)
    timer = threading.Timer(timeout, os.killpg, (proc.pid, signal.SIGKILL))
    timer.start()
    lines = []
    log = open(os.path.join(copy, f"{target}.log"), "w")
    for line in proc.stdout:
        lines.append(line)
        log.write(line)
        if stop and stop.search(line):
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            log.close()
            timer.cancel()
            return "stopped", line.strip()
    rc = proc.wait()
    log.close()
    timed_out = not timer.is_alive()
    timer.cancel()
    text = "".join(lines[-40:])
    if timed_out:
        return "time-out", text
    return ("ok" if rc == 0 else "error"), text


def mutate(row, copy):
    """Apply the row's fault to its file under copy; return False when the line is gone."""
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # Follow a line that moved when code above it changed
        matches = [i for i, text in enumerate(lines) if strip_comment(text).strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    return True


def make_copy(row, work):
    copy = os.path.join(work, row["id"])
    if os.path.exists(copy):
        shutil.rmtree(copy)
    os.makedirs(copy)
    for item in ["Makefile", "rtl", "dv", "sw"]:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        elif os.path.exists(source):
            shutil.copy(source, copy)
    return copy


# Elaborate one module of a tree with make elab's own script, at the module's defaults
ELAB_ONE = """
import glob, sys
sys.path.insert(0, "dv/scripts")
from elab import elaborate, script_for
sources = sorted(glob.glob("rtl/common/*.v") + glob.glob("rtl/units/*.v"))
rc, out, took = elaborate(sys.argv[1], script_for([sys.argv[1]], sources))
print(out)
sys.exit(rc)
"""

# A failed check or latch assertion is a kill; a crash, a killed yosys or a time-out is not
ELAB_KILL = re.compile(r"problems? in 'check -assert'|Assertion failed: selection is not empty")


def elab_module(tree, module, timeout):
    """Return (status, lines) of the elaboration of module in tree; status ok, failed, error or time-out."""
    try:
        proc = subprocess.run([sys.executable, "-c", ELAB_ONE, module], cwd=tree, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, errors="replace", timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out", []
    lines = proc.stdout.splitlines()
    if proc.returncode == 0 and not any("Warning" in l or "ERROR" in l for l in lines):
        return "ok", lines
    return ("failed" if any(ELAB_KILL.search(l) for l in lines) else "error"), lines


def target(test):
    """Return the check that a table test names: elab is the elaboration check, anything else a make test."""
    return "the elaboration check" if test == "elab" else f"test-{test}"


def run_one(row, work, timeout, test=None, make_args=()):
    """Run one mutant against its own test, or against another make target when test is given."""
    copy = make_copy(row, work)
    if not mutate(row, copy):
        return row, "line gone", ""

    # A fault that only elaboration can see is elaborated in its own module, which must pass unmutated
    if (test or row["test"]) == "elab":
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        status, lines = elab_module(ROOT, module, timeout)
        if status != "ok":
            return row, f"not run (the unmutated {module} does not elaborate cleanly)", "\n".join(lines[-20:])
        status, lines = elab_module(copy, module, timeout)
        if status == "failed":
            shutil.rmtree(copy, ignore_errors=True)
            first = next(i for i, l in enumerate(lines) if "Warning" in l or "ERROR" in l)
            found = [l.strip() for l in lines if "ERROR" in l][:1]
            return row, "killed", f"elaboration of {module} fails:\n" + "\n".join(found + lines[first:first + 4])
        if status == "ok":
            return row, "SURVIVED", ""
        return row, f"{status} (no kill)", "\n".join(lines[-20:])

    # Build first, so that a build error is never taken for a kill; another target builds itself
    if test is None:
        test = row["test"]
        status, text = make(copy, f"{test}-build", 1800)
        if status != "ok":
            return row, "does not build" if status == "error" else "build time-out (no kill)", text
    status, text = make(copy, f"test-{test}", timeout, STOP, make_args)
    if status == "stopped":
        shutil.rmtree(copy, ignore_errors=True)
        return row, "killed", "first failing check: " + text
    if status == "ok":
        return row, "SURVIVED", ""
    return row, "time-out (no kill)" if status == "time-out" else "crashed (no kill)", text


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        for line in open(WAIVERS):
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.rstrip("\n").partition("\t")
                waived[mutant] = reason
    return waived


def test_results():
    """Return {test: seconds} of the passing tests and the set of failing ones from the last make test."""
    passed, failed = {}, set()
    path = os.path.join(BUILD, "logs", "results.txt")
    if os.path.exists(path):
        for line in open(path):
            name, verdict, seconds = line.split()
            if verdict == "passed":
                passed[name] = float(seconds)
            else:
                failed.add(name)
    return passed, failed


def gate(test, passed, failed):
    """Run the test first when make test has not; return why its mutants cannot run, or None."""
    if test in failed:
        return f"{target(test)} failed"

    # An elaboration row checks its unmutated module itself, in well under a minute
    if test == "elab":
        passed[test] = 60
        return None
    if test not in passed:
        print(f"{target(test)} has no result from make test; running it first", flush=True)
        log = os.path.join(BUILD, "logs", test + ".log")
        os.makedirs(os.path.dirname(log), exist_ok=True)
        start = time.time()
        with open(log, "w") as handle:
            rc = subprocess.call(["make", "--no-print-directory", f"test-{test}"], cwd=ROOT,
                                 stdout=handle, stderr=subprocess.STDOUT)
        if rc != 0:
            return f"{target(test)} failed (see {os.path.relpath(log, ROOT)})"
        passed[test] = time.time() - start
    # A stop line in a passing run would count every mutant as killed
    for line in open(os.path.join(BUILD, "logs", test + ".log"), errors="replace"):
        if STOP.search(line):
            return f"the passing run of {target(test)} prints a stop line: {line.strip()}"
    return None


def run(units, jobs):
    waived = read_waivers()
    try:
        known = {n[len("mutant-"):]: r for n, r in known_failures().items() if n.startswith("mutant-")}
    except (OSError, ValueError) as err:
        return fail(f"cannot read the known failures: {err}")
    if len(waived) > 2:
        return fail(f"{len(waived)} waivers listed; at most two are allowed")
    rows = [r for r in read_table() if not units or r["unit"] in units]
    if not rows:
        return fail("no mutant rows to run")
    passed, failed = test_results()
    blocked = {}
    for test in sorted({r["test"] for r in rows}):
        reason = gate(test, passed, failed)
        if reason:
            blocked[test] = reason
    work = os.path.join(BUILD, "mutants")
    os.makedirs(work, exist_ok=True)

    # Start the mutants of the slowest tests first; each run may take three times its clean run
    runnable = sorted((r for r in rows if r["test"] not in blocked), key=lambda r: -passed[r["test"]])
    counts = dict.fromkeys(["killed", "proved", "waived", "known", "surviving", "not run"], 0)
    for row in rows:
        if row["test"] in blocked:
            print(f"{row['id']} {row['unit']} not run: {blocked[row['test']]}", flush=True)
            counts["not run"] += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, r, work, 3 * passed[r["test"]] + 300) for r in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            print(f"[{time.strftime('%H:%M:%S')}] {row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}",
                  flush=True)
            if detail:
                print("\n".join("    " + l for l in detail.strip().splitlines()[-10:]))
            if verdict == "killed":
                counts["killed"] += 1
            elif verdict == "SURVIVED" and row["id"] in PROVED and prove_one(row, PROOF_TIMEOUT):
                print("    equivalent to the original, so no test can kill it")
                counts["proved"] += 1
            elif verdict == "SURVIVED" and row["id"] in waived:
                print(f"    waived: {waived[row['id']]}")
                counts["waived"] += 1
            elif row["id"] in known:
                print(f"    known survivor, listed in dv/known_failures.txt: {known[row['id']]}")
                counts["known"] += 1
            elif verdict == "SURVIVED":
                counts["surviving"] += 1
            else:
                counts["not run"] += 1

    # Count every row of the table once
    print(f"{len(rows)} mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['known']} known survivors, {counts['surviving']} surviving, "
          f"{counts['not run']} not run or not decided")
    print(f"{counts['known']} known failures, listed in dv/known_failures.txt, do not fail the run")
    passed = counts["killed"] + counts["proved"] + counts["waived"]
    failed = counts["surviving"] + counts["not run"]
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def kill_tree(pid):
    """Kill a process and every process below it, because sby starts its engines in groups of their own."""
    children = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                stat = open(f"/proc/{entry}/stat").read()
            except OSError:
                continue
            parent = int(stat.rsplit(")", 1)[1].split()[1])
            children.setdefault(parent, []).append(int(entry))
    pending = [pid]
    while pending:
        current = pending.pop()
        pending += children.get(current, [])
        try:
            os.kill(current, signal.SIGKILL)
        except ProcessLookupError:
            pass


def prove_one(row, timeout):
    """Prove one mutant equivalent to the original; return True, or False with the reason printed."""
    mutant = row["id"]

    # An eqy configuration, or an sby miter where eqy's partitioning does not finish
    configs = [os.path.join(EQY_DIR, mutant + ext) for ext in (".eqy", ".sby")]
    configs = [c for c in configs if os.path.exists(c)]
    if not configs:
        print(f"{mutant} not proved: no configuration in {os.path.relpath(EQY_DIR, ROOT)}", flush=True)
        return False
    config = configs[0]
    tool = "eqy" if config.endswith(".eqy") else "sby"
    if shutil.which(tool) is None:
        print(f"{mutant} not proved: {tool} is not installed", flush=True)
        return False

    # Write the mutated file and the configuration that reads it
    work = os.path.join(BUILD, "mutants-eqy", mutant)
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(os.path.join(work, "gate", os.path.dirname(row["file"])))
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(work, "gate", row["file"]))
    if not mutate(row, os.path.join(work, "gate")):
        print(f"{mutant} not proved: its line is gone from {row['file']}", flush=True)
        return False
    text = open(config).read().replace("@ROOT@", ROOT).replace("@GATE@", os.path.join(work, "gate"))
    name = os.path.basename(config)
    with open(os.path.join(work, name), "w") as handle:
        handle.write(text)

    # Run the prover and take its closing verdict
    print(f"[{time.strftime('%H:%M:%S')}] {mutant} {row['file']}:{row['line']} {tool} started", flush=True)
    log = os.path.join(work, tool + ".log")
    command = [tool, "-f", "-j", "2"] if tool == "eqy" else [tool, "-f"]
    with open(log, "w") as handle:
        proc = subprocess.Popen(command + ["-d", os.path.join(work, tool), name], cwd=work, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_tree(proc.pid)
            proc.wait()
            rc = None
    lines = open(log, errors="replace").read().splitlines()
    closing = [l for l in lines if "DONE (" in l]
    unproved = [l.split("] ", 1)[-1] for l in lines if "Failed to prove" in l or "Could not prove" in l]
    if rc == 0 and closing and "DONE (PASS" in closing[-1]:
        print(f"[{time.strftime('%H:%M:%S')}] {mutant} proved equivalent", flush=True)
        return True
    verdict = "timed out" if rc is None else (closing[-1].split("] ", 1)[-1] if closing else "no verdict")
    print(f"[{time.strftime('%H:%M:%S')}] {mutant} NOT PROVED: {verdict} "
          f"(log {os.path.relpath(log, ROOT)})", flush=True)
    for line in unproved[:5]:
        print("    " + line)
    return False


def prove(ids, timeout):
    """Prove each mutant equivalent to the original; an undecided or failed proof fails."""
    rows = {r["id"]: r for r in read_table()}
    proved = failed = 0
    for mutant in ids:
        if mutant not in rows:
            print(f"{mutant} not proved: it is not in the mutant table", flush=True)
            failed += 1
        elif prove_one(rows[mutant], timeout):
            proved += 1
        else:
            failed += 1
    print(f"{proved} passed, {failed} failed")
    return 1 if failed else 0


def run_single(mutant, test, make_args, timeout):
    """Run one mutant against a chosen make target, outside CI."""
    rows = {r["id"]: r for r in read_table()}
    if mutant not in rows:
        return fail(f"{mutant} is not in the mutant table")
    row = rows[mutant]
    chosen = test or row["test"]
    print(f"[{time.strftime('%H:%M:%S')}] {mutant} {row['file']}:{row['line']} against {target(chosen)} "
          f"{' '.join(make_args)}", flush=True)
    _, verdict, detail = run_one(row, os.path.join(BUILD, "mutants"), timeout, test, make_args)
    print(f"[{time.strftime('%H:%M:%S')}] {mutant} {verdict}", flush=True)
    if detail:
        print("\n".join("    " + l for l in detail.strip().splitlines()[-10:]))
    killed = verdict == "killed"
    print(f"{int(killed)} passed, {int(not killed)} failed")
    return 0 if killed else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_WORKERS", "1")))
    one_parser = sub.add_parser("run-one")
    one_parser.add_argument("mutant")
    one_parser.add_argument("--test", help="make target without test-, instead of the row's own test")
    one_parser.add_argument("--make-arg", action="append", default=[], help="extra VAR=VALUE for make")
    one_parser.add_argument("--timeout", type=int, default=7200)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("mutants", nargs="+")
    prove_parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.unit, args.seed)
    if args.command == "run-one":
        return run_single(args.mutant, args.test, args.make_arg, args.timeout)
    if args.command == "prove":
        return prove(args.mutants, args.timeout)
    return run(args.units, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
