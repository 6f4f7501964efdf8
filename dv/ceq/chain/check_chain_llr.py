#!/usr/bin/env python3
"""The LLR beats that kpd_ceq sent to the engine in a chain run, against the kpd_ceq model fed the same stimulus."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
import ceq_model  # noqa: E402

# The model's Gold cache grows to the exact length asked for, which for RB indices
# above 1,023 means a regrowth at every PRB. One sequence over the whole RB range
# gives the same bits.
_model_bits = ceq_model.GoldCache.bits
ceq_model.GoldCache.bits = lambda self, cinit, length: _model_bits(self, cinit, max(length, 6 * (4096 + 275)))


def model_beats(stim_path):
    """Feed the model the kpd_ceq writes and RE beats in file order.

    The setup's COMMIT lands before the first run and every run waits for its
    cell's noise update, so the LLRs do not depend on the cycles given here."""
    model = ceq_model.CeqModel()
    cycle = 10
    with open(stim_path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "capb" and fields[1] == "w":
                model.apb_write(cycle, int(fields[2], 16), int(fields[3], 16))
                cycle += 3
            elif fields[0] == "re":
                model.beat(cycle, int(fields[1], 16), int(fields[2]), int(fields[3], 16))
                cycle += 1
            elif fields[0] == "cidle":
                cycle += 200
    return model.out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stim")
    parser.add_argument("dump")
    args = parser.parse_args()
    name = os.path.splitext(os.path.basename(args.stim))[0]
    expected = model_beats(args.stim)
    seen = []
    with open(args.dump) as handle:
        for line in handle:
            tuser, tlast, tdata = line.split()
            seen.append((int(tuser, 16), int(tlast), int(tdata, 16)))
    errors = []
    for index, (beat, got) in enumerate(zip(expected, seen)):
        if (beat.tuser, beat.tlast, beat.tdata) != got:
            errors.append(f"beat {index}: tuser {got[0]:08x} tlast {got[1]} data {got[2]:024x}, model "
                          f"{beat.describe()} data {beat.tdata:024x}")
    if len(expected) != len(seen):
        errors.append(f"{len(seen)} LLR beats, the model sends {len(expected)}")
    for text in errors[:10]:
        print(f"ERROR check_chain_llr {name}: {text}")
    if errors:
        print(f"FAIL check_chain_llr {name}: {len(errors)} differences in {len(seen)} LLR beats")
        return 1
    print(f"PASS check_chain_llr {name}: {len(seen)} LLR beats equal to the model's")
    return 0


if __name__ == "__main__":
    sys.exit(main())
