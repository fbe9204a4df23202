#!/usr/bin/env python3
"""Write a Verilog module with only ports for each cell of a Liberty file."""

import argparse
import gzip
import re
import sys


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)


def groups(text, keyword):
    """Yield (name, body) for each group of this keyword at the outer level of text."""
    pattern = re.compile(r"\b" + keyword + r"\s*\(\s*\"?([^\")]*)\"?\s*\)\s*\{")
    position = 0
    while True:
        match = pattern.search(text, position)
        if not match:
            return
        depth = 1
        index = match.end()
        while depth:
            if text[index] == "{":
                depth += 1
            elif text[index] == "}":
                depth -= 1
            index += 1
        yield match.group(1).strip(), text[match.end() : index - 1]
        position = index


def attribute(body, name):
    match = re.search(r"\b" + name + r"\s*:\s*\"?([^;\"]+)\"?\s*;", body)
    return match.group(1).strip() if match else None


def outer(body):
    """Drop nested groups so that attributes of this level alone remain."""
    result = []
    depth = 0
    for char in body:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        elif depth == 0:
            result.append(char)
    return "".join(result)


def stub(text, wanted):
    bus_types = {}
    for name, body in groups(text, "type"):
        bus_types[name] = (int(attribute(body, "bit_from")), int(attribute(body, "bit_to")))

    lines = []
    for cell, body in groups(text, "cell"):
        if wanted and cell not in wanted:
            continue
        ports = []
        for name, pin in groups(body, "pin"):
            ports.append((attribute(outer(pin), "direction"), "", name))
        for name, bus in groups(body, "bus"):
            low_high = bus_types[attribute(outer(bus), "bus_type")]
            ports.append((attribute(outer(bus), "direction"), f"[{low_high[0]}:{low_high[1]}] ", name))
        declarations = [f"  {direction} wire {width}{name}" for direction, width, name in ports]
        lines.append(f"module {cell} (")
        lines.append(",\n".join(declarations))
        lines.append(");")
        lines.append("endmodule")
        lines.append("")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("libs", nargs="+")
    parser.add_argument("--cell", action="append", default=[])
    parser.add_argument("-o", "--output", default="-")
    args = parser.parse_args()

    text = "".join(stub(read_text(lib), set(args.cell)) for lib in args.libs)
    if not text:
        sys.exit("no cell found")
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
