#!/usr/bin/env python3
"""Run kpd_ceq stimulus files through a simulation command and check each trace."""

import argparse
import os
import shlex
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))


def run_case(stim, args):
    name = os.path.basename(stim)[:-len(".stim")]
    folder = os.path.dirname(stim)
    trace = os.path.join(args.out, name + ".trace")
    log = os.path.join(args.out, name + ".log")
    meta = os.path.join(folder, name + ".meta.json")
    lines = []
    if args.ideal:
        command = [sys.executable, os.path.join(HERE, "ideal_trace.py"), stim, trace]
    else:
        command = shlex.split(args.cmd) + ["+stim=" + stim, "+trace=" + trace]
        if os.path.exists(command[0]):
            command[0] = os.path.abspath(command[0])
        if args.coverage_dir:
            command.append("+verilator+coverage+file+%s"
                           % os.path.join(args.coverage_dir, name + ".dat"))
    if os.path.exists(trace):
        os.remove(trace)
    try:
        with open(log, "w") as f:
            result = subprocess.run(command, stdout=f, stderr=subprocess.STDOUT,
                                    timeout=args.timeout, cwd=args.out)
        sim_ok = result.returncode == 0
        if not sim_ok:
            lines.append("  %s: the simulation exited with %d, see %s"
                         % (name, result.returncode, log))
    except subprocess.TimeoutExpired:
        lines.append("  %s: no result within %d s of wall-clock time" % (name, args.timeout))
        return False, lines + ["FAIL %s" % name]
    if not os.path.exists(trace):
        return False, lines + ["  %s: no trace written, see %s" % (name, log), "FAIL %s" % name]
    check = [sys.executable, os.path.join(HERE, "check_ceq_trace.py"), trace, "--meta", meta,
             "--name", name]
    if args.ideal:
        check.append("--no-timing")
    result = subprocess.run(check, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    out = result.stdout.rstrip().splitlines()
    ok = result.returncode == 0 and sim_ok
    if ok:
        return True, out
    out = [line for line in out if not line.startswith("PASS ")]
    if not any(line.startswith("FAIL ") for line in out):
        out.append("FAIL %s" % name)
    return False, lines + out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stims", nargs="+")
    parser.add_argument("--cmd", default="", help="simulation command, +stim= and +trace= added")
    parser.add_argument("--ideal", action="store_true", help="trace the model itself (no RTL)")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage-dir", default=None)
    parser.add_argument("--label", default="cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.coverage_dir:
        args.coverage_dir = os.path.abspath(args.coverage_dir)
        os.makedirs(args.coverage_dir, exist_ok=True)
    stims = [os.path.abspath(s) for s in args.stims]
    args.out = os.path.abspath(args.out)
    passed = failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ok, lines in pool.map(lambda s: run_case(s, args), stims):
            print("\n".join(lines), flush=True)
            if ok:
                passed += 1
            else:
                failed += 1
    print("%s: %d passed, %d failed" % (args.label, passed, failed))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
