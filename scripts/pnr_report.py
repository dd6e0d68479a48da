#!/usr/bin/env python3
"""Check one layout's reports: scripts/pnr_report.py WORK_DIR TOP."""

import json
import math
import re
import sys
from pathlib import Path

PERIOD = 2083.0
CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL {message}")
    return False


def read(path):
    if not path.is_file():
        raise FileNotFoundError(f"missing report {path}")
    return path.read_text()


def port_delays(sdc, kind):
    """Ports given a min and a max delay of set_<kind>_delay."""
    found = {"min": set(), "max": set()}
    for line in sdc.splitlines():
        if not line.startswith(f"set_{kind}_delay"):
            continue
        sides = [side for side in ("min", "max") if f"-{side}" in line.split()]
        ports = re.findall(r"get_ports\s+\{([^}]+)\}", line)
        for side in sides or ("min", "max"):
            for group in ports:
                found[side].update(group.split())
    return found["min"] & found["max"]


def main(work, top):
    base = Path(work)
    reports = base / "reports/asap7" / top / "base"
    results = base / "results/asap7" / top / "base"
    logs = base / "logs/asap7" / top / "base"
    passed = True

    figures = {}
    corners = {}
    for line in read(reports / "figures.txt").splitlines():
        words = line.split()
        if words[0] == "corner":
            corners[words[1]] = {key: float(value) for key, value in zip(words[2::2], words[3::2])}
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise ValueError(f"unparsed line in figures.txt: {line}")

    if figures.get("period") != PERIOD:
        passed = fail(f"period {figures.get('period')} ps, not {PERIOD}")
    for corner in CORNERS:
        if corner not in corners:
            passed = fail(f"no figures for corner {corner}")
            continue
        slack = corners[corner]
        print(f"{corner}: setup WS {slack['setup_ws']:.1f} ps TNS {slack['setup_tns']:.1f} ps, "
              f"hold WS {slack['hold_ws']:.1f} ps TNS {slack['hold_tns']:.1f} ps")
        for key, value in slack.items():
            if not math.isfinite(value) or value < 0:
                passed = fail(f"{corner} {key} {value}")
        for key in ("setup_ws", "hold_ws"):
            if slack[key] >= PERIOD:
                passed = fail(f"{corner} {key} {slack[key]} ps, so no path was timed")

    nets = int(figures["signal_nets"])
    unrouted = int(figures["unrouted_nets"])
    print(f"nets: {nets - unrouted} of {nets} routed")
    if nets == 0 or unrouted != 0:
        passed = fail(f"{unrouted} nets unrouted")

    drc_text = read(reports / "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type", drc_text, re.M))
    if drc == 0 and drc_text.strip():
        raise ValueError("5_route_drc.rpt is not empty but lists no violation")
    print(f"router DRC violations: {drc}")
    if drc != 0:
        passed = fail(f"{drc} DRC violations")

    wiring = read(reports / "wiring.txt").split()
    if len(wiring) != 2 or wiring[0] != "wiring_faults" or not wiring[1].isdigit():
        raise ValueError(f"unparsed wiring.txt: {' '.join(wiring)}")
    print(f"opens, dead ends, rings and joints in the wiring: {wiring[1]}")
    if int(wiring[1]) != 0:
        passed = fail(f"{wiring[1]} wiring faults")

    metrics = json.loads(read(logs / "6_report.json"))
    keys = ("finish__design__instance__count__stdcell", "finish__design__instance__area",
            "finish__design__instance__utilization")
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise KeyError(f"6_report.json lacks {', '.join(missing)}")
    count, area, utilization = (metrics[key] for key in keys)
    print(f"cells {count} without fill, area {area:.0f} um2 with macros, utilization {100 * utilization:.1f}%")

    netlist = read(results / "6_final.v")
    header = netlist[netlist.index(f"module {top}"):]
    header = header[:header.index("endmodule")]
    ports = {"input": set(), "output": set()}
    for kind, high, low, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;",
                                            header, re.M):
        if high:
            bits = range(min(int(high), int(low)), max(int(high), int(low)) + 1)
            ports[kind].update(f"{name}[{bit}]" for bit in bits)
        else:
            ports[kind].add(name)
    ports["input"].discard("clk_i")
    if not ports["input"] or not ports["output"]:
        raise ValueError("no ports found in 6_final.v")
    sdc = read(results / "6_final.sdc")
    if not re.search(r"^set_clock_uncertainty\b", sdc, re.M):
        passed = fail("no clock uncertainty in 6_final.sdc")
    for kind in ("input", "output"):
        untimed = sorted(ports[kind] - port_delays(sdc, kind))
        print(f"{kind} port bits with min and max delay: {len(ports[kind]) - len(untimed)} of {len(ports[kind])}")
        if untimed:
            passed = fail(f"{kind} ports without min and max delay: {' '.join(untimed[:20])}")

    print(f"{top}: {'PASS' if passed else 'FAIL'}")
    return passed


if __name__ == "__main__":
    try:
        sys.exit(0 if main(*sys.argv[1:]) else 1)
    except (FileNotFoundError, KeyError, ValueError) as error:
        print(f"FAIL {error}")
        sys.exit(1)
