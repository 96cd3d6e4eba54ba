#!/usr/bin/env python3
"""Key figures of a layout run, read from the flow's reports and logs."""

import re
import sys
from collections import defaultdict
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "af_t2t_top"
VARIANT = "base"
PERIOD_PS = 2500

STAGES = [
    "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized",
    "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route", "5_3_fillcell", "6_1_fill",
    "6_report",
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
    ours = min(need(figures, f"setup_wns_{corner}", figures_path) for corner in ("WC", "BC"))
    theirs = flow_figure(flow_path, "worst slack max")
    if abs(ours - theirs) > 0.1:
        fail(f"setup worst slack {ours} in {figures_path} but {theirs} in {flow_path}")
    for kind in ("setup", "hold"):
        counts = [need(figures, f"{kind}_failing_{corner}", figures_path) for corner in ("WC", "BC")]
        theirs = flow_figure(flow_path, f"{kind} violation count")
        if not max(counts) <= theirs <= sum(counts):
            fail(f"{kind} failing endpoints {counts} in {figures_path} but {theirs:.0f} in {flow_path}")


def unit_of(endpoint):
    """The top-level instance and the one below it, or the port."""
    parts = endpoint.replace("\\", "").split("/")[0].split(".")
    if len(parts) == 1:
        return "ports"
    return ".".join(parts[:2]) if len(parts) > 2 else parts[0]


def failing_by_unit(path, corner, kind):
    if not path.is_file():
        fail(f"missing report {path}")
    units = defaultdict(lambda: [0, 0.0])
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 4:
            fail(f"cannot parse line {number} of {path}: {line!r}")
        if fields[0] != corner or fields[1] != kind:
            continue
        unit = units[unit_of(fields[3])]
        unit[0] += 1
        unit[1] = min(unit[1], float(fields[2]))
    return sorted(units.items(), key=lambda item: item[1][1])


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
    cts = read_figures(cts_path)
    final = read_figures(final_path)
    design = read_figures(design_path)
    check_against_flow(cts, cts_path, reports / "4_cts_final.rpt")
    check_against_flow(final, final_path, reports / "6_finish.rpt")
    for result in ("6_final.v", "6_final.sdc", "6_final.gds"):
        if not (results / result).is_file():
            fail(f"missing result {results / result}")

    def row(label, value, unit=""):
        print(f"{label:<44} {value}{unit}")

    print(f"Layout of {DESIGN}, clock {PERIOD_PS} ps, results in {results}")
    row("Setup WNS / TNS at WC after CTS (ps)",
        f"{need(cts, 'setup_wns_WC', cts_path):.1f} / {need(cts, 'setup_tns_WC', cts_path):.1f}")
    row("Setup WNS / TNS at WC after route (ps)",
        f"{need(final, 'setup_wns_WC', final_path):.1f} / "
        f"{need(final, 'setup_tns_WC', final_path):.1f}")
    row("Failing setup endpoints at WC after route",
        f"{need(final, 'setup_failing_WC', final_path):.0f}")
    row("Hold WNS / TNS at BC after route (ps)",
        f"{need(final, 'hold_wns_BC', final_path):.1f} / "
        f"{need(final, 'hold_tns_BC', final_path):.1f}")
    row("Failing hold endpoints at BC after route",
        f"{need(final, 'hold_failing_BC', final_path):.0f}")
    row("Setup at BC, hold at WC after route (ps)",
        f"{need(final, 'setup_wns_BC', final_path):.1f}, "
        f"{need(final, 'hold_wns_WC', final_path):.1f}")
    row("Clock skew at WC after CTS / after route (ps)",
        f"{need(cts, 'clock_skew_WC', cts_path):.1f} / "
        f"{need(final, 'clock_skew_WC', final_path):.1f}")
    finish_path = reports / "6_finish.rpt"
    row("Slew, capacitance and fan-out faults",
        ", ".join(f"{flow_figure(finish_path, f'max {kind} violation count'):.0f}"
                  for kind in ("slew", "cap", "fanout")))
    row("Cells (no fill or taps)", f"{need(design, 'cells', design_path):.0f}")
    row("Registers", f"{need(design, 'registers', design_path):.0f}")
    row("Macros", f"{need(design, 'macros', design_path):.0f}")
    row("Core area (um2)", f"{need(design, 'core_area_um2', design_path):.0f}")
    row("Utilization, cells and macros (%)",
        f"{need(design, 'utilization_percent', design_path):.1f}")
    row("DRC violations", f"{need(design, 'drc_violations', design_path):.0f}")
    row("Antenna violations", f"{need(design, 'antenna_violations', design_path):.0f}")
    row("Wiring faults (opens, dead ends)", f"{need(design, 'wiring_faults', design_path):.0f}")

    for corner, kind in (("WC", "setup"), ("BC", "hold")):
        units = failing_by_unit(reports / "6_final_failing.rpt", corner, kind)
        if units:
            print(f"Failing {kind} endpoints at {corner} by unit (count, worst ps):")
            for unit, (count, worst) in units:
                print(f"  {unit:<42} {count:>6} {worst:>9.1f}")

    print("Stage times (s):")
    total = 0.0
    for stage in STAGES:
        seconds = stage_seconds(logs / f"{stage}.log")
        total += seconds
        print(f"  {stage:<42} {seconds:>8.0f}")
    print(f"  {'total':<42} {total:>8.0f}")


if __name__ == "__main__":
    main()
