#!/usr/bin/env python3
"""Generate, model and run kpd_ldpc scenarios through a simulation command, one PASS or FAIL each."""

import argparse
import os
import re
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
GENERATOR = os.path.join(HERE, "gen_ldpc_case.py")
PACK = os.path.join(ROOT, "dv", "ldpc", "tb", "pack_case.py")


def step(command, out_path, log, cwd=None, timeout=None):
    """Run one command, its stdout to out_path when given; returns an error text or None."""
    with open(log, "a") as handle:
        handle.write("$ %s\n" % " ".join(shlex.quote(c) for c in command))
        handle.flush()
        try:
            if out_path:
                with open(out_path, "w") as out:
                    result = subprocess.run(command, stdout=out, stderr=handle, cwd=cwd, timeout=timeout)
            else:
                result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                        timeout=timeout)
        except subprocess.TimeoutExpired:
            return "no result within %d s of wall-clock time" % timeout
    if result.returncode:
        return "%s exited with %d" % (os.path.basename(command[0]), result.returncode)
    return None


def last_lines(path, count=3):
    with open(path) as handle:
        lines = [line.rstrip() for line in handle if line.strip()]
    return lines[-count:]


def run_scenario(scenario, args):
    name = os.path.splitext(os.path.basename(scenario))[0]
    case_dir = os.path.join(args.out, "cases")
    stim = os.path.join(case_dir, name + ".stim")
    exp = os.path.join(case_dir, name + ".exp")
    packed = os.path.join(case_dir, name + ".case")
    log = os.path.join(args.out, name + ".log")
    perf = {}
    open(log, "w").close()

    # stimulus, expected outputs and the packed case
    problem = step([sys.executable, GENERATOR, scenario, "-o", stim, "--model", args.model], None, log)
    if problem:
        return False, ["FAIL %s: generator: %s, see %s" % (name, problem, log)], perf
    model = [args.model] + (["--row-order", args.row_order] if args.row_order else []) + [stim]
    problem = step(model, exp, log)
    if problem:
        return False, ["FAIL %s: model: %s, see %s" % (name, problem, log)], perf
    problem = step([sys.executable, PACK, stim, exp, packed], None, log)
    if problem:
        return False, ["FAIL %s: %s" % (name, " ".join(last_lines(log, 1)))], perf

    # simulation
    sim_log = os.path.join(args.out, name + ".sim.log")
    command = shlex.split(args.cmd) + ["+case=" + packed, "+name=" + name]
    if os.path.exists(command[0]):
        command[0] = os.path.abspath(command[0])
    open(sim_log, "w").close()
    problem = step(command, None, sim_log, cwd=args.out, timeout=args.timeout)
    verdict = None
    with open(sim_log) as handle:
        for line in handle:
            line = line.rstrip()
            match = re.match(r"perf (\S+) (-?\d+)$", line)
            if match:
                perf[match.group(1)] = int(match.group(2))
            if line == "PASS " + name or line.startswith("FAIL " + name):
                verdict = line
    with open(os.path.join(args.out, name + ".perf"), "w") as handle:
        for key, value in perf.items():
            handle.write("perf %s %d\n" % (key, value))
    if verdict == "PASS " + name and problem is None:
        return True, [verdict], perf
    if verdict and verdict.startswith("FAIL"):
        return False, [verdict], perf
    reason = problem or "no PASS or FAIL line"
    tail = " | ".join(last_lines(sim_log, 2))
    return False, ["FAIL %s: simulation: %s (%s), see %s" % (name, reason, tail, sim_log)], perf


def check_limits(results, limits):
    """Each limit [SCENARIO:]NAME<=VALUE holds for the figure of that scenario, or of every one."""
    lines = []
    ok = True
    for limit in limits:
        key, value = limit.split("<=")
        scenario, _, key = key.rpartition(":")
        value = int(value)
        for name, passed, perf in results:
            if scenario and name != scenario:
                continue
            figure = perf.get(key)
            if figure is None:
                lines.append("FAIL %s: figure %s not reported" % (name, key))
                ok = False
                continue
            verdict = "PASS" if figure <= value and passed else "FAIL"
            ok = ok and verdict == "PASS"
            lines.append("%s %s: %s %d cycles, limit %d%s" % (verdict, name, key, figure, value,
                                                              "" if passed else ", run failed"))
    return ok, lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenarios", nargs="+", help="scenario JSON files")
    parser.add_argument("--cmd", required=True, help="simulation command, +case= and +name= added")
    parser.add_argument("--model", required=True, help="the reference model binary")
    parser.add_argument("--row-order", default="", help="the decoder's row order for the model")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--label", default="cases")
    parser.add_argument("--limit", action="append", default=[], help="[SCENARIO:]NAME<=CYCLES on a perf figure")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    args.model = os.path.abspath(args.model)
    os.makedirs(os.path.join(args.out, "cases"), exist_ok=True)
    scenarios = [os.path.abspath(s) for s in args.scenarios]

    passed = failed = 0
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for scenario, (ok, lines, perf) in zip(scenarios, pool.map(lambda s: run_scenario(s, args),
                                                                     scenarios)):
            print("\n".join(lines), flush=True)
            results.append((os.path.splitext(os.path.basename(scenario))[0], ok, perf))
            passed += ok
            failed += not ok
    print("%s: %d passed, %d failed" % (args.label, passed, failed))
    ok = failed == 0 and passed > 0
    if args.limit:
        limits_ok, lines = check_limits(results, args.limit)
        print("\n".join(lines))
        ok = ok and limits_ok
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
