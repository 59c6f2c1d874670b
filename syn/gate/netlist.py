#!/usr/bin/env python3

import argparse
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


if __name__ == "__main__":
    main()
