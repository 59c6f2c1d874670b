#!/usr/bin/env python3

import re
import sys


def functional(text):
    text = re.sub(r"^\s*specify\b.*?^\s*endspecify\b[^\n]*\n", "", text, flags=re.M | re.S)
    modules = re.split(r"(?=^module\s)", text, flags=re.M)
    result = []
    for module in modules:
        names = sorted(set(re.findall(r"\bdelayed_(\w+)", module)))
        if names:
            ties = "".join(f"\tassign delayed_{name} = {name};\n" for name in names)
            module, count = re.subn(r"^(\s*endmodule\b)", ties + r"\1", module, count=1,
                                    flags=re.M)
            if count != 1:
                sys.exit("cells.py: no endmodule after the delayed nets")
        result.append(module)
    return "".join(result)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: cells.py SG13G2_STDCELL_V OUTPUT_V")
    with open(sys.argv[1]) as source:
        text = source.read()
    if "specify" not in text or "delayed_" not in text:
        sys.exit("cells.py: the cell models have no specify blocks or delayed nets")
    text = functional(text)
    if re.search(r"\bspecify\b|\$setuphold|\$recrem", text):
        sys.exit("cells.py: a timing check is left in the models")
    with open(sys.argv[2], "w") as output:
        output.write(text)


if __name__ == "__main__":
    main()
