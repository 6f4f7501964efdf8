#!/usr/bin/env python3
"""Compare the testbench log of kpd_ceq_est with the model's expected outputs."""

import argparse
import os
import sys

EST_LATENCY_TARGET = 16


def read_lines(path):
    with open(path, encoding="ascii") as handle:
        return [line.split() for line in handle if line.strip()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder with stim, expected and out.log")
    args = parser.parse_args()

    stim = read_lines(os.path.join(args.dir, "stim.txt"))
    want_tokens = [" ".join(words) for words in read_lines(os.path.join(args.dir, "expected_tokens.txt"))]
    want_noise = [" ".join(words) for words in read_lines(os.path.join(args.dir, "expected_noise.txt"))]
    log = read_lines(os.path.join(args.dir, "out.log"))

    latency = None
    inputs, outputs, out_cycles, noise = [], [], [], []
    for words in log:
        if words[0] == "L":
            latency = int(words[1])
        elif words[0] == "I":
            inputs.append(int(words[1]))
        elif words[0] == "T":
            out_cycles.append(int(words[1]))
            outputs.append(" ".join(words[2:]))
        elif words[0] == "N":
            valid, cell, count, total, close = words[2:]
            if valid == "1":
                noise.append(f"S {cell} {count} {int(total, 16):09x}")
            if close == "1":
                noise.append(f"C {cell}")
        else:
            print(f"FAIL unparsed log line: {' '.join(words)}")
            return 1
    if latency is None:
        print("FAIL no latency line in the log")
        return 1

    failures = []
    if len(inputs) != len(stim):
        failures.append(f"{len(inputs)} of {len(stim)} tokens were driven")
    if len(outputs) != len(want_tokens):
        failures.append(f"{len(outputs)} tokens out, {len(want_tokens)} expected")
    for index, (got, want) in enumerate(zip(outputs, want_tokens)):
        if got != want:
            failures.append(f"token {index} (stim line {index + 1}):\n  got  {got}\n  want {want}")
    if len(noise) != len(want_noise):
        failures.append(f"{len(noise)} noise events, {len(want_noise)} expected")
    for index, (got, want) in enumerate(zip(noise, want_noise)):
        if got != want:
            failures.append(f"noise event {index}: got '{got}', want '{want}'")

    # from the ref bits of a unit's last PRB to the unit's last token
    worst = 0
    for index, cycle in enumerate(out_cycles[:len(inputs)]):
        words = stim[index]
        if words[10] == "1":
            ref_cycle = inputs[index] - 2 + latency
            worst = max(worst, cycle - 1 - ref_cycle)
    if worst > EST_LATENCY_TARGET:
        failures.append(f"estimator latency {worst} cycles, target {EST_LATENCY_TARGET}")

    checks = len(want_tokens) + len(want_noise)
    failed = len(failures)
    for text in failures[:20]:
        print("FAIL " + text)
    print(f"{args.dir}: {len(outputs)} tokens, {len(noise)} noise events, "
          f"unit latency from ref bits at most {worst} cycles")
    print(f"ceq_est: {checks - min(failed, checks)} passed, {failed} failed")
    name = "ceq_est_" + os.path.basename(os.path.normpath(args.dir))
    print(f"{'FAIL' if failed else 'PASS'} {name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
