#!/usr/bin/env python3
"""Coverage runs: give each bench run its own data file, then merge and check the RTL."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

from summarize import known_tests

TARGET = 90.0
KINDS = ("line", "branch")


def wrap(args):
    os.makedirs(args.out, exist_ok=True)
    index = 0
    while True:
        path = os.path.join(args.out, f"{args.name}-{index:04d}.dat")
        try:
            os.close(os.open(path, os.O_CREAT | os.O_EXCL | os.O_WRONLY))
            break
        except FileExistsError:
            index += 1
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    os.execvp(command[0], command + [f"+verilator+coverage+file+{path}"])


# coverage data

def read_points(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


class Point:
    def __init__(self, path, line, column, kind, comment):
        self.path = path
        self.line = line
        self.column = column
        self.kind = kind
        self.comment = comment
        self.count = 0
        self.excluded = None

    @property
    def unit(self):
        return self.path.split("/")[1]


def collect(merged, root, cover_file="dv/sva/kpd_cover.sv", rtl_paths=("rtl/",), rtl_skip=()):
    """Code points of the RTL by source location, summed over instances, and cover points by name."""
    points = {}
    covers = collections.Counter()
    for fields, count in read_points(merged):
        path = os.path.relpath(fields.get("f", ""), root)
        kind = fields.get("t")
        if kind == "user" and path == cover_file:
            covers[fields.get("o")] += count
            continue
        if kind not in KINDS or not path.startswith(tuple(rtl_paths)) or path.startswith(tuple(rtl_skip)):
            continue
        key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        if key not in points:
            points[key] = Point(path, key[1], key[2], kind, key[4])
        points[key].count += count
    return points, covers


# exclusions

def read_exclusions(path, failures):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{os.path.basename(path)}:{number}"
            match = re.match(r"(\S+)\s+(/.*?/|\S+)(?:\s+((?:line|branch)(?::\w+)?))?\s+(.*)$", text)
            if not match or len(match.group(4)) < 10:
                failures.append(f"exclusion {where}: needs a file, a range or pattern and a reason")
                continue
            file_name, scope, kind, reason = match.groups()
            if scope.startswith("/") and scope.endswith("/") and len(scope) > 2:
                rule = {"file": file_name, "pattern": re.compile(scope[1:-1])}
            elif re.fullmatch(r"\d+(-\d+)?", scope):
                first, _, last = scope.partition("-")
                rule = {"file": file_name, "lines": (int(first), int(last or first))}
            else:
                failures.append(f"exclusion {where}: '{scope}' is neither a line range nor a /pattern/")
                continue
            kind, _, comment = (kind or "").partition(":")
            rule.update(where=where, reason=reason, kind=kind, comment=comment, matched=0, hit=[])
            rules.append(rule)
    return rules


def apply_exclusions(points, rules, root):
    sources = {}
    for point in points.values():
        if point.path not in sources:
            with open(os.path.join(root, point.path), encoding="utf-8", errors="replace") as handle:
                sources[point.path] = handle.read().splitlines()
        text = sources[point.path][point.line - 1] if point.line <= len(sources[point.path]) else ""
        for rule in rules:
            if rule["file"] != point.path:
                continue
            if rule["kind"] and rule["kind"] != point.kind:
                continue
            if rule["comment"] and rule["comment"] != point.comment:
                continue
            if "lines" in rule:
                inside = rule["lines"][0] <= point.line <= rule["lines"][1]
            else:
                inside = bool(rule["pattern"].search(text))
            if inside:
                rule["matched"] += 1
                if point.count:
                    rule["hit"].append(point)
                else:
                    point.excluded = rule
                break
    return sources


# test plan

def plan_cover_points(path):
    """Cover point names of the test plan, from the 'Cover points' column of its tables."""
    names = []
    column = None
    cells = []
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()

    def finish(row):
        if column is not None and len(row) > column:
            names.extend(re.findall(r"``([a-z0-9_]+)``", row[column]))

    for line in lines + [""]:
        row_start = re.match(r"\s*\* - (.*)$", line)
        cell_start = re.match(r"\s+- (.*)$", line)
        if row_start:
            if cells:
                if column is None and "Cover points" in cells:
                    column = cells.index("Cover points")
                else:
                    finish(cells)
            cells = [row_start.group(1).strip()]
        elif cell_start and cells:
            cells.append(cell_start.group(1).strip())
        elif cells and line.startswith("       ") and line.strip():
            cells[-1] += " " + line.strip()
        elif line.startswith(".. list-table::") or (line and not line.startswith(" ")):
            if cells and column is not None:
                finish(cells)
            cells = []
            column = None
    return names


# report

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(points):
    table = {}
    for kind in KINDS:
        chosen = [p for p in points if p.kind == kind and p.excluded is None]
        hit = sum(1 for p in chosen if p.count)
        table[kind] = (hit, len(chosen))
    return table


def row(name, table):
    cells = []
    for kind in KINDS:
        hit, total = table[kind]
        cells.append(f"{percent(hit, total):6.1f} % {hit:5d}/{total:<5d}")
    return f"{name:36s} " + "   ".join(cells)


def report(args):
    results = []
    failures = []

    def verdict(name, ok, why=""):
        results.append((name, ok, why))

    # bench runs; a bench whose only failures are listed as known still counts
    known = known_tests(os.path.join(args.root, "doc", "known_issues.rst"))
    for unit in args.units.split():
        rc_path = os.path.join(args.logs, f"{unit}.rc")
        log_path = os.path.join(args.logs, f"{unit}.log")
        if not os.path.exists(rc_path):
            verdict(f"bench_{unit}", False, "no exit status recorded")
            continue
        status = open(rc_path).read().strip()
        log = open(log_path, errors="replace").read().splitlines() if os.path.exists(log_path) else []
        failed = [line for line in log if line.startswith("FAIL ")]
        listed = [line.split()[1].rstrip(":") for line in failed if line.split()[1].rstrip(":") in known]
        if status == "0":
            verdict(f"bench_{unit}", True)
        elif failed and len(listed) == len(failed):
            verdict(f"bench_{unit}", True, "known failures " + ", ".join(listed))
        else:
            why = failed[0] if failed else (log[-1] if log else "empty log")
            verdict(f"bench_{unit}", False, f"exit {status}, {why[:160]}")

    # merge
    data = sorted(glob.glob(os.path.join(args.dat, "*.dat")))
    data = [path for path in data if os.path.getsize(path) > 0]
    merged = os.path.join(args.out, "merged.dat")
    if not data:
        verdict("merge", False, f"no coverage data in {args.dat}")
        return finish(results, args)
    run = subprocess.run(["verilator_coverage", "--write", merged] + data, capture_output=True, text=True)
    if run.returncode != 0:
        verdict("merge", False, (run.stdout + run.stderr).strip()[-300:])
        return finish(results, args)
    verdict("merge", True, f"{len(data)} data files")

    points, covers = collect(merged, args.root, args.cover_file, args.rtl.split(), args.rtl_skip.split())
    rules = read_exclusions(args.exclusions, failures)
    sources = apply_exclusions(points, rules, args.root)
    for message in failures:
        verdict("exclusion_format", False, message)
    for rule in rules:
        if not rule["matched"]:
            verdict("exclusion_used", False, f"{rule['where']} matches no point of {rule['file']}")
        for point in rule["hit"]:
            verdict("exclusion_unreached", False,
                    f"{rule['where']} excludes {point.path}:{point.line} ({point.kind} {point.comment}), "
                    f"which was hit {point.count} times")

    # per file and unit
    every = list(points.values())
    by_file = collections.defaultdict(list)
    by_unit = collections.defaultdict(list)
    for point in every:
        by_file[point.path].append(point)
        by_unit[point.unit].append(point)
    header = f"{'':36s} {'line':>19s}   {'branch':>19s}"
    lines = ["Per unit", header]
    lines += [row(unit, figures(by_unit[unit])) for unit in sorted(by_unit)]
    lines += ["", "Per file", header]
    lines += [row(path, figures(by_file[path])) for path in sorted(by_file)]
    total = figures(every)
    lines += ["", row("total", total)]
    excluded = [p for p in every if p.excluded is not None]
    lines += [f"excluded points: {len(excluded)} "
              f"({sum(1 for p in excluded if p.kind == 'line')} line, "
              f"{sum(1 for p in excluded if p.kind == 'branch')} branch)"]

    # uncovered code
    missed = sorted((p for p in every if not p.count and p.excluded is None),
                    key=lambda p: (p.path, p.line, p.column, p.kind))
    uncovered = []
    for point in missed:
        text = sources[point.path][point.line - 1].strip() if point.line <= len(sources[point.path]) else ""
        uncovered.append(f"{point.path}:{point.line}: {point.kind} {point.comment}: {text}")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    # cover points
    planned = plan_cover_points(args.testplan)
    if not planned:
        verdict("testplan", False, f"no cover points found in {args.testplan}")
    lines += ["", "Cover points"]
    for name in planned:
        if name not in covers:
            verdict(f"cover_{name}", False, f"not defined in {args.cover_file} or not built")
        elif covers[name] == 0:
            verdict(f"cover_{name}", False, "never hit")
        else:
            verdict(f"cover_{name}", True)
        lines.append(f"{name:36s} {covers.get(name, 0)}")
    for name in sorted(set(covers) - set(planned)):
        verdict(f"cover_{name}", False, f"defined in {args.cover_file} but not in the test plan")

    for kind in KINDS:
        hit, count = total[kind]
        figure = percent(hit, count)
        verdict(f"{kind}_coverage", count > 0 and figure >= TARGET,
                f"{figure:.1f} % ({hit}/{count}), target {TARGET:.0f} %")

    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    print(text)
    print(f"{len(uncovered)} uncovered points listed in {os.path.join(args.out, 'uncovered.txt')}")
    return finish(results, args)


def finish(results, args):
    passed = failed = 0
    for name, ok, why in results:
        if ok:
            passed += 1
            print(f"PASS {name}" + (f" ({why})" if why else ""))
        else:
            failed += 1
            print(f"FAIL {name}: {why}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="action", required=True)
    wrapper = commands.add_parser("wrap", help="run a coverage binary with its own data file")
    wrapper.add_argument("--out", required=True)
    wrapper.add_argument("--name", required=True)
    wrapper.add_argument("command", nargs=argparse.REMAINDER)
    checker = commands.add_parser("report", help="merge the data and check it")
    checker.add_argument("--dat", required=True)
    checker.add_argument("--logs", required=True)
    checker.add_argument("--units", required=True)
    checker.add_argument("--exclusions", required=True)
    checker.add_argument("--testplan", required=True)
    checker.add_argument("--root", required=True)
    checker.add_argument("--out", required=True)
    checker.add_argument("--cover-file", default="dv/sva/kpd_cover.sv",
                         help="file of the cover points, relative to the root")
    checker.add_argument("--rtl", default="rtl/", help="RTL folders or files measured, space separated")
    checker.add_argument("--rtl-skip", default="", help="RTL folders or files left out, space separated")
    args = parser.parse_args()
    if args.action == "wrap":
        return wrap(args)
    for path in (args.exclusions, args.testplan):
        if not os.path.exists(path):
            print(f"FAIL inputs: {path} is missing")
            print("0 passed, 1 failed")
            return 1
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
