#!/usr/bin/env python3
"""Sign-off check of the layout: reads the flow's reports and logs, fails on anything missing."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(errors, text):
    errors.append(text)
    print(f"FAIL {text}")


def read(errors, path, cache={}):
    if path not in cache:
        if path.is_file():
            cache[path] = path.read_text(errors="replace")
        else:
            cache[path] = None
            fail(errors, f"missing {path}")
    return cache[path]


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: pnr_check.py PNR_DIR [DESIGN]")
    pnr_dir = Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) == 3 else "kor_d2d_adapter"
    flow = ("asap7", design, "base")
    reports = pnr_dir.joinpath("reports", *flow)
    logs = pnr_dir.joinpath("logs", *flow)
    errors = []

    # Figures written by the final report hook
    figures = {}
    text = read(errors, reports / "6_signoff.rpt")
    for line in (text or "").splitlines():
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            fail(errors, f"unparsed line in 6_signoff.rpt: {line!r}")
            continue
        figures[match.group(1)] = float(match.group(2))

    names = [f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS
             for kind in ("worst", "total")]
    names += ["core_area", "cell_area", "utilization", "cells", "macros", "nets", "unrouted_nets"]
    for name in names:
        if name not in figures:
            fail(errors, f"no figure {name}")

    # Timing
    for corner in CORNERS:
        for check in CHECKS:
            worst = figures.get(f"{corner}_{check}_worst")
            total = figures.get(f"{corner}_{check}_total")
            if worst is None or total is None:
                continue
            print(f"{corner} {check:5} worst slack {worst:9.2f} ps   total negative slack {total:10.2f} ps")
            if worst < 0 or total < 0:
                fail(errors, f"negative {check} slack at {corner}")

    # Routing
    if "nets" in figures:
        print(f"nets routed {figures['nets'] - figures.get('unrouted_nets', 0):.0f} of {figures['nets']:.0f}")
        if figures["nets"] == 0 or figures.get("unrouted_nets", 1) != 0:
            fail(errors, "unrouted nets")

    # Router DRC: the report lists each violation; the route log gives the count of the last pass
    drc_text = read(errors, reports / "5_route_drc.rpt")
    route_log = read(errors, logs / "5_2_route.log")
    if drc_text is not None:
        listed = len(re.findall(r"^\s*violation type", drc_text, re.MULTILINE))
        print(f"router DRC violations listed {listed}")
        if listed:
            fail(errors, f"{listed} router DRC violations")
    if route_log is not None:
        counts = re.findall(r"Number of violations = (\d+)", route_log)
        if not counts:
            fail(errors, "no violation count in 5_2_route.log")
        else:
            print(f"router DRC violations after the last pass {counts[-1]}")
            if int(counts[-1]):
                fail(errors, f"{counts[-1]} router DRC violations in 5_2_route.log")

    # Area and size
    for name, unit in (("core_area", " um2"), ("cell_area", " um2"), ("utilization", " %"),
                       ("cells", ""), ("macros", "")):
        if name in figures:
            print(f"{name.replace('_', ' ')} {figures[name]:g}{unit}")

    # Hold repair: the buffers each step inserted (RSZ-0032), or its word that nothing needed
    # them (RSZ-0033). Clock tree synthesis always repairs hold, so its figure must be there.
    hold_buffers = 0
    for step in ("3_4_place_resized", "4_1_cts", "5_1_grt", "5_2_route"):
        log = read(errors, logs / f"{step}.log")
        repaired = False
        for line in (log or "").splitlines():
            if re.search(r"RSZ-00(46|32|33)\b|hold buffers", line):
                print(f"{step}: {line.strip()}")
            match = re.search(r"RSZ-0032\].*?(\d+) hold buffers", line)
            if match:
                hold_buffers += int(match.group(1))
                repaired = True
            elif "RSZ-0033" in line:
                repaired = True
        if step == "4_1_cts" and log is not None and not repaired:
            fail(errors, "no hold repair figure in 4_1_cts.log")
    print(f"hold buffers inserted {hold_buffers}")

    # Final stage and the routed netlist
    read(errors, logs / "6_report.log")
    netlist = read(errors, pnr_dir / f"{design}_routed.v")
    if netlist is not None and "endmodule" not in netlist:
        fail(errors, "routed netlist is cut short")

    # Errors anywhere in the flow
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("[ERROR"):
                fail(errors, f"{log.name}: {line.strip()}")

    if errors:
        print(f"pnr check failed: {len(errors)} problem(s)")
        sys.exit(1)
    print("pnr check passed")


if __name__ == "__main__":
    main()
