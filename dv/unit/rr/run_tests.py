#!/usr/bin/env python3
"""Run the rate-recovery testbench over every vector set and summarise."""

import argparse
import subprocess
import sys

# test name, vector set, plusargs
RUNS = [
    ("k36_al1", "k36_al1", []),
    ("puncture_threshold_7_16", "puncture_threshold_7_16", []),
    ("repetition_and_k164_al16", "repetition_and_k164_al16", []),
    ("every_k_every_al", "every_k_every_al", []),
    ("every_k_every_al_heavy_backpressure", "every_k_every_al",
     ["+ready=25", "+valid=50", "+seed=5"]),
    ("every_k_every_al_full_rate", "every_k_every_al", ["+ready=100", "+valid=100"]),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--vectors", required=True)
    args = parser.parse_args()
    passed = failed = 0
    for name, vectors, plusargs in RUNS:
        cmd = [args.sim, f"+dir={args.vectors}/{vectors}", f"+name={name}"] + plusargs
        try:
            run = subprocess.run(cmd, capture_output=True, text=True, timeout=600)
            lines = run.stdout.splitlines()
            verdict = [line for line in lines if line.startswith(("PASS ", "FAIL "))]
            if run.returncode == 0 and verdict == [f"PASS {name}"]:
                print(f"PASS {name}")
                passed += 1
                continue
            detail = [line.strip() for line in lines + run.stderr.splitlines() if line.strip()]
            reason = "; ".join(detail[-3:]) or f"exit code {run.returncode}"
        except subprocess.TimeoutExpired:
            reason = "timed out"
        print(f"FAIL {name}: {reason}")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
