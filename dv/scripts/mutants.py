#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests."""
import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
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
}
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")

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
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault that is applied to a copy of the\n")
        handle.write("# design and run against the named test; none is ever applied to the product.\n")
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
    next_id = len(rows) + 1
    for rel, number, kind, name, old, new in picks:
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": str(number), "class": kind,
                     "operator": name, "old": old, "new": new, "test": UNITS[unit][2]})
        print(f"M{next_id:02d} {unit} {rel}:{number} [{kind}] {name}: {old}  ->  {new}")
        next_id += 1
    write_table(rows)
    return 0


def run_one(row, work):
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
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # Follow a line that moved when code above it changed
        matches = [i for i, text in enumerate(lines) if strip_comment(text).strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone", ""
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    try:
        proc = subprocess.run(["make", "--no-print-directory", f"test-{row['test']}", "BUILD=build"], cwd=copy,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, timeout=900)
        out = proc.stdout
    except subprocess.TimeoutExpired:
        return row, "time-out (no kill)", ""
    result = re.search(r"^(\d+) passed, (\d+) failed", out, re.M)
    if "Exiting due to" in out and not result:
        return row, "does not build", out[-2000:]
    if proc.returncode != 0 and (re.search(r"watchdog", out, re.I) or "Assertion failed" in out
                                 or (result and int(result.group(2)) > 0)):
        return row, "killed", ""
    if proc.returncode == 0:
        return row, "SURVIVED", ""
    return row, "crashed (no kill)", out[-2000:]


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        for line in open(WAIVERS):
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.rstrip("\n").partition("\t")
                waived[mutant] = reason
    return waived


def read_known():
    known = {}
    path = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(path):
        for line in open(path):
            name, _, reason = line.strip().partition(" ")
            if name.startswith("mutant-"):
                known[name[len("mutant-"):]] = reason.strip()
    return known


def run(units, jobs):
    waived = read_waivers()
    known = read_known()
    if len(waived) > 2:
        print(f"{len(waived)} waivers listed; at most two are allowed")
        print("0 passed, 1 failed")
        return 1
    rows = [r for r in read_table() if not units or r["unit"] in units]
    if not rows:
        print("no mutant rows to run")
        print("0 passed, 1 failed")
        return 1
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    killed = other = known_survivors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, verdict, detail in pool.map(lambda r: run_one(r, work), rows):
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}", flush=True)
            if detail:
                print("\n".join("    " + l for l in detail.strip().splitlines()[-10:]))
            if verdict == "SURVIVED" and row["id"] in waived:
                print(f"    waived: {waived[row['id']]}")
                killed += 1
            elif verdict != "killed" and row["id"] in known:
                print(f"    known survivor, listed in dv/known_failures.txt: {known[row['id']]}")
                known_survivors += 1
            elif verdict == "killed":
                killed += 1
            else:
                other += 1
    print(f"{known_survivors} known survivors or unkilled mutants do not fail the run")
    print(f"{killed} passed, {other + known_survivors} failed")
    return 1 if other else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("--seed", type=int, default=2026)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args.unit, args.seed)
    return run(args.units, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
