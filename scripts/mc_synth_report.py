#!/usr/bin/env python3
import argparse
import re
import sys

from synth_report import liberty_areas, read_stat

CLOCK_PS = 2500.0
TOP = "cml_mc"
UNITS = ("cml_mc_host", "cml_mc_rdq", "cml_mc_wrq", "cml_mc_sched", "cml_mc_dfi", "cml_mc_csr",
         "cml_mc_scrub", "cml_mc_clear_merge")


def main():
    parser = argparse.ArgumentParser(description="Area per unit and timing of the controller.")
    parser.add_argument("stat", help="Yosys stat report of the hierarchical netlist")
    parser.add_argument("timing", help="OpenSTA report from synth_timing.tcl")
    parser.add_argument("libs", nargs="+", help="Liberty files of the standard cells and macros")
    options = parser.parse_args()
    problems = []

    # AREA PER UNIT
    # Each hierarchy below the top is summed with everything under it, and
    # macros are counted apart.
    areas = liberty_areas(options.libs)
    modules = read_stat(options.stat)
    if TOP not in modules:
        print(f"FAIL no module {TOP} in {options.stat}")
        return 1
    unknown = set()

    def subtree(module, multiplicity):
        cells, macros = 0.0, 0.0
        if module not in modules:
            problems.append(f"submodule {module} has no statistics")
            return cells, macros
        for cell, count in modules[module]["cells"].items():
            if cell not in areas:
                unknown.add(cell)
            elif cell.startswith("fakeram"):
                macros += count * multiplicity * areas[cell]
            else:
                cells += count * multiplicity * areas[cell]
        for child, count in modules[module]["submodules"].items():
            child_cells, child_macros = subtree(child, multiplicity * count)
            cells += child_cells
            macros += child_macros
        return cells, macros

    total_cells, total_macros = subtree(TOP, 1)
    units = {}
    for child, count in modules[TOP]["submodules"].items():
        cells, macros = subtree(child, count)
        base = re.sub(r"^\$paramod\$?\\?|[$\\].*$", "", child) or child
        units.setdefault(base, [0, 0.0, 0.0])
        units[base][0] += count
        units[base][1] += cells
        units[base][2] += macros
    if unknown:
        problems.append(f"cells without a Liberty area: {', '.join(sorted(unknown))}")
    for unit in UNITS:
        if unit not in units:
            problems.append(f"no {unit} hierarchy under {TOP}")
    print(f"{'unit':<28} {'instances':>9} {'cells um2':>12} {'macros um2':>12}")
    for unit, (count, cells, macros) in sorted(units.items()):
        print(f"{unit:<28} {count:>9} {cells:>12.1f} {macros:>12.1f}")
    print(f"{TOP + ' total':<28} {'':>9} {total_cells:>12.1f} {total_macros:>12.1f}")

    # TIMING
    with open(options.timing, encoding="utf-8") as handle:
        report = handle.read()
    # Every path must be captured one period after launch, so that the slack is
    # that of the stated clock.
    edges = {float(edge) for edge in
             re.findall(r"^\s*([-0-9.]+)\s+[-0-9.]+\s+clock core_clock \(rise edge\)$", report, re.M)}
    if not edges:
        problems.append(f"no clock edge of core_clock in {options.timing}")
    elif edges != {0.0, CLOCK_PS}:
        problems.append(f"clock edges {sorted(edges)} ps, not 0 and {CLOCK_PS:.0f} ps")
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
