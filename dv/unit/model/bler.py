#!/usr/bin/env python3
"""BLER of the bit-true Fast-SSCL chain against a floating-point CRC-aided list-8 SC decoder."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np
import py3gpp
from py3gpp import helper

import float_scl
import test_model as chain

# K, E and the Es/N0 grid in dB around each 1 % point
CONFIGS = {
    36: (216, [-4.5, -4.0, -3.75, -3.5, -3.25, -3.0]),
    76: (432, [-4.5, -4.25, -4.0, -3.75, -3.5, -3.25]),
    164: (864, [-4.0, -3.75, -3.5, -3.25, -3.0, -2.75]),
}
N_ID = 1  # PDCCH scrambling ID

worker_model = None


def start_worker(cli):
    global worker_model
    worker_model = chain.Model(cli)


def encode(payload, rnti, k, e, scrambling):
    """Scrambled rate-matched bits of one DCI."""
    c = chain.attach_crc(payload, rnti)
    code_length = 1 << chain.code_log_length(k, e)
    if e >= code_length and code_length == 512:
        # py3gpp's encoder always builds N = 2^nmax without the rate-matching frozen set
        bits = py3gpp.nrRateMatchPolar(py3gpp.nrPolarEncode(c, e, nmax=9, iil=True), k, e)
    else:
        bits = chain.rate_match(chain.polar_encode(c, e), k, e)
    return c, (np.asarray(bits) + scrambling) % 2


def float_rate_recover(llrs, k):
    e = len(llrs)
    code_length = 1 << chain.code_log_length(k, e)
    y = np.zeros(code_length)
    if e >= code_length:
        for start in range(0, e, code_length):
            part = llrs[start:start + code_length]
            y[:len(part)] += part
    elif 16 * k <= 7 * e:
        y[code_length - e:] = llrs
    else:
        y[:e] = llrs
        y[e:] = 1e3
    out = np.zeros(code_length)
    out[[chain.subblock_index(n, code_length) for n in range(code_length)]] = y
    return out


def crc_passes(c, rnti):
    a = c[:-24]
    expected = chain.attach_crc(a, rnti)
    return np.array_equal(expected, c)


def reference_decode(llrs, k, rnti, frozen, information, deinterleave):
    """First CRC-passing path of the float list decoder, best metric first."""
    for _, u in float_scl.list_decode(float_rate_recover(llrs, k), frozen):
        c = np.empty(k, int)
        c[deinterleave] = u[information]
        if crc_passes(c, rnti):
            return c
    return None


def run_chunk(job):
    k, es_n0, seed, frames = job
    e = CONFIGS[k][0]
    rng = np.random.default_rng(seed)
    code_length = 1 << chain.code_log_length(k, e)
    information = chain.information_set(k, e, code_length)
    frozen = np.ones(code_length, int)
    frozen[information] = 0
    deinterleave = helper.polar_precode_interleave(k)
    n0 = 10 ** (-es_n0 / 10)
    a = k - 24
    errors = {"float": 0, "fsscl": 0, "scl": 0}

    # one RNTI a chunk, because the scrambling sequence is slow to generate
    rnti = int(rng.integers(1, 0xFFF0))
    scrambling = py3gpp.nrPRBS((rnti << 16) + N_ID, e)
    for _ in range(frames):
        payload = rng.integers(0, 2, a)
        c, bits = encode(payload, rnti, k, e, scrambling)

        # QPSK, AWGN, exact demapping and descrambling
        symbols = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)
        noise = rng.normal(0, np.sqrt(n0 / 2), (2, len(symbols)))
        received = symbols + noise[0] + 1j * noise[1]
        soft = np.empty(e)
        soft[0::2] = received.real
        soft[1::2] = received.imag
        llrs = 2 * np.sqrt(2) * soft / n0 * (1 - 2 * scrambling)

        decided = reference_decode(llrs, k, rnti, frozen, information, deinterleave)
        errors["float"] += decided is None or not np.array_equal(decided, c)

        # the model's 6-bit LLRs: a noiseless symbol gives +-8 whatever the noise
        quantized = np.clip(np.round(8 * np.sqrt(2) * soft * (1 - 2 * scrambling)), -31, 31).astype(int)
        expected = "".join(str(b) for b in payload)
        for name, command in (("fsscl", "fdci"), ("scl", "dci")):
            answer = worker_model.ask(command + chain.dci_command(k, a, rnti, e, quantized)[3:])
            if answer[0] not in ("hit", "miss"):
                raise RuntimeError(f"unparsed model answer {' '.join(answer)[:60]}")
            errors[name] += not (answer[0] == "hit" and answer[3] == expected)
    return k, es_n0, frames, errors


def crossing(points, target):
    """Es/N0 where the BLER falls through the target, interpolated in log BLER, or None."""
    for (x0, b0), (x1, b1) in zip(points, points[1:]):
        if b0 >= target > b1:
            if b1 == 0:
                return None
            y0, y1 = np.log10(b0), np.log10(b1)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cli")
    parser.add_argument("--frames", type=int, default=4000, help="frames per Es/N0 point")
    parser.add_argument("--k", type=int, nargs="*", default=sorted(CONFIGS))
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=float, default=0.25, help="largest allowed gap in dB")
    parser.add_argument("--target", type=float, default=0.01, help="BLER at which the curves are compared")
    parser.add_argument("--grid", type=float, nargs="*", help="Es/N0 points in dB instead of the built-in grid")
    args = parser.parse_args()
    grids = {k: args.grid if args.grid else CONFIGS[k][1] for k in args.k}

    print("Reference: floating-point CRC-aided list-8 SC decoder (float_scl.py), exact f and metric.")
    print("py3gpp's nrPolarDecode is a plain SC decoder that ignores the list size, so it cannot be the "
          "list-8 reference.")
    jobs = []
    for k in args.k:
        for point, es_n0 in enumerate(grids[k]):
            for index, start in enumerate(range(0, args.frames, args.chunk)):
                seed = [args.seed, k, point, index]
                jobs.append((k, es_n0, seed, min(args.chunk, args.frames - start)))

    began = time.time()
    totals = {}
    with multiprocessing.Pool(args.workers, initializer=start_worker, initargs=(args.cli,)) as pool:
        for k, es_n0, frames, errors in pool.imap_unordered(run_chunk, jobs):
            entry = totals.setdefault((k, es_n0), {"frames": 0, "float": 0, "fsscl": 0, "scl": 0})
            entry["frames"] += frames
            for name, count in errors.items():
                entry[name] += count

    failed = 0
    passed = 0
    for k in args.k:
        e = CONFIGS[k][0]
        print(f"K {k}, E {e}, N {1 << chain.code_log_length(k, e)} ({chain.mode(k, e)})")
        print("  Es/N0 dB   frames   float list-8   Fast-SSCL model   plain SCL model")
        curves = {"float": [], "fsscl": [], "scl": []}
        for es_n0 in grids[k]:
            entry = totals[(k, es_n0)]
            row = f"  {es_n0:8.2f} {entry['frames']:8d}"
            for name in curves:
                bler = entry[name] / entry["frames"]
                curves[name].append((es_n0, bler))
                row += f"   {entry[name]:5d} {bler:8.4f}"
            print(row)
        points = {name: crossing(curve, args.target) for name, curve in curves.items()}
        for name, value in points.items():
            print(f"  BLER {args.target:g} point {name}: "
                  + ("not bracketed by the grid" if value is None else f"{value:.3f} dB"))
        name = f"bler_gap_K{k}"
        if points["float"] is None or points["fsscl"] is None:
            failed += 1
            print(f"FAIL {name}: BLER {args.target:g} point not bracketed")
            continue
        gap = points["fsscl"] - points["float"]
        print(f"  gap Fast-SSCL model to float list-8: {gap:.3f} dB"
              + (f", plain SCL model {points['scl'] - points['float']:.3f} dB" if points["scl"] is not None else ""))
        if gap <= args.limit:
            passed += 1
            print(f"PASS {name}")
        else:
            failed += 1
            print(f"FAIL {name}: gap {gap:.3f} dB over {args.limit} dB")
    print(f"run time {time.time() - began:.0f} s with {args.workers} workers")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    sys.exit(main())
