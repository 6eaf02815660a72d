#!/usr/bin/env python3
"""Write the wrapper that stands in for a block's source and instantiates its timing model."""
import re
import sys


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: stub.py SOURCE_V MODEL_BASE BLOCK")
    source_path, base, block = sys.argv[1:]
    model = block + "_model"

    # Collect the parameter names of the source's module header
    source = open(source_path).read()
    header = re.search(rf"^module\s+{block}\s*(#\s*\((.*?)\))?\s*\(", source, re.S | re.M)
    if not header:
        sys.exit(f"stub.py: no module {block} in {source_path}")
    params = re.findall(r"parameter\s+(?:integer\s+)?(\w+)\s*=", header.group(2) or "")

    # Read the model's ports from its port-only module
    ports_text = open(base + ".ports.v").read()
    if not re.search(rf"^module\s+{model}\s*\(", ports_text, re.M):
        sys.exit(f"stub.py: no module {model} in {base}.ports.v")
    ports = re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+);", ports_text, re.M)
    if not ports:
        sys.exit(f"stub.py: no ports in {base}.ports.v")

    # Declare the source's parameters, so that a parent's overrides elaborate, and pass
    # every port to the model, which takes no parameters
    lines = ["// Timing-model wrapper of " + block + ", written by syn/stub.py", f"module {block}"]
    if params:
        lines[-1] += " #("
        lines += [f"    parameter integer {param} = 0" + ("," if i < len(params) - 1 else "")
                  for i, param in enumerate(params)]
        lines.append(") (")
    else:
        lines[-1] += " ("
    lines += [f"    {direction} wire {(width or '').strip()} {name}".replace("  ", " ")
              + ("," if i < len(ports) - 1 else "")
              for i, (direction, width, name) in enumerate(ports)]
    lines.append(");")
    lines.append(f"  {model} u_model (")
    lines += [f"      .{name}({name})" + ("," if i < len(ports) - 1 else "")
              for i, (_, _, name) in enumerate(ports)]
    lines.append("  );")
    lines.append("endmodule")
    with open(base + ".v", "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Name the outline's macro after the model cell
    lef = open(base + ".lef").read()
    lef, count = re.subn(rf"^(MACRO|END) {block}$", rf"\1 {model}", lef, flags=re.M)
    if count != 2:
        sys.exit(f"stub.py: {base}.lef does not define macro {block} once")
    open(base + ".lef", "w").write(lef)
    print(f"wrote the model wrapper of {block} with {len(params)} parameters and {len(ports)} ports")


if __name__ == "__main__":
    main()
