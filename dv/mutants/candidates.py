"""List the RTL lines that can take a one-line fault, with the fault each takes.

Output, one line per candidate: file<TAB>line<TAB>class<TAB>operator<TAB>old<TAB>new.
The operator is the first one of OPERATORS that applies to the line.
"""

import re
import sys

CONTROL_UNITS = {
    "dj_regs",
    "dj_jobq",
    "dj_codetab",
    "dj_codetab_ram",
    "dj_stats",
    "dj_sched",
    "dj_out",
    "dj_fifo",
    "dj_enc_in",
}

# fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("lt-to-le", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("gt-to-ge", re.compile(r"(?<=\s)>(?=\s)"), ">="),
    ("ge-to-gt", re.compile(r"(?<=\s)>=(?=\s)"), ">"),
    ("plus-to-minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus-to-plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("not-dropped", re.compile(r"!(?=[a-z_(])"), ""),
    ("xor-to-or", re.compile(r"(?<=\s)\^(?=\s)"), "|"),
    ("bitand-to-or", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitor-to-and", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
]

SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|parameter\b|localparam\b|input\b|output\b|"
    r"logic\b|typedef\b|function\b|endfunction|for\s*\(|genvar\b|assert\b|assume\b|cover\b|\.|\)|"
    r"initial\b|always|end\b|begin\b|else\s*begin|case\b|endcase|default\s*:\s*;)"
)

# declarations whose text may run on over several lines
DECLARATION = re.compile(r"^\s*(parameter|localparam|logic|typedef|input|output)\b")

# sizes of casts and literals, and constant part selects, are not logic
CAST_SIZE = re.compile(r"\([^()]*\)'|\w+'\(|\d*'[sS]?[bdhoBDHO]?")
PART_SELECT = re.compile(r"\[[^\[\]]*:[^\[\]]*\]")


def masked_spans(code):
    spans = []
    for pattern in (CAST_SIZE, PART_SELECT):
        spans.extend(match.span() for match in pattern.finditer(code))
    return spans


def first_match(pattern, tail, offset, spans):
    for match in pattern.finditer(tail):
        start, end = match.start() + offset, match.end() + offset
        if not any(low <= start and end <= high for low, high in spans):
            return match
    return None


def candidates(path):
    unit = path.split("/")[-1].split(".")[0]
    unit_class = "control" if unit in CONTROL_UNITS else "datapath"
    in_checks = False
    in_declaration = False
    reset_depth = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            line = text.rstrip("\n")
            code = line.split("//")[0]
            stripped = code.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if stripped.startswith("`endif"):
                in_checks = False

            # reset branches: from "if (!rst_ni)" to its matching end
            if reset_depth == 0 and re.match(r"^\s*if\s*\(\s*!rst_ni\s*\)", code):
                reset_depth = max(len(re.findall(r"\bbegin\b", code)), 1)
                continue
            if reset_depth > 0:
                for token in re.findall(r"\b(begin|end)\b", code):
                    reset_depth += 1 if token == "begin" else -1
                    if reset_depth == 0:
                        break
                continue

            if in_declaration:
                in_declaration = not stripped.endswith(";")
                continue
            if DECLARATION.match(code) and stripped and not stripped.endswith((";", ",", "(")):
                in_declaration = True
                continue

            if in_checks or "rst_ni" in line or SKIP.match(line):
                continue
            if "<=" not in line and "=" not in line and "if" not in line:
                continue
            if "$" in line or "assert" in line:
                continue

            # the left side of an assignment is not mutated
            split = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
            if split and not stripped.startswith(("if", "else if")):
                offset = split.end()
            else:
                offset = 0
            head, tail = code[:offset], code[offset:]
            spans = masked_spans(code)
            for name, pattern, replacement in OPERATORS:
                match = first_match(pattern, tail, offset, spans)
                if match is None:
                    continue
                new_tail = tail[: match.start()] + replacement + tail[match.end():]
                new_line = head + new_tail + line[len(code):]
                if new_line != line:
                    yield (path, number, unit_class, name, line, new_line)
                break


def main():
    for path in sys.argv[1:]:
        for row in candidates(path):
            print("\t".join(str(field) for field in row))


if __name__ == "__main__":
    main()
