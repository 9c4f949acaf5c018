#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

TARGET_PERCENT = 4.0
CLOCK_PS = 2500.0
TOP = "cml_llc"

# Hierarchies counted as tracker, hash and search logic, each with everything
# below it: the tracker with its sweep, the search with its hashes, the lane
# selection and pass length in the tag pipeline, and the CTRL, SWEEP and
# hash-mask registers. Every one of them must be in the netlist.
COUNTED_MODULES = ("cml_blp", "cml_repl_search", "cml_bank_hash", "cml_tag_lanes", "cml_csr_bank")


def liberty_areas(paths):
    areas = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt", errors="replace") as handle:
            cell = None
            for line in handle:
                found = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if found:
                    cell = found.group(1)
                    continue
                found = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if found and cell is not None and cell not in areas:
                    areas[cell] = float(found.group(1))
    return areas


def read_stat(path):
    """Local cells and submodules of every module in a Yosys stat report."""
    modules = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            header = re.match(r"^=== (.+) ===$", line.strip())
            if header:
                name = header.group(1)
                current = None if name == "design hierarchy" else name
                if current is not None:
                    modules[current] = {"cells": {}, "submodules": {}, "dashed": {}}
                continue
            if current is None:
                continue
            row = re.match(r"^\s+(\d+)\s+(\S+)\s+(\S+)$", line)
            if not row:
                continue
            count, area, name = int(row.group(1)), row.group(2), row.group(3)
            if name in ("cells", "submodules", "wires", "ports", "memories", "processes"):
                continue
            modules[current]["dashed" if area == "-" else "cells"][name] = count

    # A row without an area is a submodule when that module has a section
    for module in modules.values():
        for name, count in module.pop("dashed").items():
            module["submodules" if name in modules else "cells"][name] = count
    return modules


def main():
    parser = argparse.ArgumentParser(description="Area share and timing of the synthesized slice.")
    parser.add_argument("stat", help="Yosys stat report of the hierarchical netlist")
    parser.add_argument("timing", help="OpenSTA report from synth_timing.tcl")
    parser.add_argument("libs", nargs="+", help="Liberty files of the standard cells and macros")
    options = parser.parse_args()
    problems = []

    # AREA
    areas = liberty_areas(options.libs)
    modules = read_stat(options.stat)
    if TOP not in modules:
        print(f"FAIL no module {TOP} in {options.stat}")
        return 1
    bases = {name.split("$")[0] for name in modules}
    for base in COUNTED_MODULES:
        if base not in bases:
            problems.append(f"no {base} hierarchy in the netlist")

    total = 0.0
    counted = []
    unknown = set()

    def local_area(module):
        area = 0.0
        for cell, count in modules[module]["cells"].items():
            if cell.startswith("fakeram"):
                continue
            if cell not in areas:
                unknown.add(cell)
                continue
            area += count * areas[cell]
        return area

    def visit(module, multiplicity, inside):
        nonlocal total
        if module not in modules:
            problems.append(f"submodule {module} has no statistics")
            return
        here = inside or module.split("$")[0] in COUNTED_MODULES
        area = local_area(module) * multiplicity
        total += area
        if here:
            counted.append((module, multiplicity, area))
        for child, count in modules[module]["submodules"].items():
            visit(child, multiplicity * count, here)

    visit(TOP, 1, False)
    if unknown:
        problems.append(f"cells without a Liberty area: {', '.join(sorted(unknown))}")

    counted_area = sum(area for _, _, area in counted)
    share = 100.0 * counted_area / total if total else 0.0
    print(f"standard-cell area of {TOP}, macros excluded: {total:.1f} um2")
    print("hierarchies counted as tracker, hash and search logic (own cells, all instances):")
    for module, instances, area in counted:
        print(f"  {module:<70} {instances:3d} x {area / instances:8.1f} = {area:9.1f} um2")
    print(f"  {'counted':<70} {'':16} {counted_area:9.1f} um2")
    print(f"tracker, hash and search share: {share:.2f}% (target at most {TARGET_PERCENT:.0f}%)")
    if share > TARGET_PERCENT:
        problems.append(f"area share {share:.2f}% is above {TARGET_PERCENT:.0f}%")

    # TIMING
    with open(options.timing, encoding="utf-8") as handle:
        report = handle.read()
    slack = re.search(r"^worst slack max (\S+)$", report, re.M)
    tns = re.search(r"^tns max (\S+)$", report, re.M)
    if not slack or not tns:
        problems.append(f"no worst slack or TNS in {options.timing}")
    else:
        value = float(slack.group(1))
        if abs(value) >= 1e20:
            problems.append("no constrained path was timed")
        print(f"worst setup slack at the slow corner, before placement: {value:.1f} ps "
              f"(clock {CLOCK_PS:.0f} ps), total negative slack {float(tns.group(1)):.1f} ps")
        if value < 0:
            problems.append("negative setup slack")

    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
