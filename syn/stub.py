#!/usr/bin/env python3
"""Write the port-only module of a timing model, with the parameters of its source."""
import re
import sys


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: stub.py PORTS_V SOURCE_V MODEL_BASE")
    ports_path, source_path, base = sys.argv[1:]

    # Collect the parameter names of the source's module header
    source = open(source_path).read()
    header = re.search(r"^module\s+(\w+)\s*(#\s*\((.*?)\))?\s*\(", source, re.S | re.M)
    if not header:
        sys.exit(f"stub.py: no module header in {source_path}")
    name = header.group(1)
    params = re.findall(r"parameter\s+(?:integer\s+)?(\w+)\s*=", header.group(3) or "")

    # Declare them on the port-only module, so that a parent's overrides elaborate
    ports = open(ports_path).read()
    opening = re.compile(rf"^module\s+{name}\s*\(", re.M)
    if not opening.search(ports):
        sys.exit(f"stub.py: no module {name} in {ports_path}")
    if params:
        declared = ", ".join(f"parameter integer {param} = 0" for param in params)
        ports = opening.sub(f"module {name} #({declared}) (", ports, count=1)

    with open(base + ".v", "w") as handle:
        handle.write(ports)
    with open(base + ".params", "w") as handle:
        handle.write("".join(param + "\n" for param in params))
    print(f"wrote the port-only module of {name} with {len(params)} parameters")


if __name__ == "__main__":
    main()
