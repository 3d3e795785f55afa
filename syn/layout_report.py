#!/usr/bin/env python3
# ============================================================================
# layout_report.py
# Reads the sign-off figures of one layout run
# ============================================================================

"""Usage: layout_report.py WORK_DIR TOP

Prints the figures of the routed design and whether each target is met.
Exits 1 on a missing report or section, an unparsed line or a failed
stage, and 2 when the reports are complete but a target is missed.
"""

import re
import sys
from pathlib import Path

STAGES = [
    "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report",
]

CORNERS = ["wc", "bc"]

TIMING = [f"{check}_{kind}_{corner}" for corner in CORNERS
          for check in ["setup", "hold"] for kind in ["wns", "tns"]]

FIGURES = TIMING + [
    "path_exceptions", "cells", "macros",
    "cell_area_um2", "core_area_um2", "die_area_um2", "utilization_pct",
]

# Lines of the router's violation report
DRC_LINES = [
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s*srcs: .*$"),
    re.compile(r"^\s*bbox = .*$"),
    re.compile(r"^\s*congestion information: .*$"),
    re.compile(r"^\s*comment: .*$"),
]


def fail(message):
    print(f"FAIL report: {message}")
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def check_stages(work, top):
    status = read_text(work / "flow_status.txt").split()
    if len(status) != 2 or status[0] != "0":
        fail(f"flow exit status {status}")
    logs = work / "logs" / "asap7" / top / "base"
    for stage in STAGES:
        text = read_text(logs / f"{stage}.log")
        errors = [line for line in text.splitlines() if line.startswith("[ERROR")]
        if errors:
            fail(f"stage {stage}: {errors[0]}")
    results = work / "results" / "asap7" / top / "base"
    for name in ["6_final.gds", "6_final.v", "6_final.def", "6_final.spef"]:
        if not (results / name).is_file() or (results / name).stat().st_size == 0:
            fail(f"missing result {name}")
    return int(status[1])


def read_figures(reports):
    figures = {}
    for line in read_text(reports / "flu_signoff.rpt").splitlines():
        match = re.fullmatch(r"(\w+)\s+(-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            fail(f"unparsed line in flu_signoff.rpt: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    for name in FIGURES:
        if name not in figures:
            fail(f"section {name} missing from flu_signoff.rpt")
    return figures


def count_violations(work, top, reports):
    count = 0
    for line in read_text(reports / "5_route_drc.rpt").splitlines():
        if not line.strip():
            continue
        if not any(pattern.match(line) for pattern in DRC_LINES):
            fail(f"unparsed line in 5_route_drc.rpt: {line!r}")
        if line.startswith("violation type:"):
            count += 1

    # The last count of the router must agree with its report
    log = read_text(work / "logs" / "asap7" / top / "base" / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        fail("no violation count in 5_2_route.log")
    if int(counts[-1]) != count:
        fail(f"5_2_route.log counts {counts[-1]} violations, 5_route_drc.rpt {count}")
    return count


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        sys.exit(1)
    work = Path(sys.argv[1])
    top = sys.argv[2]
    reports = work / "reports" / "asap7" / top / "base"

    seconds = check_stages(work, top)
    figures = read_figures(reports)
    violations = count_violations(work, top, reports)

    # No negative setup or hold slack at either corner
    targets = []
    for name in TIMING:
        check, kind, corner = name.split("_")
        label = f"{check} {kind.upper()} at {corner.upper()} (ps)"
        targets.append((label, figures[name], figures[name] >= 0))
    targets += [
        ("DRC violations", violations, violations == 0),
        ("timing exceptions left", figures["path_exceptions"], figures["path_exceptions"] == 0),
    ]
    print(f"{'top':<28} {top}")
    for name, value, met in targets:
        print(f"{name:<28} {value:<12g} {'met' if met else 'MISSED'}")
    print(f"{'cells':<28} {figures['cells']:g}")
    print(f"{'macros':<28} {figures['macros']:g}")
    print(f"{'cell area (um2)':<28} {figures['cell_area_um2']:g}")
    print(f"{'core area (um2)':<28} {figures['core_area_um2']:g}")
    print(f"{'utilization (%)':<28} {figures['utilization_pct']:g}")
    print(f"{'flow wall time (s)':<28} {seconds}")
    sys.exit(0 if all(met for _, _, met in targets) else 2)


if __name__ == "__main__":
    main()
