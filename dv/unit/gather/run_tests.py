#!/usr/bin/env python3
"""Run the gather testbench over every vector set and summarise."""

import argparse
import subprocess
import sys

# test name, vector set, plusargs
RUNS = [
    ("noninterleaved_every_al", "noninterleaved_every_al", []),
    ("interleaved_bundle_2", "interleaved_bundle_2", []),
    ("interleaved_bundle_3", "interleaved_bundle_3", []),
    ("interleaved_bundle_6", "interleaved_bundle_6", []),
    ("offset_and_scattered_bitmap", "offset_and_scattered_bitmap", []),
    ("rows_not_written", "rows_not_written", []),
    ("scrambling_with_and_without_rnti", "scrambling_with_and_without_rnti", []),
    ("no_buffer_and_release", "no_buffer_and_release", []),
    ("random_mix", "random_mix", []),
    ("random_mix_heavy_backpressure", "random_mix", ["+ready=25", "+jobrate=50", "+seed=7"]),
    ("random_mix_full_rate", "random_mix", ["+ready=100", "+jobrate=100"]),
    ("throughput_al16", "throughput_al16", ["+ready=100", "+jobrate=100", "+cycles_per_job=110"]),
    ("throughput_al1", "throughput_al1", ["+ready=100", "+jobrate=100", "+cycles_per_job=9"]),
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
