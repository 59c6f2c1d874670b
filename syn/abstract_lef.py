#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path


def main():
    liberty, lef = Path(sys.argv[1]), Path(sys.argv[2])
    text = liberty.read_text()
    cell = re.search(r'cell\s*\(\s*"?(\w+)"?\s*\)', text)
    area = re.search(r"^\s*area\s*:\s*([0-9.]+)", text, re.M)
    if not cell or not area:
        sys.exit(f"no cell or area in {liberty}")
    pins = re.findall(r'pin\s*\(\s*"?([\w\[\]]+)"?\s*\)\s*\{\s*direction\s*:\s*(\w+)', text)
    if not pins:
        sys.exit(f"no pins in {liberty}")
    side = math.ceil(math.sqrt(float(area.group(1))))

    # Only the pin names and directions matter, because the macro is never placed.
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', f"MACRO {cell.group(1)}",
             "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", f"  SIZE {side} BY {side} ;"]
    for index, (name, direction) in enumerate(pins):
        offset = 0.5 * (index % max(1, side * 2 - 2))
        lines += [f"  PIN {name}", f"    DIRECTION {direction.upper()} ;",
                  "    USE CLOCK ;" if name == "clk_i" else "    USE SIGNAL ;",
                  "    PORT", "      LAYER Metal2 ;",
                  f"        RECT {offset:.2f} 0.00 {offset + 0.2:.2f} 0.20 ;",
                  "    END", f"  END {name}"]
    lines += [f"END {cell.group(1)}", "END LIBRARY", ""]
    lef.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
