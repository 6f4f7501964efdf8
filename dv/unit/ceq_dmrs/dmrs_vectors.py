#!/usr/bin/env python3
"""Write DMRS request vectors with their expected bits from py3gpp's nrPRBS."""

import argparse
import itertools
import multiprocessing
import os
import random

import py3gpp

RB_MAX = 4369
SLOT_MAX = 127
SYMBOL_MAX = 13
NID_MAX = 65535


def c_init_of(slot, symbol, nid):
    # TS 38.211, section 7.4.1.3
    return (2**17 * (14 * slot + symbol + 1) * (2 * nid + 1) + 2 * nid) % 2**31


def expected_bits(job):
    slot, symbol, nid, rbs = job
    sequence = py3gpp.nrPRBS(c_init_of(slot, symbol, nid), 6 * max(rbs) + 6)
    rows = []
    for rb in rbs:
        word = 0
        for bit in range(6):
            word |= int(sequence[6 * rb + bit]) << bit
        rows.append((slot, symbol, nid, rb, word))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keys", type=int, default=64, help="random (slot, symbol, N_ID) keys")
    parser.add_argument("--per-key", type=int, default=16, help="random RB indices per key")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    jobs = []

    # edges of every field
    for slot, symbol, nid in itertools.product((0, SLOT_MAX), (0, SYMBOL_MAX), (0, 1, NID_MAX)):
        jobs.append((slot, symbol, nid, [0, 1, 2, 1000, RB_MAX - 1, RB_MAX]))
    for _ in range(args.keys):
        key = (rng.randint(0, SLOT_MAX), rng.randint(0, SYMBOL_MAX), rng.randint(0, NID_MAX))
        jobs.append(key + ([rng.randint(0, RB_MAX) for _ in range(args.per_key)],))

    with multiprocessing.Pool(2) as pool:
        rows = [row for part in pool.map(expected_bits, jobs) for row in part]

    # requests of different keys interleave, as runs of several cells would
    rng.shuffle(rows)
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w", encoding="ascii") as handle:
        for slot, symbol, nid, rb, word in rows:
            handle.write(f"{slot:02x} {symbol:01x} {nid:04x} {rb:04x} {word:02x}\n")
    print(f"{len(rows)} DMRS vectors written to {args.out}")


if __name__ == "__main__":
    main()
