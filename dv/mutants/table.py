"""Read the mutant table and apply one row to a copy of the tree.

table.py rows TABLE all|ci UNITS_FILE [ID...]
    prints id, unit, test, seed and waiver of each selected row, tab separated
table.py apply TABLE ID COPY_DIR
    changes the row's line in COPY_DIR; prints the line number used, or GONE with a reason
"""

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
    recorded = int(row["line"])
    hits = [number for number, text in enumerate(lines, start=1) if text == row["old"]]
    if recorded in hits:
        number = recorded
    elif len(hits) == 1:
        number = hits[0]
    elif not hits:
        print(f"GONE old text not found in {row['file']}")
        return
    else:
        where = ", ".join(str(hit) for hit in hits)
        print(f"GONE old text moved from line {recorded} and occurs at lines {where}")
        return
    if row["new"] == row["old"]:
        raise SystemExit(f"row {ident} does not change its line")
    lines[number - 1] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"LINE {number}")


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "rows":
        select(sys.argv[2], sys.argv[3], sys.argv[4], set(sys.argv[5:]))
    elif len(sys.argv) == 5 and sys.argv[1] == "apply":
        apply(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main()
