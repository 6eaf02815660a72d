#!/usr/bin/env python3
"""Shared paths, build list and known-failure list of the flow scripts."""
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, os.environ.get("BUILD", "build"))
KNOWN = os.path.join(ROOT, "dv", "known_failures.txt")
KNOWN_NAME = re.compile(r"top:\w+|mutant-M\d+|[a-z][\w-]*")


def known_failures():
    """Return {name: reason} from dv/known_failures.txt; a line that does not parse raises ValueError."""
    known = {}
    with open(KNOWN) as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if not KNOWN_NAME.fullmatch(name) or not reason.strip():
                raise ValueError(f"dv/known_failures.txt:{number}: expected a name and a reason: {text}")
            known[name] = reason.strip()
    return known


def builds(args):
    """Turn NAME:KSR arguments into (name, file list, KSR); a missing file list raises ValueError."""
    result = []
    for arg in args:
        name, _, ksr = arg.partition(":")
        flist = f"rtl/gb_{name}.f"
        if ksr not in ("0", "1"):
            raise ValueError(f"build {name} has no KSR value (KSR_{name} in the Makefile)")
        if not os.path.exists(os.path.join(ROOT, flist)):
            raise ValueError(f"build {name}: file list {flist} is missing")
        result.append((name, flist, ksr))
    if not result:
        raise ValueError("no shipped build given (BUILDS is empty)")
    return result


def flist_files(flist):
    """Return the source files of a file list, without its options."""
    files = []
    for line in open(os.path.join(ROOT, flist)):
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += flist_files(line[3:].strip())
        elif line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def fail(message):
    """Print why a runner cannot run and its closing line, and return the exit code."""
    print(message)
    print("0 passed, 1 failed")
    return 1


if __name__ == "__main__":
    # Print the known top-level failures as NAME,NAME for the testbench's +known
    if sys.argv[1:] == ["top-known"]:
        print(",".join(n[4:] for n in known_failures() if n.startswith("top:")))
    else:
        sys.exit("usage: flow.py top-known")
