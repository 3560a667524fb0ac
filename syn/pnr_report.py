#!/usr/bin/env python3
"""Print the figures of a finished layout run from the flow's reports.

Usage: pnr_report.py FLOW_DIR [PLATFORM/DESIGN/VARIANT]

Fails when a report, or a section of one that it reads, is missing.
"""

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    metrics = json.loads(read_text(path))
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return {key: metrics[key] for key in keys}


def read_corners(path):
    text = read_text(path)
    corners = {}
    pattern = re.compile(
        r"^corner (\S+) (setup|hold) worst_ps (\S+) total_ps (\S+) failing_ends (\d+)$"
    )
    port_pattern = re.compile(
        r"^corner (\S+) ports input_hold (\S+) output_hold (\S+) "
        r"input_setup (\S+) output_setup (\S+)$"
    )
    unrouted = None
    for line in text.splitlines():
        match = pattern.match(line)
        port_match = port_pattern.match(line)
        if match:
            corner, check, worst, total, ends = match.groups()
            corners.setdefault(corner, {})[check] = (float(worst), float(total), int(ends))
        elif port_match:
            corner, *slacks = port_match.groups()
            corners.setdefault(corner, {})["ports"] = [float(slack) for slack in slacks]
        elif line.startswith("unrouted_nets "):
            unrouted = int(line.split()[1])
        elif line.strip():
            raise ReportError(f"{path}: unparsed line {line!r}")
    if not corners:
        raise ReportError(f"{path} has no corner section")
    for corner, checks in corners.items():
        for check in ("setup", "hold", "ports"):
            if check not in checks:
                raise ReportError(f"{path} has no {check} section for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted_nets section")
    return corners, unrouted


def count_router_violations(path):
    text = read_text(path)
    count = len(re.findall(r"^violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise ReportError(f"{path}: no violation entries in a report that is not empty")
    return count


def main(argv):
    if len(argv) not in (2, 3):
        print(__doc__.strip(), file=sys.stderr)
        return 2
    flow_dir = Path(argv[1])
    variant = argv[2] if len(argv) == 3 else "asap7/amp_top/base"
    logs = flow_dir / "logs" / variant
    reports = flow_dir / "reports" / variant

    try:
        area = read_metrics(
            logs / "6_report.json",
            [
                "finish__design__instance__count__stdcell",
                "finish__design__instance__count__class:tap_cell",
                "finish__design__instance__count__macros",
                "finish__design__core__area",
                "finish__design__instance__utilization",
            ],
        )
        corners, unrouted = read_corners(reports / "6_corners.rpt")
        violations = count_router_violations(reports / "5_route_drc.rpt")
    except (ReportError, json.JSONDecodeError, ValueError) as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    print(
        f"cells               {area['finish__design__instance__count__stdcell']} "
        f"(with {area['finish__design__instance__count__class:tap_cell']} taps, without fillers)"
    )
    print(f"macros              {area['finish__design__instance__count__macros']}")
    print(f"core area           {area['finish__design__core__area']:.0f} um^2")
    print(f"utilization         {100 * area['finish__design__instance__utilization']:.1f} %")
    for corner, checks in corners.items():
        for check in ("setup", "hold"):
            worst, total, ends = checks[check]
            print(
                f"{check:5} {corner:3}           worst {worst:.1f} ps, total {total:.1f} ps, "
                f"{ends} failing ends"
            )
        input_hold, output_hold, input_setup, output_setup = checks["ports"]
        for check, from_inputs, to_outputs in (
            ("setup", input_setup, output_setup),
            ("hold", input_hold, output_hold),
        ):
            print(
                f"{check:5} {corner:3} ports     worst from inputs {from_inputs:.1f} ps, "
                f"to outputs {to_outputs:.1f} ps"
            )
    print(f"router violations   {violations}")
    print(f"unrouted nets       {unrouted}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
