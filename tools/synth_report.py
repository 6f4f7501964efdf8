#!/usr/bin/env python3
"""Report and summary line of the gatesyn runs of tools/synth.mk"""

import argparse
import re
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"^fakeram")
BLOCK_TOPS = ("kpd_top", "kpd_ceq_top")
ROW_PATTERN = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s")
FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with (-?\d+) ps to spare|missed by (\d+) ps)"
)


class ParseError(Exception):
    pass


def clock_period(sdc_path):
    match = re.search(r"^set clock_period\s+(\d+)", Path(sdc_path).read_text(), re.M)
    if not match:
        raise ParseError(f"{sdc_path}: no 'set clock_period'")
    return int(match.group(1))


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        if line.startswith("#### "):
            name = line[5:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def parse_path(lines, where):
    """First timing path of a report_checks section."""
    path = {"rows": []}
    for line in lines:
        if line.startswith("Endpoint ") and "endpoint" not in path:
            match = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", line)
            if not match:
                raise ParseError(f"{where}: endpoint line not understood: {line}")
            path["endpoint"] = match.group(1)
            path["slack"] = float(match.group(2))
        elif line.startswith("Startpoint ") and "startpoint" not in path:
            path["startpoint"] = line.split()[1].rstrip(",")
        elif "endpoint" in path and ROW_PATTERN.match(line):
            path["rows"].append(line)
        elif "endpoint" in path and " arrival at " in line:
            path["arrival"] = float(line.split()[0])
            break
    if "endpoint" not in path or "startpoint" not in path or "arrival" not in path or not path["rows"]:
        raise ParseError(f"{where}: no complete timing path")
    # the first row is the launch (register clock to output, macro or port)
    path["depth"] = len(path["rows"]) - 1
    return path


def count_endpoints(lines):
    return sum(1 for line in lines if line.startswith("Endpoint "))


def parse_run(run_dir, period):
    run = {"dir": run_dir, "top": run_dir.name}
    rc_file = run_dir / "rc"
    if not rc_file.exists():
        raise ParseError(f"{run_dir}: no exit status, the run did not finish")
    run["rc"] = int(rc_file.read_text().strip())
    run["seconds"] = int((run_dir / "seconds").read_text().strip()) if (run_dir / "seconds").exists() else None
    log = (run_dir / "synth.log").read_text(errors="replace")
    if run["rc"] != 0:
        errors = [line for line in log.splitlines() if line.startswith("ERROR")]
        run["errors"] = errors[:5] or log.splitlines()[-5:]
        return run

    match = FLOW_040.search(log)
    if not match:
        raise ParseError(f"{run_dir}/synth.log: no FLOW-040 result line")
    if int(match.group(4)) != period:
        raise ParseError(f"{run_dir}: clock of {match.group(4)} ps, constraints give {period} ps")
    run["estimate_slack"] = int(match.group(6)) if match.group(6) is not None else -int(match.group(7))
    run["relaxed"] = "[FLOW-042]" in log

    sections = split_sections((run_dir / "reports.txt").read_text(errors="replace"))
    for needed in ("results", "usage", "worst", "endpoints", "end"):
        if needed not in sections:
            raise ParseError(f"{run_dir}/reports.txt: section '{needed}' missing")

    results = {}
    for line in sections["results"]:
        for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
            if line.startswith(key + " "):
                results[key] = line[len(key) + 1:].strip()
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in results:
            raise ParseError(f"{run_dir}: '{key}' missing from the results")
    run["cells"] = int(results["cells"])
    run["flops"] = int(results["registers"])
    run["area"] = float(results["area"])
    try:
        run["slack"] = float(results["worst slack"])
        run["tns"] = float(results["total negative slack"])
    except ValueError:
        raise ParseError(f"{run_dir}: no timed path (worst slack '{results['worst slack']}')")

    macros = {}
    for line in sections["usage"]:
        fields = line.split()
        if len(fields) == 3 and MACRO_PATTERN.match(fields[2]):
            macros[fields[2]] = macros.get(fields[2], 0) + int(fields[0])
    run["macros"] = macros

    run["worst"] = parse_path(sections["worst"], f"{run_dir} worst path")
    run["failing"] = sum(
        1 for line in sections["endpoints"]
        if re.match(r"Endpoint \S+, slack -", line)
    )

    run["units"] = {}
    for name, lines in sections.items():
        if not name.startswith("unit "):
            continue
        fields = name.split()
        unit, instance, count = fields[1], (fields[2] if len(fields) == 4 else ""), int(fields[-1])
        entry = {"instance": instance, "endpoints": count}
        if count > 0:
            entry["path"] = parse_path(lines, f"{run_dir} unit {unit}")
            failing = sections.get(f"unit_failing {unit}")
            if failing is None:
                raise ParseError(f"{run_dir}: failing endpoints of {unit} missing")
            entry["failing"] = count_endpoints(failing)
        run["units"][unit] = entry
    return run


def format_path(path):
    return (f"slack {path['slack']:9.1f} ps  depth {path['depth']:3d}  "
            f"from {path['startpoint']}  to {path['endpoint']}")


# Exit with 1 on unmet timing, also where gatesyn relaxed the clock
# (FLOW-042), and with 2 where a run failed or a report could not be read.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--report", required=True, type=Path)
    parser.add_argument("tops", nargs="+")
    args = parser.parse_args()

    units = [pair.split("=")[0] for pair in args.units.split()]
    width = max([11] + [len(unit) for unit in units])
    problems = []
    try:
        period = clock_period(args.sdc)
    except (OSError, ParseError) as error:
        print(f"synth: FAIL, {error}")
        return 2

    runs = []
    for top in args.tops:
        try:
            runs.append(parse_run(args.build / top, period))
        except (OSError, ValueError, ParseError) as error:
            problems.append(str(error))

    lines = [f"Synthesis at the slow corner (ASAP7 RVT SS), clock {period} ps", ""]
    status = 0
    for run in runs:
        top = run["top"]
        lines.append(f"== {top}")
        if run["rc"] != 0:
            lines.append(f"run failed, exit {run['rc']}:")
            lines += ["  " + error for error in run["errors"]]
            problems.append(f"{top}: synthesis failed")
            lines.append("")
            continue
        macro_count = sum(run["macros"].values())
        met = run["slack"] >= 0 and run["estimate_slack"] >= 0 and not run["relaxed"]
        run["met"] = met
        if not met:
            status = max(status, 1)
        lines += [
            f"cells                 {run['cells']}",
            f"area                  {run['area']:.1f} um2",
            f"flops                 {run['flops']}",
            f"macros                {macro_count}"
            + ("  (" + ", ".join(f"{count} {name}" for name, count in sorted(run["macros"].items())) + ")"
               if run["macros"] else ""),
            f"worst setup slack     {run['slack']:.1f} ps (netlist, ideal clock, fan-out wires)",
            f"estimated slack       {run['estimate_slack']} ps (with wires, clock tree and port buffers)",
            f"total negative slack  {run['tns']:.1f} ps",
            f"failing endpoints     {run['failing']}" + ("+" if run["failing"] >= 200 else ""),
            f"clock relaxed         {'yes, FLOW-042: a path misses by over 15%, the build aimed at a slower clock' if run['relaxed'] else 'no'}",
            f"runtime               {run['seconds']} s",
            f"timing                {'MET' if met else 'FAILED'}",
            "",
            "Worst path by unit (endpoint in the unit):",
        ]
        for unit in units:
            entry = run["units"].get(unit)
            if entry is None:
                continue
            if "path" not in entry:
                lines.append(f"  {unit:<{width}} no timed endpoint")
                continue
            path = entry["path"]
            lines.append(f"  {unit:<{width}} {format_path(path)}  ({entry['failing']} failing)")
        lines.append("")

    # one row per unit, from the whole block where it was built, else from
    # the unit's own run
    lines.append("Worst path of each unit:")
    for unit in units:
        sources = [run for run in runs if run["rc"] == 0 and "path" in run["units"].get(unit, {})]
        sources.sort(key=lambda run: run["top"] not in BLOCK_TOPS)
        if not sources:
            lines.append(f"  {unit:<{width}} not built in these runs")
            continue
        entry = sources[0]["units"][unit]
        lines.append(f"  {unit:<{width}} ({sources[0]['top']} run) {format_path(entry['path'])}  "
                     f"({entry['failing']} failing)")
    lines.append("")

    for problem in problems:
        lines.append(f"ERROR: {problem}")
    args.report.parent.mkdir(parents=True, exist_ok=True)
    args.report.write_text("\n".join(lines) + "\n")

    if problems:
        status = 2
    parts = []
    for run in runs:
        if run["rc"] != 0:
            parts.append(f"{run['top']} run failed")
            continue
        parts.append(
            f"{run['top']} {'met' if run['met'] else 'FAILED'} slack {run['slack']:.0f} ps "
            f"(est. {run['estimate_slack']}){' relaxed' if run['relaxed'] else ''}, "
            f"{run['cells']} cells, {run['flops']} flops, {sum(run['macros'].values())} macros, "
            f"area {run['area']:.0f}"
        )
    verdict = {0: "PASS", 1: "FAIL", 2: "ERROR"}[status]
    print(f"synth: {verdict}: " + "; ".join(parts + problems) + f" (see {args.report})")
    return status


if __name__ == "__main__":
    sys.exit(main())
