#!/usr/bin/env python3
"""One line per laid-out unit from the flow's reports; exits 1 on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")

SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)$")
NETS_LINE = re.compile(r"nets signal (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"cells (\d+) area ([\d.]+)$")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+(.*)\[get_ports \{([^}]*)\}\]\s*$")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]\s*$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if match := SLACK_LINE.match(line):
            corner, side, wns, tns = match.groups()
            figures[(corner, side)] = (float(wns), float(tns))
        elif match := NETS_LINE.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := CELLS_LINE.match(line):
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
        elif line:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    needed = [(corner, side) for corner in CORNERS for side in SIDES] + ["nets", "cells"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"no figure {key} in {path}")
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return int(metrics[key])


def read_utilization(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    key = "finish__design__instance__utilization"
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def read_ports(path):
    """Port bits of the routed netlist, by direction."""
    ports = {"input": set(), "output": set()}
    for line in path.read_text().splitlines():
        match = PORT_DECL.match(line)
        if not match:
            continue
        direction, msb, lsb, names = match.groups()
        if direction == "inout":
            raise ReportError(f"inout port in {path}: {line.strip()!r}")
        for name in (name.strip() for name in names.split(",")):
            if msb is None:
                ports[direction].add(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"no port declarations in {path}")
    return ports


def read_port_delays(path):
    """Ports of the final constraints with both a minimum and a maximum delay."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    clocks = set()
    bounds = {"input": {}, "output": {}}
    for line in path.read_text().splitlines():
        if match := CLOCK_PORT.match(line):
            clocks.update(match.group(1).split())
        elif match := PORT_DELAY.match(line):
            direction, options, names = match.groups()
            words = options.split()
            if "-rise" in words or "-fall" in words:
                raise ReportError(f"delay of one edge only in {path}: {line!r}")
            sides = {side for side in ("min", "max") if f"-{side}" in words} or {"min", "max"}
            for name in names.split():
                bounds[direction].setdefault(name, set()).update(sides)
    complete = {direction: {name for name, sides in found.items() if sides == {"min", "max"}}
                for direction, found in bounds.items()}
    return clocks, complete


def port_misses(ports, clocks, complete):
    """Data ports (every input but the clock, every output) without both delays."""
    missing = sorted((ports["input"] - clocks - complete["input"])
                     | (ports["output"] - complete["output"]))
    return len(ports["input"] - clocks) + len(ports["output"]), missing


def read_seconds(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return int(path.read_text().strip())


def unit_line(build, unit):
    unit_dir = build / unit
    base = Path("flow") / "{}" / "asap7" / unit / "base"
    reports = unit_dir / str(base).format("reports")
    logs = unit_dir / str(base).format("logs")
    if not (unit_dir / "final.v").is_file():
        raise ReportError(f"missing {unit_dir / 'final.v'} (layout did not finish)")
    figures = read_signoff(reports / "kpd_signoff.rpt")
    drc = read_drc(logs / "5_2_route.json")
    utilization = read_utilization(logs / "6_report.json")
    results = unit_dir / str(base).format("results")
    clocks, complete = read_port_delays(results / "6_final.sdc")
    ports = read_ports(unit_dir / "final.v")
    port_count, unconstrained = port_misses(ports, clocks, complete)
    seconds = read_seconds(unit_dir / "synth.seconds") + read_seconds(unit_dir / "flow.seconds")
    defines = (unit_dir / "defines").read_text().split() if (unit_dir / "defines").is_file() else None
    if defines is None:
        raise ReportError(f"missing {unit_dir / 'defines'}")
    size = " ".join(defines) if defines else "whole"

    failures = []
    slacks = []
    for corner in CORNERS:
        for side in SIDES:
            wns, tns = figures[(corner, side)]
            slacks.append(f"{corner} {side} {wns:7.1f}/{tns:.1f}")
            if wns < 0 or tns < 0:
                failures.append(f"{corner} {side}")
    if drc:
        failures.append("DRC")
    if figures["unrouted"]:
        failures.append("unrouted")
    if unconstrained:
        failures.append(f"{len(unconstrained)} ports without min and max delay, "
                        f"such as {unconstrained[0]}")

    verdict = "pass" if not failures else "FAIL (" + ", ".join(failures) + ")"
    line = (f"{unit:13s} {figures['cells']:8d} cells {figures['area']:9.1f} um2 "
            + f"{100 * utilization:5.1f} %  "
            + "  ".join(slacks)
            + f"  drc {drc}  unrouted {figures['unrouted']}"
            + f"  ports {port_count - len(unconstrained)}/{port_count} timed"
            + f"  {seconds} s  {size}  {verdict}")
    return line, not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--report", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    lines = ["unit             cells       area    util  slack wns/tns in ps (setup and hold at WC and BC)"]
    passed = True
    for unit in args.units:
        try:
            line, ok = unit_line(args.build, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            line, ok = f"{unit:13s} FAIL: {error}", False
        lines.append(line)
        passed = passed and ok

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.report:
        args.report.write_text(text)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
