#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

PART_INSTANCES = 4
MACRO_PREFIX = "RM_IHPSG13_"


class ReportError(Exception):
    pass


def read_liberty(paths):
    areas = {}
    flops = set()
    for path in paths:
        cell = None
        for line in Path(path).read_text().splitlines():
            match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                continue
            match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
            if match and cell and cell not in areas:
                areas[cell] = float(match.group(1))
            if cell and re.match(r"\s*ff\s*\(", line):
                flops.add(cell)
    if not areas or not flops:
        raise ReportError("no cells or no flops in the liberty files")
    return areas, flops


def module_key(name):
    return name[1:] if name.startswith("\\") else name


def read_stat(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    modules = json.loads(path.read_text()).get("modules")
    if not modules:
        raise ReportError(f"no modules in {path}")
    return {module_key(name): body["num_cells_by_type"] for name, body in modules.items()}


def leaf_counts(modules, name, cache):
    if name in cache:
        return cache[name]
    counts = Counter()
    for cell_type, number in modules[name].items():
        if cell_type in modules:
            for leaf, leaf_number in leaf_counts(modules, cell_type, cache).items():
                counts[leaf] += number * leaf_number
        else:
            counts[cell_type] += number
    cache[name] = counts
    return counts


def read_netlist(path, flops, skip_module=None):
    counts = Counter()
    registers = {}
    module = None
    instance = re.compile(r"\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    output = re.compile(r"\s*\.Q\((\\\S+|[\w$]+)\s*(\[\d+\])?\s*\)")
    flop = None
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*module\s+(\S+)", line)
        if match:
            module = match.group(1)
            continue
        if module == skip_module:
            continue
        match = instance.match(line)
        if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
            counts[match.group(1)] += 1
            flop = match.group(2).lstrip("\\") if match.group(1) in flops else None
        if flop:
            match = output.search(line)
            if match:
                registers[flop] = match.group(1).lstrip("\\") + (match.group(2) or "")
                flop = None
    if not counts:
        raise ReportError(f"no cells in {path}")
    return counts, registers


def register_of(point, registers, part_registers):
    if "/" in point:
        instance, leaf = point.rsplit("/", 1)
        if leaf in part_registers and instance.startswith("g_part["):
            return f"{instance}/{part_registers[leaf]}"
    return registers.get(point, point)


class Figures:
    def __init__(self, counts, areas, flops, known_blocks=()):
        self.cells = 0
        self.flops = 0
        self.macros = 0
        self.area = 0.0
        for cell_type, number in counts.items():
            if cell_type in known_blocks:
                continue
            if cell_type not in areas:
                raise ReportError(f"no area for cell {cell_type}")
            self.area += number * areas[cell_type]
            if cell_type.startswith(MACRO_PREFIX):
                self.macros += number
            else:
                self.cells += number
                self.flops += number if cell_type in flops else 0


def unit_name(module, top):
    marker = f"${top}."
    if marker in module:
        return module.split(marker, 1)[1].split(".")[0]
    return module


def parse_paths(text):
    paths = []
    for block in re.split(r"\n(?=Startpoint: )", text):
        start = re.search(r"^Startpoint: (\S+)", block, re.M)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if start and end and slack:
            paths.append((start.group(1), end.group(1), float(slack.group(1))))
    return paths


def sections(text):
    found = {}
    parts = re.split(r"^section (\w+)$", text, flags=re.M)
    for index in range(1, len(parts) - 1, 2):
        found[parts[index]] = parts[index + 1]
    for name in ("setup", "failing", "hold", "summary"):
        if name not in found:
            raise ReportError(f"section {name} missing from the timing log")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--liberty", required=True, nargs="+")
    args = parser.parse_args()
    build = args.build
    top = args.top

    areas, flops = read_liberty(args.liberty)

    # cells per unit after synthesis
    rows = []
    modules = read_stat(build / "cells.json")
    if top not in modules:
        raise ReportError(f"module {top} missing from cells.json")
    cache = {}
    own = Counter()
    part_counts = None
    if top == "dj_ldpc":
        part_counts = leaf_counts(read_stat(build / "dj_part" / "cells.json"), "dj_part", {})
        part = Figures(part_counts, areas, flops)
        instances = modules[top].get("dj_part", 0)
        if instances != PART_INSTANCES:
            raise ReportError(f"{instances} dj_part instances, expected {PART_INSTANCES}")
        rows.append((f"dj_part (x{instances})", part, instances))
    for cell_type, number in sorted(modules[top].items()):
        if cell_type == "dj_part" and part_counts is not None:
            continue
        if cell_type in modules:
            figures = Figures(leaf_counts(modules, cell_type, cache), areas, flops)
            rows.append((unit_name(cell_type, top), figures, number))
        else:
            own[cell_type] += number
    if own:
        name = "top-level logic" if top == "dj_ldpc" else top
        rows.append((name, Figures(own, areas, flops), 1))

    synthesized = Figures(Counter(), areas, flops)
    for _, figures, number in rows:
        synthesized.cells += number * figures.cells
        synthesized.flops += number * figures.flops
        synthesized.macros += number * figures.macros
        synthesized.area += number * figures.area

    # cells after repair
    part_registers = {}
    if top == "dj_ldpc":
        part_repaired, part_registers = read_netlist(build / "dj_part" / "dj_part_repaired.v",
                                                     flops)
        rest_repaired, registers = read_netlist(build / "dj_ldpc_repaired.v", flops,
                                                skip_module="dj_part")
        total_counts = Counter(rest_repaired)
        del total_counts["dj_part"]
        for cell_type, number in part_repaired.items():
            total_counts[cell_type] += PART_INSTANCES * number
        if rest_repaired.get("dj_part", 0) != PART_INSTANCES:
            raise ReportError("repaired netlist lost dj_part instances")
    else:
        total_counts, registers = read_netlist(build / f"{top}_repaired.v", flops)
    repaired = Figures(total_counts, areas, flops)
    buffers = repaired.cells - synthesized.cells

    # timing
    log = (build / "sta.log").read_text()
    found = sections(log)
    setup_paths = parse_paths(found["setup"])
    hold_paths = parse_paths(found["hold"])
    if not setup_paths or not hold_paths:
        raise ReportError("no setup or no hold path in the timing log")
    setup_paths.sort(key=lambda path: path[2])
    hold_paths.sort(key=lambda path: path[2])
    summary = found["summary"]
    setup = re.search(r"^worst slack max (-?[0-9.]+)", summary, re.M)
    hold = re.search(r"^worst slack min (-?[0-9.]+)", summary, re.M)
    tns = re.search(r"^tns max (-?[0-9.]+)", summary, re.M)
    failing = re.search(r"^failing endpoints (\d+)", summary, re.M)
    if not setup or not hold or not tns or not failing:
        raise ReportError("worst slack, tns or failing endpoints not found in the timing log")
    missing = re.findall(r"^Warning: .*(?:missing set_(?:input|output)_delay|no clock).*$",
                         log[: log.find("section setup")], re.M)
    if missing:
        raise ReportError("constraint check: " + " / ".join(missing))

    # report
    print(f"top {top}")
    print("unit | instances | cells | flops | macros | area_um2 (per instance)")
    for name, figures, number in rows:
        print(f"{name} | {number} | {figures.cells} | {figures.flops} | {figures.macros}"
              f" | {figures.area:.0f}")
    print(f"cells_synthesized {synthesized.cells}")
    print(f"flops {synthesized.flops}")
    print(f"macros {synthesized.macros}")
    print(f"repair_buffers {buffers}")
    print(f"cells_total {repaired.cells}")
    print(f"area_um2 {repaired.area:.0f} (standard cells and macros, before placement)")
    if top == "dj_ldpc":
        by_cells = sorted(rows, key=lambda row: -row[1].cells * row[2])[:3]
        by_flops = sorted(rows, key=lambda row: -row[1].flops * row[2])[:3]
        print("largest_cells " + ", ".join(f"{name} {figures.cells * number}"
                                           for name, figures, number in by_cells))
        print("largest_flops " + ", ".join(f"{name} {figures.flops * number}"
                                           for name, figures, number in by_flops))
    def named(point):
        register = register_of(point, registers, part_registers)
        if register == point or re.search(r"/?net\d+$", register):
            return point
        return f"{point} ({register})"

    for index, (start, end, slack) in enumerate(setup_paths[:3]):
        print(f"setup_path_{index + 1} {slack:.3f} {named(start)} -> {named(end)}")
    print(f"setup_slack_ns {float(setup.group(1)):.3f} (slow corner 1.08 V 125 C)")
    print(f"setup_tns_ns {float(tns.group(1)):.3f}")
    print(f"failing_endpoints {failing.group(1)}")
    start, end, slack = hold_paths[0]
    print(f"hold_path {slack:.3f} {named(start)} -> {named(end)}")
    print(f"hold_slack_ns {float(hold.group(1)):.3f} (fast corner 1.32 V -40 C, ideal clock,"
          " before hold repair)")


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError, ValueError, KeyError) as error:
        print(f"report error: {error}")
        sys.exit(1)
