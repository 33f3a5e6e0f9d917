#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

STAGES = [
    "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts",
    "5_1_grt", "5_2_route", "5_3_fillcell", "6_1_merge", "6_report",
]


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def match(pattern, text, where):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"no line matching '{pattern}' in {where}")
    return found


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable metrics {path}: {error}") from error


def metric(values, key, where):
    if key not in values:
        raise ReportError(f"no metric {key} in {where}")
    return values[key]


def corner_slacks(reports, corners):
    path = reports / "6_corners.rpt"
    text = read(path)
    slacks = {}
    for corner in corners:
        line = match(rf"^corner {corner} setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$", text, path)
        slacks[corner] = [float(value) for value in line.groups()]
    return slacks


def total_power(reports, corner):
    path = reports / f"6_power_{corner}.rpt"
    line = match(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", read(path), path)
    return float(line.group(4))


def unit_of(name):
    parts = name.split(".")
    if parts[0] == "u_cache" and len(parts) > 2:
        return parts[1]
    return "ports" if len(parts) == 1 else parts[0]


def worst_paths(reports, count):
    path = reports / "6_setup_paths_WC.rpt"
    found = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack", read(path),
                       re.MULTILINE | re.DOTALL)
    if not found:
        raise ReportError(f"no paths in {path}")
    return sorted((float(slack), start, end) for start, end, slack in found)[:count]


def stage_times(logs):
    times = []
    for stage in STAGES:
        path = logs / f"{stage}.log"
        text = read(path)
        line = match(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB", text, path)
        hours, minutes, seconds, memory = line.groups()
        elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        times.append((stage, elapsed, int(memory) / 1024 / 1024))
    return times


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: layout_report.py WORK_HOME DESIGN_NAME FLOW_VARIANT")
    work, design, variant = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    logs = work / "logs" / "asap7" / design / variant
    reports = work / "reports" / "asap7" / design / variant

    try:
        slacks = corner_slacks(reports, ("WC", "BC"))
        final = metrics(logs / "6_report.json")
        route = metrics(logs / "5_2_route.json")
        drc_errors = int(metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json"))
        drc_text = read(reports / "5_route_drc.rpt") if drc_errors else ""
        drc_listed = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))
        if drc_listed != drc_errors:
            raise ReportError(f"the router counts {drc_errors} DRC violations but its report lists {drc_listed}")
        routed_nets = int(metric(route, "detailedroute__route__net", logs / "5_2_route.json"))
        special_nets = int(metric(route, "detailedroute__route__net__special", logs / "5_2_route.json"))
        signal_nets = int(metric(final, "finish__design__nets", logs / "6_report.json")) - special_nets
        area = float(metric(final, "finish__design__instance__area", logs / "6_report.json"))
        utilization = float(metric(final, "finish__design__instance__utilization", logs / "6_report.json"))
        stdcells = int(metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json"))
        macros = int(metric(final, "finish__design__instance__count__macros", logs / "6_report.json"))
        power = {corner: total_power(reports, corner) for corner in ("WC", "BC")}
        times = stage_times(logs)
        paths = worst_paths(reports, 10)
    except ReportError as error:
        sys.exit(f"layout report: {error}")

    run_time = sum(elapsed for _, elapsed, _ in times)
    peak_memory = max(memory for _, _, memory in times)
    rows = [
        ("setup WNS, slow corner (WC)", f"{min(slacks['WC'][0], 0.0):.1f} ps (worst slack {slacks['WC'][0]:.1f} ps)"),
        ("setup TNS, slow corner (WC)", f"{slacks['WC'][1]:.1f} ps"),
        ("setup WNS, fast corner (BC)", f"{min(slacks['BC'][0], 0.0):.1f} ps (worst slack {slacks['BC'][0]:.1f} ps)"),
        ("hold WNS, slow corner (WC)", f"{min(slacks['WC'][2], 0.0):.1f} ps (worst slack {slacks['WC'][2]:.1f} ps)"),
        ("hold WNS, fast corner (BC)", f"{min(slacks['BC'][2], 0.0):.1f} ps (worst slack {slacks['BC'][2]:.1f} ps)"),
        ("hold TNS, slow and fast corner", f"{slacks['WC'][3]:.1f} ps, {slacks['BC'][3]:.1f} ps"),
        ("design area", f"{area:.0f} um^2"),
        ("utilization", f"{100 * utilization:.1f} %"),
        ("router DRC violations", f"{drc_errors}"),
        ("nets routed", f"{routed_nets} of {signal_nets}"),
        ("total power, WC", f"{1e3 * power['WC']:.1f} mW"),
        ("total power, BC", f"{1e3 * power['BC']:.1f} mW"),
        ("cells", f"{stdcells} standard cells, {macros} macros"),
        ("peak memory", f"{peak_memory:.1f} GB"),
        ("run time", f"{run_time:.0f} s"),
    ]
    for name, value in rows:
        print(f"{name:30s} {value}")
    print()
    for stage, elapsed, memory in times:
        print(f"{stage:30s} {elapsed:8.1f} s {memory:6.1f} GB")
    print()
    print("worst setup paths, slow corner")
    for slack, start, end in paths:
        unit = unit_of(end) if "." in end else unit_of(start) + " to port"
        print(f"{slack:9.1f} ps  {unit:20s} {start} -> {end}")
    print()

    misses = []
    for corner in ("WC", "BC"):
        setup_ws, _, hold_ws, _ = slacks[corner]
        if setup_ws < 0:
            misses.append(f"setup {setup_ws:.1f} ps at {corner}")
        if hold_ws < 0:
            misses.append(f"hold {hold_ws:.1f} ps at {corner}")
    if drc_errors:
        misses.append(f"{drc_errors} DRC violations")
    if routed_nets < signal_nets:
        misses.append(f"{signal_nets - routed_nets} nets unrouted")
    print(f"verdict {'missed, ' + ', '.join(misses) if misses else 'met'}")
    if misses:
        sys.exit(1)


if __name__ == "__main__":
    main()
