#!/usr/bin/env python3
"""Layout checks of one routed design."""

import re
import sys
from pathlib import Path

CELL_LIMIT = 40000
CORNERS = ("WC", "BC")


class Failure(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Failure(f"missing {path}")
    return path.read_text(errors="replace")


def find(pattern, text, what, last=False, flags=0):
    matches = re.findall(pattern, text, re.MULTILINE | flags)
    if not matches:
        raise Failure(f"cannot read {what}")
    return matches[-1] if last else matches[0]


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py <flow work folder> <design>")
        return 2
    work = Path(sys.argv[1])
    top = sys.argv[2]
    logs = work / "logs/asap7" / top / "base"
    reports = work / "reports/asap7" / top / "base"
    failures = []

    def check(ok, message):
        print(f"check_layout: {'pass' if ok else 'FAIL'}: {message}")
        if not ok:
            failures.append(message)

    try:
        # Read cells and area after synthesis
        # A design without kept submodules has no hierarchy section
        stat = read(reports / "synth_stat.txt")
        if "=== design hierarchy ===" in stat:
            section = stat.split("=== design hierarchy ===")[1]
        else:
            section = find(rf"^=== {re.escape(top)} ===$(.*?)(?:^=== |\Z)", stat,
                           f"synth_stat.txt section of {top}", flags=re.DOTALL)
        cells = int(find(r"^\s*(\d+)\s+\S+\s+cells$", section, "synthesized cell count"))
        area = float(find(rf"Chip area for (?:top )?module '\\{re.escape(top)}': ([0-9.]+)",
                          stat, "synthesized area", last=True))
        print(f"check_layout: {top} synthesized cells {cells}, area {area:.0f} um2")
        check(cells <= CELL_LIMIT, f"synthesized cells {cells} within {CELL_LIMIT}")

        # Read the router's last violation count
        route = read(logs / "5_2_route.log")
        violations = int(find(r"Number of violations = (\d+)", route,
                              "router violation count", last=True))
        check(violations == 0, f"router DRC violations {violations}")

        # Read the figures of the routed design
        layout = read(logs / "layout_report.log")
        placed = int(find(r"^layout: placed cells (\d+)$", layout, "placed cells"))
        cell_area = float(find(r"^layout: cell area ([0-9.]+) um2$", layout, "cell area"))
        macros = int(find(r"^layout: macros (\d+), area [0-9.]+ um2$", layout, "macros"))
        die = find(r"^layout: die (\S+ x \S+ um)$", layout, "die size")
        utilization = float(find(r"^layout: utilization ([0-9.]+) %$", layout, "utilization"))
        print(f"check_layout: placed cells {placed}, cell area {cell_area:.0f} um2, "
              f"macros {macros}, die {die}, utilization {utilization:.1f} %")
        routed = int(find(r"^layout: routed nets (\d+)$", layout, "routed nets"))
        unrouted = int(find(r"^layout: unrouted nets (\d+)$", layout, "unrouted nets"))
        print(f"check_layout: routed nets {routed}")
        check(unrouted == 0, f"unrouted nets {unrouted}")
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                slack, tns = find(
                    rf"^layout: {kind} {corner} worst slack (-?[0-9.]+) ps tns (-?[0-9.]+) ps$",
                    layout, f"{kind} slack at {corner}")
                path = find(rf"^layout: {kind} {corner} worst path (.*)$", layout,
                            f"{kind} path at {corner}")
                print(f"check_layout: {kind} {corner} worst path {path}")
                check(float(slack) >= 0.0,
                      f"{kind} at {corner} worst slack {slack} ps, tns {tns} ps")
    except Failure as error:
        failures.append(str(error))
        print(f"check_layout: FAIL: {error}")

    if failures:
        print(f"check_layout: {top} FAILED {len(failures)} checks")
        return 1
    print(f"check_layout: {top} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
