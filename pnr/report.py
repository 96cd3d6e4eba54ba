#!/usr/bin/env python3
"""Key figures of a layout run, read from the flow's reports and logs, and its sign-off verdict."""

import re
import sys
from collections import defaultdict
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "af_t2t_top"
VARIANT = "base"
PERIOD_PS = 2500
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

STAGES = [
    "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized",
    "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route", "5_3_fillcell", "6_1_fill",
    "6_report",
]

# faults of the final layout that fail the run, by their key in the design report
LAYOUT_FAULTS = [
    ("drc_violations", "DRC violations"),
    ("antenna_violations", "Antenna violations"),
    ("unrouted_nets", "Unrouted nets"),
    ("wiring_faults", "Wiring faults (opens, dead ends)"),
]


def fail(message):
    print(f"pnr report: {message}", file=sys.stderr)
    sys.exit(1)


def read_figures(path):
    """A file of "key value" lines, every value a number."""
    if not path.is_file():
        fail(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            fail(f"cannot parse line {number} of {path}: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    return figures


def need(figures, key, path):
    if key not in figures:
        fail(f"no {key} in {path}")
    return figures[key]


def stage_seconds(log):
    if not log.is_file():
        fail(f"missing log {log}")
    times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec",
                       log.read_text(errors="replace"), re.M)
    if not times:
        fail(f"no elapsed time in {log}")
    hours, minutes, seconds = times[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)


def flow_figure(path, pattern):
    """One number from the flow's own report of a stage."""
    if not path.is_file():
        fail(f"missing report {path}")
    match = re.search(rf"^{pattern} (-?\d+(?:\.\d+)?)$", path.read_text(), re.M)
    if not match:
        fail(f"no {pattern!r} in {path}")
    return float(match.group(1))


def check_against_flow(figures, figures_path, flow_path):
    """The hooks time each corner and the flow both at once, so the two must agree."""
    ours = min(need(figures, f"setup_wns_{corner}", figures_path) for corner in CORNERS)
    theirs = flow_figure(flow_path, "worst slack max")
    if abs(ours - theirs) > 0.1:
        fail(f"setup worst slack {ours} in {figures_path} but {theirs} in {flow_path}")
    for check in CHECKS:
        counts = [need(figures, f"{check}_failing_{corner}", figures_path) for corner in CORNERS]
        theirs = flow_figure(flow_path, f"{check} violation count")
        if not max(counts) <= theirs <= sum(counts):
            fail(f"{check} failing endpoints {counts} in {figures_path} but {theirs:.0f} in {flow_path}")


def unit_of(endpoint):
    """The top-level instance and the one below it, or the port."""
    parts = endpoint.replace("\\", "").split("/")[0].split(".")
    if len(parts) == 1:
        return "ports"
    return ".".join(parts[:2]) if len(parts) > 2 else parts[0]


def failing_by_unit(path, corner, check):
    if not path.is_file():
        fail(f"missing report {path}")
    units = defaultdict(lambda: [0, 0.0])
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 4:
            fail(f"cannot parse line {number} of {path}: {line!r}")
        if fields[0] != corner or fields[1] != check:
            continue
        unit = units[unit_of(fields[3])]
        unit[0] += 1
        unit[1] = min(unit[1], float(fields[2]))
    return sorted(units.items(), key=lambda item: item[1][1])


def timing_rows(figures, path, stage):
    """Worst and total negative slack and failing endpoints of each check at each corner."""
    rows = []
    for check in CHECKS:
        for corner in CORNERS:
            worst = need(figures, f"{check}_wns_{corner}", path)
            total = need(figures, f"{check}_tns_{corner}", path)
            failing = need(figures, f"{check}_failing_{corner}", path)
            rows.append((f"{check.capitalize()} at {corner} {stage}", worst, total, failing))
    return rows


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py LAYOUT_BUILD_FOLDER")
    work = Path(sys.argv[1])
    reports = work / "reports" / PLATFORM / DESIGN / VARIANT
    logs = work / "logs" / PLATFORM / DESIGN / VARIANT
    results = work / "results" / PLATFORM / DESIGN / VARIANT

    cts_path = reports / "4_cts_corners.rpt"
    final_path = reports / "6_final_corners.rpt"
    design_path = reports / "6_final_design.rpt"
    finish_path = reports / "6_finish.rpt"
    cts = read_figures(cts_path)
    final = read_figures(final_path)
    design = read_figures(design_path)
    check_against_flow(cts, cts_path, reports / "4_cts_final.rpt")
    check_against_flow(final, final_path, finish_path)
    for result in ("6_final.v", "6_final.sdc", "6_final.gds"):
        if not (results / result).is_file():
            fail(f"missing result {results / result}")

    cts_rows = timing_rows(cts, cts_path, "after CTS")
    final_rows = timing_rows(final, final_path, "after route")
    faults = [(label, need(design, key, design_path)) for key, label in LAYOUT_FAULTS]

    def row(label, value):
        print(f"{label:<44} {value}")

    print(f"Layout of {DESIGN}, clock {PERIOD_PS} ps, results in {results}")
    print(f"{'Timing (ps)':<44} {'WNS':>9} {'TNS':>11} {'failing':>8}")
    for label, worst, total, failing in cts_rows + final_rows:
        print(f"{label:<44} {worst:>9.1f} {total:>11.1f} {failing:>8.0f}")
    row("Clock skew at WC after CTS / after route (ps)",
        f"{need(cts, 'clock_skew_WC', cts_path):.1f} / "
        f"{need(final, 'clock_skew_WC', final_path):.1f}")
    row("Slew, capacitance and fan-out faults",
        ", ".join(f"{flow_figure(finish_path, f'max {kind} violation count'):.0f}"
                  for kind in ("slew", "cap", "fanout")))
    row("Cells (no fill or taps)", f"{need(design, 'cells', design_path):.0f}")
    row("Registers", f"{need(design, 'registers', design_path):.0f}")
    row("Macros", f"{need(design, 'macros', design_path):.0f}")
    row("Core area (um2)", f"{need(design, 'core_area_um2', design_path):.0f}")
    row("Utilization, cells and macros (%)",
        f"{need(design, 'utilization_percent', design_path):.1f}")
    for label, count in faults:
        row(label, f"{count:.0f}")

    for corner in CORNERS:
        for check in CHECKS:
            units = failing_by_unit(reports / "6_final_failing.rpt", corner, check)
            if units:
                print(f"Failing {check} endpoints at {corner} by unit (count, worst ps):")
                for unit, (count, worst) in units:
                    print(f"  {unit:<42} {count:>6} {worst:>9.1f}")

    print("Stage times (s):")
    total = 0.0
    for stage in STAGES:
        seconds = stage_seconds(logs / f"{stage}.log")
        total += seconds
        print(f"  {stage:<42} {seconds:>8.0f}")
    print(f"  {'total':<42} {total:>8.0f}")

    # Sign-off is on the routed and extracted layout. The figures after CTS are shown only.
    # A slack under 0.05 ps prints as -0.0, so the failing count is tested as well.
    failed = []
    for label, worst, _, failing in final_rows:
        if worst < 0 or failing > 0:
            endpoints = "endpoint" if failing == 1 else "endpoints"
            failed.append(f"{label}: worst slack {worst:.1f} ps, {failing:.0f} failing {endpoints}")
    for label, count in faults:
        if count != 0:
            failed.append(f"{label}: {count:.0f}")
    if failed:
        for line in failed:
            print(f"FAILED {line}")
        sys.exit(1)
    print("PASSED setup and hold at WC and BC after route, no DRC, antenna or wiring fault, "
          "every net routed")


if __name__ == "__main__":
    main()
