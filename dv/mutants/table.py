"""Read the mutant table and apply one row to a copy of the tree.

table.py rows TABLE all|ci UNITS_FILE [ID...]
    prints id, unit, test, seed and waiver of each selected row, tab separated
table.py apply TABLE ID COPY_DIR
    changes the row's line in COPY_DIR; prints the line number used, or GONE with a reason
table.py schema TABLE COPY_DIR ID...
    puts every listed row into COPY_DIR behind a run-time selection (+MUTANT=<id>); prints one
    line per row: id SCHEMA line (where the switch is placed), id COPY reason (the row needs a
    copy of its own) or id GONE reason
"""

import os
import re
import sys

FIELDS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "seed", "waiver"]


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            values = text.split("\t")
            if len(values) != len(FIELDS):
                raise SystemExit(f"malformed row in {path}: {text!r}")
            rows.append(dict(zip(FIELDS, values)))
    return rows


def read_units(path):
    units = set()
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.split("#")[0].strip()
            if text:
                units.add(text)
    return units


def select(table, scope, units_path, ids):
    rows = read_table(table)
    if scope == "ci":
        units = read_units(units_path)
        rows = [row for row in rows if row["unit"] in units]
    elif scope != "all":
        raise SystemExit(f"unknown scope {scope}")
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    for row in rows:
        print("\t".join(row[name] for name in ("id", "unit", "test", "seed", "waiver")))


def locate(row, lines):
    recorded = int(row["line"])
    hits = [number for number, text in enumerate(lines, start=1) if text == row["old"]]
    if recorded in hits:
        return recorded, None
    if len(hits) == 1:
        return hits[0], None
    if not hits:
        return None, f"old text not found in {row['file']}"
    where = ", ".join(str(hit) for hit in hits)
    return None, f"old text moved from line {recorded} and occurs at lines {where}"


def apply(table, ident, copy_dir):
    rows = [row for row in read_table(table) if row["id"] == ident]
    if len(rows) != 1:
        raise SystemExit(f"no single row {ident}")
    row = rows[0]
    path = f"{copy_dir}/{row['file']}"
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
    except FileNotFoundError:
        print(f"GONE {row['file']} does not exist")
        return
    number, reason = locate(row, lines)
    if number is None:
        print(f"GONE {reason}")
        return
    if row["new"] == row["old"]:
        raise SystemExit(f"row {ident} does not change its line")
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"LINE {number}")


SELECTION_PACKAGE = """package dj_mutant_pkg;

  function automatic int read_selection();
    int id;
    if (!$value$plusargs("MUTANT=M%d", id)) begin
      id = 0;
    end
    return id;
  endfunction

  int selected = read_selection();

endpackage
"""

# a wrapped line starts with the operator at the break
CONTINUATION = re.compile(r"^(&&|\|\||==|!=|<=|>=|<<|>>|[-+*/%^&|?:<>])")
LVALUE = re.compile(r"^[A-Za-z_]\w*(\s*(\[[^;=]*?\]|\.[A-Za-z_]\w*))*$")
IF_HEAD = re.compile(r"^((?:end\s+)?(?:else\s+)?(?:(?:unique|unique0|priority)\s+)?if)\s*\(")


def code_of(text):
    return text.split("//")[0].rstrip()


def statement_span(lines, number):
    first = last = number - 1
    while first > 0 and CONTINUATION.match(code_of(lines[first]).strip()):
        first -= 1
    while (last + 1 < len(lines) and not code_of(lines[last]).endswith(";")
           and CONTINUATION.match(code_of(lines[last + 1]).strip())):
        last += 1
    return first, last


def split_assignment(text):
    depth = 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            if index + 1 < len(text) and text[index + 1] == "=":
                return None
            if index > 0 and text[index - 1] in "=!>":
                return None
            start = index - 1 if index > 0 and text[index - 1] == "<" else index
            return text[:start].rstrip(), text[start:index + 1], text[index + 1:].strip()
    return None


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def switched(old, new, selection, operator):
    """Return one statement that behaves as new when selected and as old otherwise."""
    head = IF_HEAD.match(old)
    if head:
        old_close = closing_paren(old, head.end() - 1)
        new_close = closing_paren(new, head.end() - 1)
        if old_close is None or new_close is None or old[:head.end()] != new[:head.end()]:
            return None, "unbalanced condition"
        rest = old[old_close + 1:]
        if rest != new[new_close + 1:] or rest.strip() not in ("", "begin"):
            return None, "condition header with a label or a statement"
        # the reduction keeps each condition self-determined, as in the original if
        old_condition = old[head.end():old_close]
        new_condition = new[head.end():new_close]
        return (f"{head.group(1)} ({selection} ? |({new_condition}) : |({old_condition})){rest}",
                None)

    if not old.endswith(";") or not new.endswith(";"):
        return None, "not a whole statement"
    continuous = old.startswith("assign ")
    old_body = old[len("assign "):] if continuous else old
    new_body = new[len("assign "):] if continuous else new
    old_parts = split_assignment(old_body[:-1])
    new_parts = split_assignment(new_body[:-1])
    if old_parts is None or new_parts is None or old_parts[:2] != new_parts[:2]:
        return None, "not an assignment"
    target, assign_op, old_value = old_parts
    if not LVALUE.match(target):
        return None, "not a plain assignment target"
    if not continuous:
        return f"begin if ({selection}) {new} else {old} end", None

    # a dropped ! can widen the operand, and with it the context width of the other branch
    if operator == "not-dropped":
        return None, "continuous assignment whose width the fault changes"
    return f"assign {target} {assign_op} {selection} ? ({new_parts[2]}) : ({old_value});", None


def schema(table, copy_dir, ids):
    rows = [row for row in read_table(table) if row["id"] in ids]
    files = {}
    claimed = {}
    for row in rows:
        path = f"{copy_dir}/{row['file']}"
        if not os.path.exists(path):
            print(f"{row['id']} GONE {row['file']} does not exist")
            continue
        if path not in files:
            with open(path, encoding="utf-8") as handle:
                files[path] = handle.read().split("\n")
                claimed[path] = {}
        lines = files[path]
        number, reason = locate(row, lines)
        if number is None:
            print(f"{row['id']} GONE {reason}")
            continue
        if row["new"] == row["old"]:
            raise SystemExit(f"row {row['id']} does not change its line")

        first, last = statement_span(lines, number)
        shared = [other for other, span in claimed[path].items()
                  if span[0] <= last and first <= span[1]]
        if shared:
            print(f"{row['id']} COPY shares its statement with {shared[0]}")
            continue
        indent = lines[first][: len(lines[first]) - len(lines[first].lstrip())]
        old_lines = [code_of(lines[index]).strip() for index in range(first, last + 1)]
        new_lines = list(old_lines)
        new_lines[number - 1 - first] = code_of(row["new"]).strip()
        selection = f"(dj_mutant_pkg::selected == {int(row['id'].lstrip('M'))})"
        text, reason = switched(" ".join(old_lines), " ".join(new_lines), selection,
                                row["operator"])
        if text is None:
            print(f"{row['id']} COPY {reason}")
            continue

        # blank the wrapped lines so that every other row keeps its line number
        claimed[path][row["id"]] = (first, last)
        lines[first] = indent + text
        for index in range(first + 1, last + 1):
            lines[index] = ""
        print(f"{row['id']} SCHEMA {first + 1}")

    for path, lines in files.items():
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
    os.makedirs(f"{copy_dir}/dv/mutants", exist_ok=True)
    with open(f"{copy_dir}/dv/mutants/dj_mutant_pkg.sv", "w", encoding="utf-8") as handle:
        handle.write(SELECTION_PACKAGE)


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "rows":
        select(sys.argv[2], sys.argv[3], sys.argv[4], set(sys.argv[5:]))
    elif len(sys.argv) == 5 and sys.argv[1] == "apply":
        apply(sys.argv[2], sys.argv[3], sys.argv[4])
    elif len(sys.argv) >= 4 and sys.argv[1] == "schema":
        schema(sys.argv[2], sys.argv[3], set(sys.argv[4:]))
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main()
