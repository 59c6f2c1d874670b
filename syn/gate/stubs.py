#!/usr/bin/env python3

import re
import sys


def header(text, name):
    match = re.search(r"^module\s+" + name + r"\b.*?^\);", text, re.M | re.S)
    if not match:
        sys.exit(f"stubs.py: no header of {name}")
    return match.group(0)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: stubs.py OUTPUT RTL...")
    stubs = []
    internal = set()
    for path in sys.argv[2:]:
        name = re.sub(r"\.sv$", "", path.split("/")[-1])
        with open(path) as source:
            text = source.read()
        head = header(text, name)

        # A header localparam becomes a parameter, because read_slang writes its value on
        # every black box instance and the port widths depend on it.
        stubs.append("(* blackbox *)\n" + re.sub(r"\blocalparam\b", "parameter", head)
                     + "\nendmodule\n")
        body = text[len(head):]
        internal |= set(re.findall(r"\blocalparam\s+(?:[\w:]+\s+)*(\w+)\s*=", body))
        internal |= set(re.findall(r"\bgenvar\s+(\w+)", body))
    with open(sys.argv[1], "w") as output:
        output.write("\n".join(stubs))
    print(" ".join(sorted(internal)))


if __name__ == "__main__":
    main()
