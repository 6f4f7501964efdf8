#!/usr/bin/env python3
"""Run regression seeds through the top-level harness, one PASS or FAIL line each, or sum their results."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

import gen_regress


def run_seed(seed, args):
    work = os.path.join(args.out, "work")
    os.makedirs(work, exist_ok=True)
    os.makedirs(os.path.join(args.out, "results"), exist_ok=True)
    name = f"regress_{seed}"
    scenario = os.path.join(work, name + ".json")
    case = os.path.join(work, name + ".case")
    log = os.path.join(work, name + ".log")
    start = time.monotonic()
    generated = subprocess.run([sys.executable, gen_regress.__file__, "-o", work, str(seed)],
                               capture_output=True, text=True)
    text = generated.stdout + generated.stderr
    cycles = 0
    stretch = ""
    if generated.returncode != 0 or not os.path.exists(case):
        why = (text.strip().splitlines() or ["generator gave no case"])[-1]
    else:
        command = [args.bin, "--seed", str(seed), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        if args.coverage:
            os.makedirs(args.coverage, exist_ok=True)
            command += ["--coverage", os.path.join(args.coverage, name + ".dat")]
        try:
            ran = subprocess.run(command + [case], capture_output=True, text=True, timeout=args.timeout)
            text = ran.stdout + ran.stderr
            status = ran.returncode
        except subprocess.TimeoutExpired as expired:
            text = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
                else (expired.stdout or "")
            text += f"\nFAIL top_{name}: no result within {args.timeout} s of wall-clock time"
            status = 1
        found = re.search(r"^\s+\S+: (\d+) cycles, ", text, re.M)
        cycles = int(found.group(1)) if found else 0
        found = re.search(r"longest tready-low stretch (\d+) cycles, bound (\d+) from", text)
        stretch = f", tready low {found.group(1)} of {found.group(2)} cycles" if found else ""
        found = re.search(r"(\d+) of (\d+) transmitted DCIs found", text)
        if found:
            stretch += f", {found.group(1)} of {found.group(2)} DCIs found"
        verdict = re.search(rf"^(PASS|FAIL) top_{name}(: .*)?$", text, re.M)
        if status == 0 and verdict and verdict.group(1) == "PASS":
            why = None
        else:
            why = verdict.group(2)[2:] if verdict and verdict.group(2) else f"harness exit {status}, no verdict"
    seconds = time.monotonic() - start
    with open(log, "w") as handle:
        handle.write(text)
    if why is None:
        line = f"PASS {name} ({seconds:.1f} s, {cycles} cycles{stretch})"
        for path in (scenario, case, log):
            if os.path.exists(path) and not args.keep:
                os.remove(path)
    else:
        line = f"FAIL {name}: {why[:300]}"
        kept = os.path.join(args.out, "failed")
        os.makedirs(kept, exist_ok=True)
        for path in (scenario, log):
            if os.path.exists(path):
                shutil.copy(path, kept)
        line += f" (scenario kept in {os.path.join(kept, name + '.json')})"
    with open(os.path.join(args.out, "results", name + ".txt"), "w") as handle:
        handle.write(f"{line}\n{seconds:.2f} {cycles}\n")
    print(line, flush=True)
    return why is None


def summary(args):
    passed = failed = 0
    missing = []
    seconds = []
    for seed in args.seeds:
        path = os.path.join(args.out, "results", f"regress_{seed}.txt")
        if not os.path.exists(path):
            missing.append(seed)
            continue
        lines = open(path).read().splitlines()
        if lines and lines[0].startswith("PASS"):
            passed += 1
        else:
            failed += 1
            print(lines[0] if lines else f"FAIL regress_{seed}: empty result file")
        if len(lines) > 1:
            seconds.append(float(lines[1].split()[0]))
    for seed in missing:
        print(f"FAIL regress_{seed}: no result recorded")
    failed += len(missing)
    if seconds:
        print(f"run time per seed: mean {sum(seconds) / len(seconds):.1f} s, longest {max(seconds):.1f} s, "
              f"total {sum(seconds):.0f} s")
    print(f"regression seeds: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("--out", required=True)
    parser.add_argument("--bin")
    parser.add_argument("--coverage")
    parser.add_argument("--timeout", type=float, default=1800)
    parser.add_argument("--keep", action="store_true")
    parser.add_argument("--summary", action="store_true")
    args = parser.parse_args()
    if args.summary:
        return summary(args)
    if not args.bin or not os.access(args.bin, os.X_OK):
        print(f"FAIL regress: harness binary {args.bin} missing")
        return 1
    failed = 0
    for seed in args.seeds:
        failed += not run_seed(seed, args)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
