#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COUNTS = ("cells", "macros", "unrouted")
AREAS = ("cell_area", "macro_area")
STAGES = (
    ("synth", "1_*", "1_synth"),
    ("floorplan", "2_*", "2_floorplan"),
    ("place", "3_*", "3_place"),
    ("cts", "4_*", "4_cts"),
    ("grt", "5_1_*", "5_1_grt"),
    ("route", "5_2_*", "5_2_route"),
    ("finish", "[56]_[3-9]*", "6_final"),
)
IO_LATENCY = re.compile(r"(io_latency\w*) sinks (\d+) early (\S+) late (\S+)\s*$")


def stage_folder(work, unit, kind):
    return work / unit / kind / "asap7" / f"{unit}_layout" / "base"


def read_signoff(path, problems):
    """Slack per corner, cells, area and unrouted nets from pnr_signoff.tcl."""
    figures = {}
    if not path.is_file():
        problems.append(f"no sign-off log {path}")
        return figures
    for line in path.read_text(errors="replace").splitlines():
        words = line.split()
        if not words or words[0] != "signoff":
            continue
        key = " ".join(words[1:-1])
        try:
            figures[key] = float(words[-1])
        except ValueError:
            problems.append(f"unparsed value in '{line.strip()}'")
    wanted = [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    wanted += list(COUNTS) + list(AREAS)
    for key in wanted:
        if key not in figures:
            problems.append(f"no '{key}' in {path}")
    return figures


def read_router_drc(path, problems):
    """Violation count after the last detailed-route iteration."""
    if not path.is_file():
        problems.append(f"no detailed-route log {path}")
        return None
    counts = re.findall(r"Number of violations = (\d+)", path.read_text(errors="replace"))
    if not counts:
        problems.append(f"no violation count in {path}")
        return None
    return int(counts[-1])


def read_io_latency(path, tag, problems):
    """Early and late source latency of the IO clocks, from the line with this tag."""
    if not path.is_file():
        problems.append(f"no CTS log {path}")
        return None
    lines = [line for line in path.read_text(errors="replace").splitlines()
             if line.startswith(f"{tag} sinks")]
    if not lines:
        problems.append(f"no {tag} line in {path}")
        return None
    match = IO_LATENCY.match(lines[-1])
    try:
        sinks, early, late = int(match[2]), float(match[3]), float(match[4])
    except (TypeError, ValueError):
        problems.append(f"unparsed value in '{lines[-1].strip()}'")
        return None
    if sinks == 0 or not 0 <= early <= late:
        problems.append(f"implausible io latency in '{lines[-1].strip()}'")
    return early, late


def read_stage(folder, results, signoff):
    """Last stage with a result, and the one after it if its log was started."""
    reached = "none"
    started = ""
    for name, pattern, result in STAGES:
        if (results / f"{result}.odb").is_file():
            reached = name
            started = ""
        elif any(folder.glob(f"{pattern}.log")):
            started = name
    if reached == "finish" and {"WC setup", "BC hold"} <= signoff.keys():
        reached = "signoff"
    return f"{reached}, {started}*" if started else reached


def read_runtime(folder, problems):
    """Wall time summed over the stage logs and the largest peak memory."""
    seconds = 0.0
    peak_kb = 0
    found = False
    for log in sorted(folder.glob("[1-6]_*.log")):
        text = log.read_text(errors="replace")
        for stamp, memory in re.findall(
            r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", text
        ):
            fields = [float(part) for part in stamp.split(":")]
            value = 0.0
            for field in fields:
                value = value * 60 + field
            seconds += value
            peak_kb = max(peak_kb, int(memory))
            found = True
    if not found:
        problems.append(f"no elapsed time in the stage logs of {folder}")
    return seconds, peak_kb


def main():
    parser = argparse.ArgumentParser(description="Sign-off figures of the per-unit layouts.")
    parser.add_argument("work", type=Path, help="folder holding one flow folder per unit")
    parser.add_argument("units", nargs="+", help="units to report")
    options = parser.parse_args()
    failed = False

    header = f"{'unit':<13} {'corner':<6} {'setup ps':>9} {'hold ps':>9}"
    print(header)
    rows = []
    for unit in options.units:
        problems = []
        folder = stage_folder(options.work, unit, "logs")
        figures = read_signoff(folder / "7_signoff.log", problems)
        drc = read_router_drc(folder / "5_2_route.log", problems)
        seconds, peak_kb = read_runtime(folder, problems)
        latency = read_io_latency(folder / "4_1_cts.log", "io_latency", problems)
        final_latency = None
        if (folder / "7_signoff.log").is_file():
            final_latency = read_io_latency(folder / "7_signoff.log", "io_latency_signoff",
                                            problems)
        stage = read_stage(folder, stage_folder(options.work, unit, "results"), figures)

        # CRITERIA
        for corner in CORNERS:
            setup = figures.get(f"{corner} setup")
            hold = figures.get(f"{corner} hold")
            if setup is not None and hold is not None:
                print(f"{unit:<13} {corner:<6} {setup:9.1f} {hold:9.1f}")
            for check, slack in (("setup", setup), ("hold", hold)):
                if slack is not None and slack < 0:
                    problems.append(f"negative {check} slack {slack:.1f} ps at {corner}")
        if drc is not None and drc != 0:
            problems.append(f"{drc} router DRC violations")
        unrouted = figures.get("unrouted")
        if unrouted is not None and unrouted != 0:
            problems.append(f"{unrouted:.0f} unrouted nets")

        rows.append((unit, stage, figures, drc, latency, final_latency, seconds, peak_kb))
        for problem in problems:
            print(f"FAIL {unit}: {problem}")
        failed = failed or bool(problems)

    # SIZE AND RUN TIME
    print()
    print(f"{'unit':<13} {'stage':<18} {'cells':>7} {'cell um2':>9} {'macros':>6} "
          f"{'macro um2':>10} {'DRC':>4} {'unrouted':>8} {'io early':>8} {'io late':>8} "
          f"{'final early':>11} {'final late':>10} "
          f"{'minutes':>7} {'peak GB':>7}")
    for unit, stage, figures, drc, latency, final_latency, seconds, peak_kb in rows:
        def show(key, width, digits):
            if key not in figures:
                return f"{'-':>{width}}"
            return f"{figures[key]:{width}.{digits}f}"
        early, late = (f"{value:8.1f}" for value in latency) if latency else ("-", "-")
        final_early, final_late = ((f"{value:.1f}" for value in final_latency)
                                   if final_latency else ("-", "-"))
        print(f"{unit:<13} {stage:<18} {show('cells', 7, 0)} {show('cell_area', 9, 1)} "
              f"{show('macros', 6, 0)} {show('macro_area', 10, 1)} "
              f"{drc if drc is not None else '-':>4} {show('unrouted', 8, 0)} "
              f"{early:>8} {late:>8} {final_early:>11} {final_late:>10} "
              f"{seconds / 60:7.1f} {peak_kb / 1048576:7.1f}")
    print("io early and io late are the IO clock source latencies in ps after CTS, and final")
    print("early and final late those measured again on the routed tree for the sign-off timing.")
    print("A stage marked * was started and has not finished.")
    print("pnr FAIL" if failed else "pnr PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
