#!/usr/bin/env python3

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)


def wrapper_parameters(source, name):
    """Names of the overridable parameters of one wrapper, from its RTL header."""
    match = re.search(r"\bmodule\s+" + name + r"\s*#\((.*?)\)\s*\(", source, re.S)
    if not match:
        sys.exit(f"netlist.py: no parameter list of {name}")
    names = re.findall(r"\bparameter\s+(?:[\w:]+\s+)*(\w+)\s*=", match.group(1))
    if not names:
        sys.exit(f"netlist.py: {name} has no parameters")
    return set(names)


def trim_overrides(text, name, keep):
    """Drops the localparams and genvars that read_slang writes on a black box instance."""
    pattern = re.compile(r"(^\s*" + name + r"\s*#\()(.*?)(^\s*\)\s*\S+\s*\()", re.M | re.S)

    def trim(match):
        lines = [line for line in match.group(2).splitlines() if line.strip()]
        kept = []
        for line in lines:
            field = re.match(r"\s*\.(\w+)\(", line)
            if not field:
                sys.exit(f"netlist.py: unparsed override of {name}: {line.strip()}")
            if field.group(1) in keep:
                kept.append(line.rstrip().rstrip(","))
        return match.group(1) + "\n" + ",\n".join(kept) + "\n" + match.group(3)

    return pattern.subn(trim, text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("raw")
    parser.add_argument("output")
    parser.add_argument("--top", default="dj_build_top")
    parser.add_argument("--wrapper", nargs=2, action="append", default=[],
                        metavar=("MODULE", "RTL"))
    parser.add_argument("--split", metavar="DIR",
                        help="folder for the block netlists and the rest of the netlist")
    parser.add_argument("--block-cells", type=int, default=5000)
    parser.add_argument("--flat", action="append", default=[],
                        help="module kept out of the blocks")
    parser.add_argument("--xstub", action="append", default=[],
                        help="unit replaced by a source of x in the reset netlist")
    args = parser.parse_args()

    with open(args.raw) as raw:
        text = raw.read()
    modules = MODULE.findall(text)
    if args.top not in modules:
        sys.exit(f"netlist.py: top {args.top} not in the netlist")

    # new module names: the block top becomes dj_ldpc, every unit keeps its own name
    # with a gate suffix, numbered where a unit has several instances
    bases = {}
    for module in modules:
        if module == args.top:
            continue
        base = module.lstrip("\\").split("$")[0]
        bases.setdefault(base, []).append(module)
    names = {args.top: "dj_ldpc"}
    for base, group in bases.items():
        for index, module in enumerate(group):
            suffix = "_gate" if len(group) == 1 else f"_gate_{index}"
            names[module] = base + suffix
    if len(set(names.values())) != len(names):
        sys.exit("netlist.py: two modules map to one name")

    def rename(match):
        return names.get(match.group(1), match.group(1)) + match.group(2)

    escaped = [re.escape(module) for module in names if module.startswith("\\")]
    plain = [re.escape(module) for module in names if not module.startswith("\\")]
    if escaped:
        text = re.sub(r"(" + "|".join(escaped) + r")(\s)", rename, text)
    text = re.sub(r"(?<![\w\\$])(" + "|".join(plain) + r")(\s*[(#])", rename, text)
    text = re.sub(r"^(module\s+)(\w+)", lambda m: m.group(1) + names.get(m.group(2), m.group(2)),
                  text, flags=re.M)

    # black box overrides
    for wrapper, rtl in args.wrapper:
        with open(rtl) as source:
            keep = wrapper_parameters(source.read(), wrapper)
        text, count = trim_overrides(text, wrapper, keep)
        print(f"netlist.py: {count} instances of {wrapper}")

    if "\\" in "".join(MODULE.findall(text)):
        sys.exit("netlist.py: an escaped module name is left")
    with open(args.output, "w") as output:
        output.write(text)
    print(f"netlist.py: {len(names)} modules, top dj_ldpc")

    # Verilator runs out of memory on the whole netlist at once, so every large unit without
    # units of its own is verilated alone into a library
    if args.split:
        rest = []
        blocks = []
        for match in re.finditer(r"^module\s+(\w+).*?^endmodule\n", text, re.M | re.S):
            name, body = match.group(1), match.group(0)
            cells = len(re.findall(r"^\s+sg13g2_\w+\s", body, re.M))
            units = re.findall(r"^\s+(dj_\w+_gate\w*)\s", body, re.M)
            if name not in args.flat and cells >= args.block_cells and not units:
                blocks.append(name)
                with open(os.path.join(args.split, name + ".v"), "w") as block:
                    block.write(body)
            else:
                rest.append(body)
        with open(os.path.join(args.split, "rest.v"), "w") as output:
            output.write("\n".join(rest))
        with open(os.path.join(args.split, "blocks.txt"), "w") as output:
            output.write("".join(block + "\n" for block in blocks))
        print(f"netlist.py: {len(blocks)} blocks")

        # Gates and UDPs never turn an x input into a known output that a 0 or 1 would not
        # give, so a control output known with these units driving x is known with them in.
        reset = []
        stubs = 0
        for match in re.finditer(r"^module\s+(\w+).*?^endmodule\n", text, re.M | re.S):
            name, body = match.group(1), match.group(0)
            if re.sub(r"_gate(_\d+)?$", "", name) not in args.xstub:
                reset.append(body)
                continue
            head = re.match(r"module\s+\w+\s*\(.*?\);\n", body, re.S).group(0)
            ports = re.findall(r"^\s*(input|output)\s*(\[[^\]]+\])?\s*(\w+);", body, re.M)
            lines = [head]
            for direction, width, port in ports:
                lines.append(f"  {direction} {width or ''} {port};\n")
            for direction, width, port in ports:
                if direction == "output":
                    lines.append(f"  assign {port} = 'x;\n")
            reset.append("".join(lines) + "endmodule\n")
            stubs += 1
        with open(os.path.join(args.split, "reset.v"), "w") as output:
            output.write("\n".join(reset))
        print(f"netlist.py: {stubs} units driving x in the reset netlist")


if __name__ == "__main__":
    main()
