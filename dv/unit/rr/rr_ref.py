#!/usr/bin/env python3
"""Rate-recovery reference and test-vector writer, from TS 38.212 sections 5.3.1 and 5.4.1."""

import argparse
import math
import os
import random

import numpy as np
from py3gpp import helper
from py3gpp.nrRateMatchPolar import subblock_interleaving


def code_length(k, e):
    ce = math.ceil(math.log2(e))
    if e <= (9 / 8) * 2 ** (ce - 1) and k / e < 9 / 16:
        n1 = ce - 1
    else:
        n1 = ce
    n2 = math.ceil(math.log2(8 * k))
    return max(min(n1, n2, 9), 5)


def recover(k, al, llrs):
    """Channel LLRs in codeword order and the frozen flags."""
    e = 108 * al
    n = code_length(k, e)
    big_n = 2 ** n
    jmap = subblock_interleaving(np.arange(big_n))
    if e >= big_n:
        y = [0] * big_n
        for i, v in enumerate(llrs):
            y[i % big_n] += v
        y = [max(-127, min(127, v)) for v in y]
        rm_set = set()
    elif 16 * k <= 7 * e:
        y = [0] * (big_n - e) + list(llrs)
        if e >= 3 * big_n / 4:
            t = math.ceil(3 * big_n / 4 - e / 2)
        else:
            t = math.ceil(9 * big_n / 16 - e / 4)
        rm_set = {int(jmap[i]) for i in range(big_n - e)} | set(range(t))
    else:
        y = list(llrs) + [127] * (big_n - e)
        rm_set = {int(jmap[i]) for i in range(e, big_n)}
    channel = [0] * big_n
    for i in range(big_n):
        channel[int(jmap[i])] = y[i]
    order, _ = helper.generate_5g_ranking(0, big_n, sort=False)
    info = []
    for pos in reversed([int(p) for p in order]):
        if len(info) == k:
            break
        if pos not in rm_set:
            info.append(pos)
    frozen = [1] * big_n
    for pos in info:
        frozen[pos] = 0
    return n, channel, frozen


class Vectors:
    def __init__(self):
        self.inputs = []
        self.outputs = []
        self.candidates = 0

    def add(self, rng, k, al_code, llr_pick=None):
        al = 1 << al_code
        e = 108 * al
        seq = self.candidates & 0xFF
        self.candidates += 1
        llrs = [llr_pick(rng) if llr_pick else rng.randint(-31, 31) for _ in range(e)]
        beats = (e + 15) // 16
        for i in range(beats):
            lanes = llrs[16 * i:16 * i + 16]
            # lanes past E carry junk that must be ignored
            lanes = lanes + [rng.randint(-32, 31) for _ in range(16 - len(lanes))]
            word = 0
            for j, v in enumerate(lanes):
                word |= (v & 63) << (6 * j)
            word |= seq << 96 | al_code << 104 | k << 107
            word |= int(i == beats - 1) << 115 | int(i == 0) << 116
            self.inputs.append(word)
        n, channel, frozen = recover(k, al, llrs)
        for i in range(2 ** n // 16):
            word = 0
            for j in range(16):
                word |= (channel[16 * i + j] & 255) << (8 * j)
                word |= frozen[16 * i + j] << (128 + j)
            word |= seq << 144 | k << 152 | n << 160
            word |= int(i == 2 ** n // 16 - 1) << 164 | int(i == 0) << 165
            self.outputs.append(word)

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "inputs.hex"), "w") as f:
            f.writelines(f"{w:030x}\n" for w in self.inputs)
        with open(os.path.join(folder, "outputs.hex"), "w") as f:
            f.writelines(f"{w:042x}\n" for w in self.outputs)
        with open(os.path.join(folder, "counts.txt"), "w") as f:
            f.write(f"{len(self.inputs)} {len(self.outputs)} {self.candidates}\n")


def build_tests(seed):
    tests = {}
    rng = random.Random(seed)

    v = Vectors()
    for _ in range(4):
        v.add(rng, 36, 0)
    tests["k36_al1"] = v

    v = Vectors()
    for k, al_code in ((47, 0), (48, 0), (94, 1), (95, 1), (46, 0), (93, 1)):
        v.add(rng, k, al_code)
    tests["puncture_threshold_7_16"] = v

    v = Vectors()
    for al_code in (3, 4):
        for k in (36, 100, 140, 164):
            v.add(rng, k, al_code)
    v.add(rng, 164, 4, llr_pick=lambda r: -32)
    v.add(rng, 164, 4, llr_pick=lambda r: 31)
    v.add(rng, 90, 3, llr_pick=lambda r: r.choice([-32, 31]))
    tests["repetition_and_k164_al16"] = v

    v = Vectors()
    for al_code in range(5):
        for k in range(36, min(164, 108 << al_code) + 1):
            v.add(rng, k, al_code)
    tests["every_k_every_al"] = v
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    tests = build_tests(args.seed)
    for name, vec in tests.items():
        vec.write(os.path.join(args.out, name))
    with open(os.path.join(args.out, "tests.txt"), "w") as f:
        f.write("\n".join(tests) + "\n")


if __name__ == "__main__":
    main()
