#!/usr/bin/env python3
"""Checks of the reference model's Gold sequence, rate recovery, decoder and CRC check against py3gpp."""

import argparse
import filecmp
import os
import subprocess
import sys
import tempfile

import numpy as np
import py3gpp
from py3gpp import helper
from py3gpp.nrPolarDecode import Polar_SC_decoder
from py3gpp.nrRateMatchPolar import subblock_interleaving

import test_fsscl

SUBBLOCK = [int(x) for x in subblock_interleaving(np.arange(32))]
RELIABILITY = [int(x) for x in helper.frozen_pos_table]


class Model:
    def __init__(self, path):
        self.process = subprocess.Popen([path], stdin=subprocess.PIPE, stdout=subprocess.PIPE,
                                        text=True, bufsize=1)

    def ask(self, line):
        self.process.stdin.write(line + "\n")
        self.process.stdin.flush()
        answer = self.process.stdout.readline()
        if not answer:
            raise RuntimeError(f"model gave no answer to '{line[:40]}'")
        return answer.split()

    def close(self):
        self.process.stdin.close()
        self.process.wait(timeout=10)


# encoder and rate matching written from TS 38.212 sections 5.3.1, 5.4.1 and 7.3

def code_log_length(k, e):
    ceil_log = int(np.ceil(np.log2(e)))
    n1 = ceil_log
    if e <= (9 / 8) * 2 ** (ceil_log - 1) and k / e < 9 / 16:
        n1 = ceil_log - 1
    n2 = int(np.ceil(np.log2(8 * k)))
    return max(min(n1, n2, 9), 5)


def subblock_index(n, code_length):
    part = code_length // 32
    return SUBBLOCK[n // part] * part + n % part


def information_set(k, e, code_length):
    excluded = set()
    if e < code_length:
        if 16 * k <= 7 * e:
            excluded |= {subblock_index(n, code_length) for n in range(code_length - e)}
            if e >= 3 * code_length / 4:
                t = int(np.ceil(3 * code_length / 4 - e / 2))
            else:
                t = int(np.ceil(9 * code_length / 16 - e / 4))
            excluded |= set(range(t))
        else:
            excluded |= {subblock_index(n, code_length) for n in range(e, code_length)}
    chosen = []
    for position in reversed(RELIABILITY):
        if position < code_length and position not in excluded:
            chosen.append(position)
            if len(chosen) == k:
                break
    return sorted(chosen)


def attach_crc(payload, rnti):
    padded = np.concatenate([payload, np.zeros(max(0, 12 - len(payload)), int)]).astype(int)
    coded = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, int), padded]), "24C")[:, 0]
    parity = coded[-24:].copy()
    for i in range(16):
        parity[8 + i] ^= (rnti >> (15 - i)) & 1
    return np.concatenate([padded, parity])


def polar_encode(c, e):
    k = len(c)
    code_length = 1 << code_log_length(k, e)
    u = np.zeros(code_length, int)
    u[information_set(k, e, code_length)] = c[helper.polar_precode_interleave(k)]
    d = u.copy()
    step = 1
    while step < code_length:
        for start in range(0, code_length, 2 * step):
            d[start:start + step] ^= d[start + step:start + 2 * step]
        step *= 2
    return d


def rate_match(d, k, e):
    code_length = len(d)
    y = np.array([d[subblock_index(n, code_length)] for n in range(code_length)])
    if e >= code_length:
        return np.array([y[i % code_length] for i in range(e)])
    if 16 * k <= 7 * e:
        return y[code_length - e:]
    return y[:e]


def rate_recover(llrs, k):
    e = len(llrs)
    code_length = 1 << code_log_length(k, e)
    y = np.zeros(code_length, int)
    if e >= code_length:
        for i, value in enumerate(llrs):
            y[i % code_length] += value
        y = np.clip(y, -127, 127)
    elif 16 * k <= 7 * e:
        y[code_length - e:] = llrs
    else:
        y[:e] = llrs
        y[e:] = 127
    out = np.zeros(code_length, int)
    for n in range(code_length):
        out[subblock_index(n, code_length)] = y[n]
    return out


def mode(k, e):
    code_length = 1 << code_log_length(k, e)
    if e >= code_length:
        return "repetition"
    return "puncturing" if 16 * k <= 7 * e else "shortening"


# list decoder written from the specification's "Decoder" section, leaf by leaf
# from the decided prefix, to cross-check the model's tree walk

def saturate(value):
    return max(-127, min(127, value))


def transform(bits):
    x = list(bits)
    step = 1
    while step < len(x):
        for start in range(0, len(x), 2 * step):
            for j in range(start, start + step):
                x[j] ^= x[j + step]
        step *= 2
    return x


def leaf_llr(alpha, prefix, i):
    if len(alpha) == 1:
        return alpha[0]
    half = len(alpha) // 2
    a, b = alpha[:half], alpha[half:]
    if i < half:
        child = [(-1 if (x < 0) != (y < 0) else 1) * min(abs(x), abs(y)) for x, y in zip(a, b)]
        return leaf_llr(child, prefix[:half], i)
    sums = transform(prefix[:half])
    child = [saturate(y - x if u else y + x) for x, y, u in zip(a, b, sums)]
    return leaf_llr(child, prefix[half:], i - half)


def reference_list_decode(llrs, frozen):
    paths = [([], 0)]  # (u prefix, metric)
    for i, is_frozen in enumerate(frozen):
        leaves = [leaf_llr(llrs, u, i) for u, _ in paths]
        if is_frozen:
            paths = [(u + [0], min(4095, metric + (abs(a) if a < 0 else 0)))
                     for (u, metric), a in zip(paths, leaves)]
            continue
        candidates = []
        for index, ((u, metric), a) in enumerate(zip(paths, leaves)):
            hard = 1 if a < 0 else 0
            candidates.append((metric, 2 * index, u + [hard]))
            candidates.append((min(4095, metric + abs(a)), 2 * index + 1, u + [hard ^ 1]))
        candidates.sort(key=lambda c: (c[0], c[1]))
        paths = [(u, metric) for metric, _, u in candidates[:min(2 * len(paths), 8)]]
    order = sorted(range(len(paths)), key=lambda l: (paths[l][1], l))
    info = [i for i, is_frozen in enumerate(frozen) if not is_frozen]
    return [(paths[l][1], "".join(str(paths[l][0][i]) for i in info)) for l in order]


# tests

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def report(self, name, ok, why=""):
        if ok:
            self.passed += 1
            print(f"PASS {name}")
        else:
            self.failed += 1
            print(f"FAIL {name}: {why}")


def test_gold(model, tally, rng):
    bad = []
    for _ in range(40):
        c_init = int(rng.integers(0, 1 << 31))
        length = int(rng.integers(1, 2000))
        answer = model.ask(f"gold {c_init} {length}")
        expected = "".join(str(int(b)) for b in py3gpp.nrPRBS(c_init, length))
        if answer[1] != expected:
            bad.append(c_init)
    tally.report("gold_vs_nrPRBS", not bad, f"c_init {bad[:3]} differ")


def test_encoder_vs_py3gpp(tally, rng):
    bad = []
    for k, al in [(36, 8), (100, 8), (164, 16), (60, 16)]:
        e = 108 * al
        for _ in range(5):
            c = rng.integers(0, 2, k)
            ours = rate_match(polar_encode(c, e), k, e)
            theirs = py3gpp.nrRateMatchPolar(py3gpp.nrPolarEncode(c, e, nmax=9, iil=True), k, e)
            if not np.array_equal(ours, theirs):
                bad.append((k, al))
    tally.report("python_encoder_vs_py3gpp_repetition", not bad, f"cases {bad[:3]} differ")


def test_rate_recovery(model, tally, rng):
    bad = []
    for k, al in [(36, 1), (47, 1), (48, 1), (100, 1), (94, 2), (95, 2), (164, 2), (164, 4), (36, 8),
                  (164, 16)]:
        e = 108 * al
        llrs = rng.integers(-31, 32, e)
        answer = model.ask(f"recover {k} {e} " + " ".join(str(v) for v in llrs))
        code_length = 1 << code_log_length(k, e)
        frozen = np.ones(code_length, int)
        frozen[information_set(k, e, code_length)] = 0
        ok = (int(answer[1]) == code_length and answer[2] == "".join(str(b) for b in frozen)
              and [int(v) for v in answer[3:]] == list(rate_recover(llrs, k)))
        if not ok:
            bad.append((k, al))
    tally.report("rate_recovery_and_frozen_set", not bad, f"cases {bad[:3]} differ")


def dci_command(k, a, rnti, e, llrs, rnti_type=0):
    return f"dci {k} {a} {rnti} {rnti_type} {e} " + " ".join(str(int(v)) for v in llrs)


def test_noiseless(model, tally, rng):
    cases = [(5, 1), (12, 1), (23, 1), (24, 1), (40, 1), (70, 2), (71, 2), (140, 2), (140, 4), (36, 4),
             (12, 8), (76, 8), (140, 16), (39, 16)]
    seen = set()
    for a, al in cases:
        k = max(a, 12) + 24
        e = 108 * al
        seen.add(mode(k, e))
        bad = []
        for _ in range(4):
            payload = rng.integers(0, 2, a)
            rnti = int(rng.integers(1, 0xFFF0))
            bits = rate_match(polar_encode(attach_crc(payload, rnti), e), k, e)
            llrs = 20 * (1 - 2 * bits)
            answer = model.ask(dci_command(k, a, rnti, e, llrs))
            if answer[0] != "hit" or answer[3] != "".join(str(b) for b in payload) or answer[1] != "0":
                bad.append(" ".join(answer[:4])[:60])
            wrong = model.ask(dci_command(k, a, rnti ^ 0x0100, e, llrs))
            if wrong[0] != "miss":
                bad.append("wrong RNTI hit")
        tally.report(f"noiseless_A{a}_AL{1 << (al.bit_length() - 1)}_{mode(k, e)}", not bad, "; ".join(bad[:2]))
    tally.report("noiseless_all_three_modes", seen == {"repetition", "puncturing", "shortening"},
                 f"modes seen {sorted(seen)}")


def test_decoder_reference(model, tally, rng):
    bad = []
    runs = 0
    for code_length, k, amplitude, sigma in [(32, 12, 8, 10), (64, 36, 8, 12), (128, 40, 6, 10),
                                              (128, 100, 40, 60), (64, 50, 120, 90), (32, 20, None, None),
                                              (64, 40, None, None), (128, 8, None, None),
                                              (512, 40, None, None), (512, 164, 10, 12)]:
        for _ in range(6):
            e = code_length
            info = information_set(k, e, code_length)
            frozen = np.ones(code_length, int)
            frozen[info] = 0
            u = np.zeros(code_length, int)
            u[info] = rng.integers(0, 2, k)
            x = np.array(transform(u))
            if amplitude is None:
                # uniform LLRs saturate g nodes, and at N = 512 the metrics
                llrs = rng.integers(-127, 128, code_length).astype(float)
            else:
                llrs = np.clip(np.round(amplitude * (1 - 2 * x) + rng.normal(0, sigma, code_length)), -127, 127)
            llrs[rng.integers(0, code_length, code_length // 8)] = 0  # ties
            llrs = llrs.astype(int)
            answer = model.ask(f"scl {code_length} {k} " + "".join(str(b) for b in frozen) + " "
                               + " ".join(str(v) for v in llrs))
            got = [(int(answer[1 + 2 * r]), answer[2 + 2 * r]) for r in range(8)]
            expected = reference_list_decode([int(v) for v in llrs], list(frozen))
            runs += 1
            if got != expected:
                bad.append(f"N {code_length} K {k}")
    tally.report("decoder_vs_python_reference", not bad, f"{len(bad)} of {runs} differ, first {bad[:2]}")


def test_list_vs_sc(model, tally, rng, frames):
    for a, al, sigma in [(40, 1, 8.0), (70, 2, 10.0), (140, 4, 10.5)]:
        k = max(a, 12) + 24
        e = 108 * al
        code_length = 1 << code_log_length(k, e)
        info = information_set(k, e, code_length)
        frozen_positions = sorted(set(range(code_length)) - set(info))
        deinterleave = helper.polar_precode_interleave(k)
        sc_errors = 0
        list_errors = 0
        sc_only = 0
        for _ in range(frames):
            payload = rng.integers(0, 2, a)
            rnti = int(rng.integers(1, 0xFFF0))
            c = attach_crc(payload, rnti)
            bits = rate_match(polar_encode(c, e), k, e)
            llrs = np.clip(np.round(10 * (1 - 2 * bits) + rng.normal(0, sigma, e)), -31, 31).astype(int)

            u = Polar_SC_decoder(code_length, frozen_positions, rate_recover(llrs, k).astype(float))
            c_sc = np.empty(k, int)
            c_sc[deinterleave] = u[info]
            sc_ok = np.array_equal(c_sc, c)

            answer = model.ask(dci_command(k, a, rnti, e, llrs))
            list_ok = answer[0] == "hit" and answer[3] == "".join(str(b) for b in payload)
            sc_errors += not sc_ok
            list_errors += not list_ok
            sc_only += sc_ok and not list_ok
        name = f"list_not_worse_than_sc_A{a}_AL{al}"
        print(f"  {name}: {frames} frames, SC errors {sc_errors}, list errors {list_errors}, "
              f"SC right and list wrong {sc_only}")
        if list_errors > sc_errors:
            tally.report(name, False, f"list errors {list_errors} > SC errors {sc_errors}")
        else:
            # a noise level where SC always or never fails compares nothing
            tally.report(name, 0 < sc_errors < frames, f"SC errors {sc_errors} of {frames}, no contrast")


def run_unit_program(path, tally):
    """Run the C++ hand-worked tests and fold their lines into the tally."""
    run = subprocess.run([path], capture_output=True, text=True, timeout=300, check=False)
    counted = 0
    summary = None
    for line in run.stdout.splitlines():
        print(line if not line.endswith(" failed") else f"  ({line})")
        if line.startswith("PASS "):
            tally.passed += 1
            counted += 1
        elif line.startswith("FAIL "):
            tally.failed += 1
            counted += 1
        elif line.endswith(" failed"):
            summary = line
    expected = f"{sum(l.startswith('PASS') for l in run.stdout.splitlines())} passed, " \
               f"{sum(l.startswith('FAIL') for l in run.stdout.splitlines())} failed"
    tally.report("unit_program_complete", run.returncode == (0 if summary and summary.endswith(" 0 failed") else 1)
                 and summary == expected and counted > 0,
                 f"exit {run.returncode}, summary {summary!r}, stderr {run.stderr[:80]!r}")


def test_tables_current(tally):
    here = os.path.dirname(os.path.abspath(__file__))
    model_dir = os.path.join(here, "..", "..", "model")
    with tempfile.TemporaryDirectory() as scratch:
        fresh = os.path.join(scratch, "kpd_model_tables.inc")
        run = subprocess.run([sys.executable, os.path.join(model_dir, "gen_model_tables.py"), fresh],
                             capture_output=True, text=True, timeout=120, check=False)
        ok = run.returncode == 0 and filecmp.cmp(fresh, os.path.join(model_dir, "kpd_model_tables.inc"),
                                                 shallow=False)
    tally.report("model_tables_match_generator", ok, f"generator exit {run.returncode} or content differs")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cli")
    parser.add_argument("--unit", help="hand-worked C++ test program")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=300)
    parser.add_argument("--fsscl-frames", type=int, default=160, help="noisy frames per code length")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    tally = Tally()
    model = Model(args.cli)
    try:
        test_tables_current(tally)
        if args.unit:
            run_unit_program(args.unit, tally)
        test_gold(model, tally, rng)
        test_encoder_vs_py3gpp(tally, rng)
        test_rate_recovery(model, tally, rng)
        test_noiseless(model, tally, rng)
        test_decoder_reference(model, tally, rng)
        test_list_vs_sc(model, tally, rng, args.frames)
        test_fsscl.run_all(model, tally, rng, args.fsscl_frames)
    except Exception as error:  # pylint: disable=broad-except
        tally.report("driver", False, f"{type(error).__name__}: {error}")
    finally:
        model.close()
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
