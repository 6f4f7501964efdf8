#!/usr/bin/env python3
"""Noiseless polar codewords from py3gpp for the list-decoder testbench."""
import argparse

import numpy as np
import py3gpp
from py3gpp.helper import generate_5g_ranking

CASES = [(32, 20), (32, 32), (64, 36), (64, 60), (128, 36), (128, 100), (256, 36), (256, 140),
         (256, 164), (512, 36), (512, 100), (512, 164)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=2)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = []
    for n_len, k in CASES:
        for _ in range(args.repeat):
            n_log = int(np.log2(n_len))
            payload = rng.integers(0, 2, k)
            codeword = py3gpp.nrPolarEncode(payload, n_len, nmax=n_log, iil=False)
            _, info = generate_5g_ranking(k, n_len)
            frozen = np.ones(n_len, int)
            frozen[info] = 0
            llrs = np.where(codeword == 1, -100, 100)
            lines.append(f"{n_len} {k} " + "".join(map(str, frozen)) + " "
                         + "".join(map(str, payload)) + " " + " ".join(map(str, llrs)))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
