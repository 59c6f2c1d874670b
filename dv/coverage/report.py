#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
REGIONS_SHOWN = 20


def fail(message):
    print(f"coverage: {message}")
    print("CHECK coverage-lines FAIL (no figure)")
    print("CHECK coverage-points FAIL (no figure)")
    sys.exit(1)


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split("|")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            fail(f"{path}:{number}: expected 'file | start | end | reason'")
        rules.append(tuple(field.strip() for field in fields))
    return rules


def excluded_lines(rules, files):
    # every rule must match at least once, so a stale entry is noticed
    lines = defaultdict(set)
    for pattern, start, end, reason in rules:
        matched = False
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            text = Path(name).read_text().splitlines()
            first = None
            for number, source in enumerate(text, 1):
                if first is None and re.search(start, source):
                    first = number
                if first is not None and re.search(end, source):
                    lines[name].update(range(first, number + 1))
                    matched = True
                    first = None
        if not matched:
            fail(f"exclusion '{pattern} | {start} | {end}' matches no code")
    return lines


def parse_data(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)

    # every run passed and left its data file
    results = Path(args.results).read_text().splitlines() if Path(args.results).exists() else []
    data_files = []
    problems = []
    for run in args.runs.split():
        build, test, seed = run.split("/")
        verdict = [line for line in results if line.startswith(f"TEST {build}/{test} ")]
        if not verdict or " PASS " not in verdict[0] + " ":
            problems.append(f"{run}: {verdict[0] if verdict else 'no verdict'}")
        data = Path(args.data) / f"{test}-{seed}.dat"
        if not data.exists():
            problems.append(f"{run}: no data file {data}")
        data_files.append(str(data))
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        fail(f"{len(problems)} runs failed or left no data")

    merged = out / "merged.dat"
    tool = subprocess.run(["verilator_coverage", "--write", str(merged)] + data_files,
                          capture_output=True, text=True)
    if tool.returncode != 0 or not merged.exists():
        fail(f"verilator_coverage --write failed: {tool.stderr.strip()[:400]}")
    points = parse_data(merged)

    # source points, one per file, line, column and kind over every instance
    code = {}
    cover = {}
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind == "user":
            if not name.endswith(Path(args.points).name):
                continue
            # the hierarchy ends in the label, below the bound instance u_cover
            hier = fields.get("h", "")
            key = hier.split(".u_cover.", 1)[1] if ".u_cover." in hier else fields.get("o", "")
            cover[key] = cover.get(key, 0) + count
        elif kind in ("line", "branch"):
            if not name.startswith("rtl/"):
                continue
            key = (name, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            span = fields.get("S", fields.get("l", "0"))
            previous = code.get(key, (0, span))
            code[key] = (previous[0] + count, span)
        else:
            fail(f"coverage point of unknown type '{kind}'")

    rules = read_exclusions(args.exclusions)
    excluded = excluded_lines(rules, sorted({key[0] for key in code}))

    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    holes = []
    for key, (count, span) in sorted(code.items()):
        name, line, _, kind, comment = key
        entry = per_file[name]
        if line in excluded.get(name, ()):
            entry["excluded"] += 1
            continue
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            holes.append((name, line, span, kind, comment))

    print(f"{'file':24} {'lines':>9} {'':>6} {'branches':>9} {'':>6} {'excluded':>8}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(per_file):
        entry = per_file[name]
        cells = []
        for kind in ("line", "branch"):
            hit, all_points = entry[kind]
            total[kind][0] += hit
            total[kind][1] += all_points
            share = f"{100.0 * hit / all_points:5.1f}%" if all_points else "     -"
            cells.append(f"{f'{hit}/{all_points}':>9} {share}")
        print(f"{name:24} {cells[0]} {cells[1]} {entry['excluded']:8}")
    hit = total["line"][0] + total["branch"][0]
    all_points = total["line"][1] + total["branch"][1]
    if all_points == 0:
        fail("no line or branch points in rtl/")
    figure = 100.0 * hit / all_points
    cells = [f"{f'{total[kind][0]}/{total[kind][1]}':>9} {100.0 * total[kind][0] / max(total[kind][1], 1):5.1f}%"
             for kind in ("line", "branch")]
    print(f"{'total':24} {cells[0]} {cells[1]}")

    # uncovered regions: neighbouring uncovered points of one file
    regions = []
    for name, line, span, kind, comment in holes:
        last = max([line] + [int(number) for number in re.findall(r"\d+", span)])
        if regions and regions[-1][0] == name and line <= regions[-1][2] + 1:
            regions[-1][2] = max(regions[-1][2], last)
            regions[-1][3] += 1
        else:
            regions.append([name, line, last, 1])
    (out / "holes.txt").write_text(
        "".join(f"{name}:{line} {kind} {comment}\n" for name, line, _, kind, comment in holes))
    print(f"largest uncovered regions ({len(regions)} in all, list in {out / 'holes.txt'}):")
    for name, first, last, count in sorted(regions, key=lambda r: (-r[3], -(r[2] - r[1])))[
            :REGIONS_SHOWN]:
        print(f"  {name}:{first}-{last} {count} point{'s' if count > 1 else ''}")

    # cover points, every label of the bind file present in the data
    labels = set(re.findall(r"^\s*(\w+)\s*:\s*\n\s*cover property", Path(args.points).read_text(),
                            re.M))
    seen = {key.rsplit(".", 1)[-1] for key in cover}
    missing = sorted(labels - seen)
    for label in missing:
        print(f"coverage: cover point {label} is not in the data")
    missed = sorted(key for key, count in cover.items() if count == 0)
    for key in missed:
        print(f"  missed cover point {key}")
    hit_points = len(cover) - len(missed)

    lines_ok = figure >= TARGET
    points_ok = not missing and cover and not missed
    print(f"CHECK coverage-lines {'PASS' if lines_ok else 'FAIL'} ({figure:.1f}%)")
    print(f"CHECK coverage-points {'PASS' if points_ok else 'FAIL'} "
          f"({hit_points} of {len(cover)} hit)")
    sys.exit(0 if lines_ok and points_ok else 1)


if __name__ == "__main__":
    main()
