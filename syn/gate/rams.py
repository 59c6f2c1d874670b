#!/usr/bin/env python3

import re
import sys

MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)^endmodule", re.M | re.S)
INSTANCE = re.compile(r"^\s*(dj_ram_1r1w|dj_ram_1rw)\s*#\((.*?)^\s*\)\s*(\\\S+|\w+)\s*\(",
                      re.M | re.S)
PARAMETER = re.compile(r"\.(DEPTH|WIDTH)\((\d+)'([bdh])([0-9a-fA-F_]+)\)")


def value(base, digits):
    return int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: rams.py NETLIST")
    with open(sys.argv[1]) as source:
        text = source.read()
    count = 0
    for module, body in MODULE.findall(text):
        for wrapper, overrides, name in INSTANCE.findall(body):
            shape = {key: value(base, digits) for key, _, base, digits
                     in PARAMETER.findall(overrides)}
            if set(shape) != {"DEPTH", "WIDTH"}:
                sys.exit(f"rams.py: unparsed parameters of {module}.{name}")
            depth = shape["DEPTH"]
            width = shape["WIDTH"]
            print(f"{wrapper} {module}.{name.lstrip(chr(92))} {depth}x{width} {depth * width}")
            count += 1
    if count == 0:
        sys.exit("rams.py: no RAM wrapper instance in the netlist")


if __name__ == "__main__":
    main()
