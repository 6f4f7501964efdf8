#!/usr/bin/env python3
"""Accuracy of kpd_ldpc at 1 % TB error rate: the bit-true model against the float decoder of the same schedule."""

import argparse
import hashlib
import importlib.metadata
import math
import multiprocessing
import os
import pickle
import subprocess
import sys
import tempfile
import time

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCDecode import nrLDPCDecode

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "ldpc", "scripts"))
sys.path.insert(0, os.path.join(ROOT, "dv", "ldpc", "model"))

import float_decoder  # noqa: E402
import gen_ldpc_case as gen  # noqa: E402

ROW_ORDER = os.path.join(ROOT, "rtl", "ldpc", "tables", "ldpc_row_order.txt")
MAX_ITER = 8
ET = 1
QM = 2
LLR_MAX = 127
FACTOR = 0.75
TARGET = 0.01
LIMIT = 0.25
BASIS = 32


class Case:
    def __init__(self, name, title, bg, tbs, g, rvs, centre, step):
        self.name = name
        self.title = title
        self.bg = bg
        self.tbs = tbs
        self.g = g
        self.rvs = rvs
        self.centre = centre
        self.step = step


# Es/N0 (dB) near the 1 % points, from short runs. The run adds points until every curve is bracketed.
CASES = [
    Case("bg1_r050", "BG1, Zc 384, K' 8448, E 16896 (rate 1/2)", 1, 8424, 16896, (0,), 1.8, 0.1),
    Case("bg1_r090", "BG1, Zc 384, K' 8448, E 9388 (rate 0.90)", 1, 8424, 9388, (0,), 6.75, 0.1),
    Case("bg2_r030", "BG2, Zc 104, K' 1016, E 3388 (rate 0.30)", 2, 1000, 3388, (0,), -0.65, 0.1),
    Case("bg1_r090_rv02", "BG1 rate 0.90, rv 0 + rv 2 combined", 1, 8424, 9388, (0, 2), 1.15, 0.1),
]


def read_row_order(path):
    order = {}
    for line in open(path):
        fields = line.split("#")[0].split()
        if fields and fields[0] in ("bg1:", "bg2:"):
            order[int(fields[0][2])] = [int(v) for v in fields[1:]]
    if set(order) != {1, 2}:
        raise RuntimeError(f"{path} lacks a bg1 or bg2 line")
    return order


def descriptor(case, rv, combine=0, stored_len=0):
    d0 = 1 | (case.bg - 1) << 8 | rv << 9 | QM << 11 | 1 << 15 | MAX_ITER << 18 | ET << 24
    d0 |= combine << 25 | 1 << 26
    return [d0, case.tbs, case.g, 0, 0, 0, stored_len, 0]


def words_text(words):
    return " ".join("%x" % w for w in words)


def llr_hex(values):
    return np.asarray(values, dtype=np.int64).astype(np.uint8).tobytes().hex()


class Model:
    def __init__(self, path):
        self.process = subprocess.Popen([path, "--row-order", ROW_ORDER, "--query"], stdin=subprocess.PIPE,
                                        stdout=subprocess.PIPE, text=True, bufsize=1)

    def ask(self, line):
        self.process.stdin.write(line + "\n")
        self.process.stdin.flush()
        reply = self.process.stdout.readline()
        if not reply:
            raise RuntimeError("model query process ended")
        return reply.split()

    def derive(self, words):
        reply = self.ask("derive " + words_text(words))
        if reply[0] != "ok":
            raise RuntimeError(f"model refuses descriptor: {' '.join(reply)}")
        return {k: int(v) for k, v in (item.split("=") for item in reply[1:])}

    def close(self):
        self.process.stdin.close()
        self.process.wait()


# transmissions of a case, as the model derives them

def transmissions(model, case):
    """Descriptor and parameters of each transmission, each later one combining with the stored buffer."""
    plan = []
    stored = 0
    for k, rv in enumerate(case.rvs):
        words = descriptor(case, rv, combine=int(k > 0), stored_len=stored)
        p = model.derive(words)
        p["words"] = words
        p["bg"] = case.bg
        p["rv"] = rv
        p["E"] = p["Elo"]
        if p["C"] != 1 or p["Elo"] != p["Ehi"]:
            raise RuntimeError(f"{case.name}: the run expects one CB")
        plan.append(p)
        stored = p["Lc"]
    return plan


def recovery_index(p):
    """Compressed index of each LLR of the CB (TS 38.212 bit interleaving, then bit selection)."""
    t = np.arange(p["E"])
    stream = t % QM
    starts = (p["k0c"] + np.arange(QM) * (p["E"] // QM)) % p["Ncbc"]
    return (starts[stream] + t // QM) % p["Ncbc"]


# random TBs, as sums of a basis of encoded TBs

def encode_basis(args):
    """Data bits, CB bits and codeword of random TBs of one size."""
    bg, tbs, g, count, seed = args
    rng = np.random.default_rng([seed, bg, tbs])
    p = gen.derive({"bg": bg, "tbs": tbs, "g": g, "qm": QM, "nl": 1, "rv": 0})
    data = rng.integers(0, 2, (count, tbs))
    cbs, words = [], []
    for bits in data:
        word = gen.encode_cbs(bits, p)[:, 0]
        words.append(word)
        crc = "24A" if tbs > 3824 else "16"
        cbs.append(nrCRCEncode(bits, crc)[:, 0])
    return data, np.array(cbs), np.array(words)


def rate_matched(case, words, rv):
    p = gen.derive({"bg": case.bg, "tbs": case.tbs, "g": case.g, "qm": QM, "nl": 1, "rv": rv})
    return np.array([gen.rate_match(word, p, 0) for word in words])


class Source:
    """Random TBs of one case: each is the sum (mod 2) of a random subset of the basis."""

    def __init__(self, case, basis):
        data, cbs, words = basis
        self.data = data
        self.cbs = cbs
        self.sent = [rate_matched(case, words, rv) for rv in case.rvs]

    def draw(self, rng):
        mask = rng.integers(0, 2, len(self.cbs))
        cb = (mask @ self.cbs) & 1
        return cb, [(mask @ sent) & 1 for sent in self.sent], mask


def channel(sent, es_n0, rng):
    """Exact LLRs of QPSK over AWGN, unit symbol energy, positive for bit 0."""
    n0 = 10 ** (-es_n0 / 10)
    y = (1 - 2 * sent) / math.sqrt(2) + math.sqrt(n0 / 2) * rng.standard_normal(len(sent))
    return 2 * math.sqrt(2) * y / n0


def quantise(llrs, scale):
    scaled = np.rint(scale * llrs)
    saturated = int(np.count_nonzero(np.abs(scaled) > LLR_MAX))
    return np.clip(scaled, -LLR_MAX, LLR_MAX).astype(np.int64), saturated


# decoders

def bit_true(model, plan, llrs):
    """Iterations and hard decisions of the model for 8-bit LLRs of each transmission."""
    if len(plan) == 1:
        reply = model.ask(f"decodejob {words_text(plan[0]['words'])} 0 {llr_hex(llrs[0])}")
        if reply[0] != "iters":
            raise RuntimeError(f"unparsed model answer {' '.join(reply)[:60]}")
        return int(reply[1]), np.frombuffer(reply[3].encode(), dtype=np.uint8) - ord("0")

    # combining pass of each transmission, as in the specification's rate recovery
    stored = np.zeros(0, dtype=np.int64)
    for p, values in zip(plan, llrs):
        reply = model.ask(f"recover {words_text(p['words'])} 0 {llr_hex(values)}")
        if reply[0] != "acc" or len(reply) != p["Ncbc"] + 1:
            raise RuntimeError(f"unparsed model answer {' '.join(reply)[:60]}")
        acc = np.zeros(32 * p["Lc"], dtype=np.int64)
        limit = min(p["Ncbc"], 32 * p["Lc"])
        acc[:limit] = np.array(reply[1:limit + 1], dtype=np.int64)
        acc[:len(stored)] += stored
        stored = np.clip(acc, -LLR_MAX, LLR_MAX)
    p = plan[-1]
    fields = [p["bg"], p["Zc"], p["ils"], p["Kp"], p["F"], p["Ncbc"], p["Lc"], p["R"], MAX_ITER, ET]
    reply = model.ask("decodecb " + " ".join(str(v) for v in fields) + " " + llr_hex(stored))
    if reply[0] != "iters":
        raise RuntimeError(f"unparsed model answer {' '.join(reply)[:60]}")
    return int(reply[1]), np.frombuffer(reply[3].encode(), dtype=np.uint8) - ord("0")


def soft_buffer(plan, llrs):
    """Floating-point rate recovery of every transmission into one compressed buffer."""
    p = plan[-1]
    buffer = np.zeros(p["Ncbc"])
    for q, values in zip(plan, llrs):
        buffer += np.bincount(recovery_index(q), weights=values, minlength=p["Ncbc"])
    return buffer


def float_decode(bg, plan, buffer, order, factor):
    p = plan[-1]
    return float_decoder.decode(bg, p["Zc"], p["ils"], p["Kp"], p["F"], p["Ncbc"], p["Lc"], p["R"], buffer,
                                order[bg], MAX_ITER, bool(ET), factor)


def nr_decode(bg, plan, buffer):
    """py3gpp nrLDPCDecode on the circular buffer: every row, natural order, no early termination."""
    p = plan[-1]
    zc, kp, F = p["Zc"], p["Kp"], p["F"]
    q = np.arange(p["Ncbc"])
    full = np.zeros(p["N"])
    full[np.where(q < kp - 2 * zc, q, q + F)] = buffer
    full[kp - 2 * zc:kp - 2 * zc + F] = float_decoder.FILLER
    bits, _ = nrLDPCDecode(full.reshape(-1, 1), bg, MAX_ITER, Algorithm="Normalized min-sum",
                           ScalingFactor=FACTOR)
    return bits[:kp, 0].astype(int)


# workers

state = {}


def start_worker(model_path, bases):
    state["model"] = Model(model_path)
    state["order"] = read_row_order(ROW_ORDER)
    state["plans"] = {case.name: transmissions(state["model"], case) for case in CASES}
    state["sources"] = {case.name: Source(case, bases[(case.bg, case.tbs)]) for case in CASES}


def case_named(name):
    return next(case for case in CASES if case.name == name)


def chunk_rng(seed, case, es_n0, chunk):
    return np.random.default_rng([seed, CASES.index(case), int(round(es_n0 * 1000)) + 100000, chunk])


def run_chunk(job):
    """Decodes one chunk of TBs of one point with every decoder asked for, on the same noise."""
    name, es_n0, chunk, count, seed, scales, factors, cross = job
    case = case_named(name)
    plan = state["plans"][name]
    source = state["sources"][name]
    order = state["order"]
    model = state["model"]
    rng = chunk_rng(seed, case, es_n0, chunk)
    tally = Tally()
    for _ in range(count):
        cb, sent, _ = source.draw(rng)
        exact = [channel(bits, es_n0, rng) for bits in sent]

        for scale in scales:
            quantised = [quantise(v, scale) for v in exact]
            iters, bits = bit_true(model, plan, [v for v, _ in quantised])
            tally.add(("fixed", scale), np.array_equal(bits, cb), iters)
            tally.saturated[scale] = tally.saturated.get(scale, 0) + sum(s for _, s in quantised)
            tally.llrs[scale] = tally.llrs.get(scale, 0) + sum(len(v) for v in exact)

        buffer = soft_buffer(plan, exact)
        for factor in factors:
            iters, bits = float_decode(case.bg, plan, buffer, order, factor)
            tally.add(("float", factor), np.array_equal(bits, cb), iters)
        if cross:
            tally.add(("nr", FACTOR), np.array_equal(nr_decode(case.bg, plan, buffer), cb), MAX_ITER)
    return name, es_n0, cross, tally


# BLER curves and crossings

class Tally:
    """TBs, errors and iterations per decoder, saturated LLRs per demapper scale."""

    def __init__(self):
        self.tbs = {}
        self.errors = {}
        self.iterations = {}
        self.saturated = {}
        self.llrs = {}

    def add(self, key, ok, iterations):
        self.tbs[key] = self.tbs.get(key, 0) + 1
        self.errors[key] = self.errors.get(key, 0) + int(not ok)
        self.iterations[key] = self.iterations.get(key, 0) + iterations

    def merge(self, other):
        for mine, theirs in ((self.tbs, other.tbs), (self.errors, other.errors), (self.iterations, other.iterations),
                             (self.saturated, other.saturated), (self.llrs, other.llrs)):
            for key, value in theirs.items():
                mine[key] = mine.get(key, 0) + value

    def bler(self, key):
        return self.errors[key] / self.tbs[key] if self.tbs.get(key) else None

    def curve_point(self, key):
        return self.errors.get(key, 0), self.tbs.get(key, 0)


class Point:
    def __init__(self):
        self.main = Tally()
        self.cross = Tally()
        self.chunks = 0


def crossing(points, target):
    """Es/N0 where BLER crosses target, by linear interpolation in log BLER, and its rough 1-sigma error.

    points: sorted list of (es_n0, errors, tbs). Returns (value, sigma, reason).
    """
    points = [(s, e, n) for s, e, n in points if n]
    for (a, ea, na), (b, eb, nb) in zip(points, points[1:]):
        if ea / na >= target > eb / nb:
            if eb == 0:
                return None, None, f"no errors at {b:g} dB"
            la, lb = math.log(ea / na), math.log(eb / nb)
            value = a + (b - a) * (la - math.log(target)) / (la - lb)
            # Poisson error of each end, carried through the interpolation
            da = (b - a) * (math.log(target) - lb) / (la - lb) ** 2
            db = (b - a) * (la - math.log(target)) / (la - lb) ** 2
            sigma = math.sqrt((da / math.sqrt(ea)) ** 2 + (db / math.sqrt(eb)) ** 2)
            return value, sigma, ""
    if not points:
        return None, None, "no points"
    if points[0][1] / points[0][2] < target:
        return None, None, "below the first point"
    return None, None, "above the last point"


def needed_points(grid, key, target, step):
    """New Es/N0 points that would bracket the crossing of one curve, or an empty list."""
    points = [(s,) + p.main.curve_point(key) for s, p in sorted(grid.items())]
    value, _, reason = crossing(points, target)
    if value is not None:
        return []
    if reason == "below the first point":
        return [points[0][0] - step]
    if reason == "above the last point":
        return [points[-1][0] + step]
    if reason.startswith("no errors"):
        for (a, ea, na), (b, eb, nb) in zip(points, points[1:]):
            if ea / na >= target > eb / nb:
                return [round((a + b) / 2, 4)]
    return []


# finished chunks are kept, so that a stopped run resumes where it was

class ChunkStore:
    def __init__(self, folder, model_path):
        self.folder = folder
        digest = hashlib.sha256()
        for path in (model_path, ROW_ORDER, float_decoder.__file__, gen.__file__, os.path.abspath(__file__)):
            with open(path, "rb") as handle:
                digest.update(handle.read())
        digest.update(f"numpy {np.__version__} py3gpp {importlib.metadata.version('py3gpp')}".encode())
        self.fingerprint = digest.hexdigest()
        if folder:
            os.makedirs(folder, exist_ok=True)

    def path(self, job):
        return os.path.join(self.folder, hashlib.sha256((self.fingerprint + repr(job)).encode()).hexdigest() + ".pkl")

    def run(self, pool, jobs):
        """Results of the jobs, from the store where it has them."""
        missing = []
        for job in jobs:
            if self.folder and os.path.exists(self.path(job)):
                with open(self.path(job), "rb") as handle:
                    yield pickle.load(handle)
            else:
                missing.append(job)
        for job, result in zip(missing, pool.imap(run_chunk, missing)):
            if self.folder:
                with open(self.path(job) + ".tmp", "wb") as handle:
                    pickle.dump(result, handle)
                os.replace(self.path(job) + ".tmp", self.path(job))
            yield result


def point_done(point, keys, min_errors, cap):
    tbs = min(point.main.tbs.get(key, 0) for key in keys)
    return tbs >= cap or all(point.main.errors.get(key, 0) >= min_errors for key in keys)


# checks of the set-up

class Checks:
    def __init__(self, log):
        self.log = log
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail=""):
        self.log(("PASS " if ok else "FAIL ") + name + (f": {detail}" if detail else ""))
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def block_decode(model_path, case, plan, llrs):
    """TB bytes and iterations of the last transmission through the model's whole-block path."""
    lines = ["set seed 1", "apb 0 W 008 00000001"]
    stored = []
    with tempfile.TemporaryDirectory() as folder:
        records = []
        for k, (p, values) in enumerate(zip(plan, llrs)):
            stim = list(lines)
            for address, word in stored:
                stim.append(f"mem {address:010x} {word}")
            stim.append(f"push 0 01 {' '.join('%08x' % w for w in p['words'])}")
            padded = np.zeros(-(-len(values) // 32) * 32, dtype=np.int64)
            padded[:len(values)] = values
            beats = padded.reshape(-1, 32)
            for b, beat in enumerate(beats):
                stim.append(f"beat 0 01 {int(b == len(beats) - 1)} {gen.word_hex(beat)}")
            stim.append("waitsts 1")
            stim.append("end")
            path = os.path.join(folder, f"tx{k}.stim")
            with open(path, "w") as handle:
                handle.write("\n".join(stim) + "\n")
            run = subprocess.run([model_path, "--row-order", ROW_ORDER, path], capture_output=True, text=True)
            if run.returncode:
                raise RuntimeError(f"model failed on {path}: {run.stderr.strip()}")
            records = run.stdout.splitlines()
            stored = [(int(line.split()[1], 16), line.split()[2]) for line in records if line.startswith("memw ")]
    tb = [line.split() for line in records if line.startswith("tb ")]
    iterations = [int(line.split()[2]) for line in records if line.startswith("perf job0_iterations ")]
    if len(tb) != 1 or len(iterations) != 1:
        raise RuntimeError("the model's block output has no single tb record")
    return tb[0][3], iterations[0]


def tb_bytes(bits):
    return "".join("%02x" % int("".join(str(int(b)) for b in bits[k:k + 8]), 2) for k in range(0, len(bits), 8))


def run_checks(model_path, bases, seed, checks, scale):
    model = Model(model_path)
    order = read_row_order(ROW_ORDER)
    rng = np.random.default_rng([seed, 99])
    for case in CASES:
        plan = transmissions(model, case)
        source = Source(case, bases[(case.bg, case.tbs)])

        # derivation against the case generator's
        mine = [gen.derive({"bg": case.bg, "tbs": case.tbs, "g": case.g, "qm": QM, "nl": 1, "rv": p["rv"],
                            "combine": int(k > 0), "stored_len": p["words"][6]}) for k, p in enumerate(plan)]
        same = all(m["Lc"] == p["Lc"] and m["k0c"] == p["k0c"] and m["Zc"] == p["Zc"] and m["F"] == p["F"]
                   for m, p in zip(mine, plan))
        detail = ", ".join(f"rv {p['rv']}: Zc {p['Zc']}, K' {p['Kp']}, E {p['E']}, Lc {p['Lc']}, R {p['R']}"
                           for p in plan)
        checks.check(f"ldpc_accuracy_{case.name}_derive", same, detail)

        # a sum of basis TBs is the encoding of the sum of their data
        cb, sent, mask = source.draw(rng)
        data = (mask @ source.data) & 1
        p0 = gen.derive({"bg": case.bg, "tbs": case.tbs, "g": case.g, "qm": QM, "nl": 1, "rv": case.rvs[0]})
        direct = gen.rate_match(gen.encode_cbs(data, p0)[:, 0], p0, 0)
        crc = "24A" if case.tbs > 3824 else "16"
        checks.check(f"ldpc_accuracy_{case.name}_basis_sum",
                     np.array_equal(direct, sent[0]) and np.array_equal(nrCRCEncode(data, crc)[:, 0], cb))

        # floating-point rate recovery against the model's on integer LLRs
        values = [rng.integers(-20, 21, len(bits)) for bits in sent]
        same = True
        for p, v in zip(plan, values):
            reply = model.ask(f"recover {words_text(p['words'])} 0 {llr_hex(v)}")
            acc = np.array(reply[1:], dtype=np.int64)
            same &= np.array_equal(acc, np.rint(soft_buffer([p], [v.astype(float)])).astype(np.int64))
        checks.check(f"ldpc_accuracy_{case.name}_rate_recovery", same)

        # noise-free TBs: both decoders give the TB in the same number of iterations
        agree = []
        for _ in range(2):
            cb, sent, _ = source.draw(rng)
            exact = [2.0 * (1 - 2 * bits) / 10 ** (-case.centre / 10) for bits in sent]
            fixed_iters, fixed_bits = bit_true(model, plan, [quantise(v, scale)[0] for v in exact])
            float_iters, float_bits = float_decode(case.bg, plan, soft_buffer(plan, exact), order, FACTOR)
            agree.append((fixed_iters, float_iters, np.array_equal(fixed_bits, cb), np.array_equal(float_bits, cb)))
        checks.check(f"ldpc_accuracy_{case.name}_noise_free",
                     all(a == b and c and d for a, b, c, d in agree),
                     "iterations " + ", ".join(f"{a}/{b}" for a, b, _, _ in agree))

        # the query path against the model's whole block, one noisy TB at the centre
        cb, sent, _ = source.draw(rng)
        quantised = [quantise(channel(bits, case.centre, rng), scale)[0] for bits in sent]
        iters, bits = bit_true(model, plan, quantised)
        block_bytes, block_iters = block_decode(model_path, case, plan, quantised)
        checks.check(f"ldpc_accuracy_{case.name}_block_path",
                     block_iters == iters and block_bytes == tb_bytes(bits[:case.tbs]),
                     f"{iters} iterations, TB {'right' if np.array_equal(bits, cb) else 'wrong'}")
    model.close()


def nr_noise_free(bases, checks, seed):
    """nrLDPCDecode decodes a noise-free TB of the first and third case."""
    rng = np.random.default_rng([seed, 98])
    for case in (CASES[0], CASES[2]):
        source = Source(case, bases[(case.bg, case.tbs)])
        cb, sent, _ = source.draw(rng)
        p = gen.derive({"bg": case.bg, "tbs": case.tbs, "g": case.g, "qm": QM, "nl": 1, "rv": 0})
        plan = [{"E": p["E"][0], "k0c": p["k0c"], "Ncbc": p["Ncbc"], "Zc": p["Zc"], "Kp": p["Kp"], "F": p["F"],
                 "N": p["N"]}]
        buffer = soft_buffer(plan, [4.0 * (1 - 2 * sent[0])])
        checks.check(f"ldpc_accuracy_{case.name}_nrldpcdecode_noise_free",
                     np.array_equal(nr_decode(case.bg, plan, buffer), cb))


# reporting

def fmt(value, digits=3):
    return "-" if value is None else f"{value:.{digits}f}"


def key_name(key):
    kind, value = key
    if kind == "fixed":
        return f"bit-true x{value:g}"
    if kind == "float":
        return f"float {value:g}"
    return f"nrLDPCDecode {value:g}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("model", help="the ldpc_model binary")
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--errors", type=int, default=100, help="errors that end a point")
    parser.add_argument("--cap", type=int, default=1000, help="TBs that end a point")
    parser.add_argument("--chunk", type=int, default=50, help="TBs a task")
    parser.add_argument("--scale", type=float, default=4.0, help="demapper scale of the main curves")
    parser.add_argument("--scales", default="1,2,8,16", help="further demapper scales, on the same TBs")
    parser.add_argument("--factors", default="0.625,0.875", help="further float factors, on the same TBs")
    parser.add_argument("--factor-cases", default="bg1_r050,bg2_r030", help="cases of the factor sweep")
    parser.add_argument("--sweep-tbs", type=int, default=200, help="TBs a point for the sweeps")
    parser.add_argument("--cross-tbs", type=int, default=100, help="TBs a point for nrLDPCDecode (BG1)")
    parser.add_argument("--points", type=int, default=4, help="first points a curve")
    parser.add_argument("--rounds", type=int, default=4, help="rounds of added points")
    parser.add_argument("--cases", default=",".join(case.name for case in CASES))
    parser.add_argument("--smoke", action="store_true", help="checks and a few noisy TBs only")
    parser.add_argument("--results", help="copy of the log")
    parser.add_argument("--store", help="folder of finished chunks")
    args = parser.parse_args()

    lines = []

    def log(text=""):
        lines.append(text)
        print(text, flush=True)

    def finish(failed):
        if args.results:
            os.makedirs(os.path.dirname(os.path.abspath(args.results)), exist_ok=True)
            with open(args.results, "w") as handle:
                handle.write("\n".join(lines) + "\n")
        return 1 if failed else 0

    began = time.time()
    checks = Checks(log)
    sizes = sorted({(case.bg, case.tbs): case.g for case in CASES}.items())
    count = 2 if args.smoke else BASIS
    with multiprocessing.Pool(min(args.workers, len(sizes))) as pool:
        encoded = pool.map(encode_basis, [(bg, tbs, g, count, args.seed) for (bg, tbs), g in sizes])
    bases = {size: basis for (size, _), basis in zip(sizes, encoded)}
    log(f"basis of {count} encoded TBs a size, {time.time() - began:.0f} s")

    log("Checks of the set-up")
    run_checks(args.model, bases, args.seed, checks, args.scale)
    nr_noise_free(bases, checks, args.seed)

    selected = [case for case in CASES if case.name in args.cases.split(",")]
    scales = [args.scale] + [float(s) for s in args.scales.split(",") if s]
    factors = [FACTOR] + [float(f) for f in args.factors.split(",") if f]
    factor_cases = args.factor_cases.split(",")
    main_keys = [("fixed", args.scale), ("float", FACTOR)]

    if args.smoke:
        start_worker(args.model, bases)
        for case in selected:
            _, _, _, tally = run_chunk((case.name, case.centre, 0, 2, args.seed, scales[:1], factors[:1], False))
            checks.check(f"ldpc_accuracy_{case.name}_noisy_chunk",
                         all(tally.tbs.get(key) == 2 and tally.iterations[key] > 0 for key in main_keys),
                         ", ".join(f"{key_name(k)} {v} errors" for k, v in sorted(tally.errors.items())))
        state["model"].close()
        log(f"run time {time.time() - began:.0f} s")
        log(f"{checks.passed} passed, {checks.failed} failed")
        return finish(checks.failed)

    # curves, with added points until each 1 % crossing is bracketed
    grids = {case.name: {} for case in selected}
    pending = {case.name: [round(case.centre + case.step * (k - (args.points - 1) / 2), 4)
                           for k in range(args.points)] for case in selected}
    sweep_chunks = args.sweep_tbs // args.chunk
    store = ChunkStore(args.store, args.model)
    pool = multiprocessing.Pool(args.workers, initializer=start_worker, initargs=(args.model, bases))
    for _ in range(args.rounds + 1):
        for case in selected:
            for es_n0 in pending[case.name]:
                grids[case.name].setdefault(es_n0, Point())
        while True:
            jobs = []
            for case in selected:
                case_factors = factors if case.name in factor_cases else factors[:1]
                for es_n0, point in sorted(grids[case.name].items()):
                    if point_done(point, main_keys, args.errors, args.cap):
                        continue
                    for chunk in range(point.chunks, min(point.chunks + 4, -(-args.cap // args.chunk))):
                        sweep = chunk < sweep_chunks
                        jobs.append((case.name, es_n0, chunk, args.chunk, args.seed, scales if sweep else scales[:1],
                                     case_factors if sweep else factors[:1], False))
                    point.chunks = jobs[-1][2] + 1
            if not jobs:
                break
            for name, es_n0, _, tally in store.run(pool, jobs):
                grids[name][es_n0].main.merge(tally)
            done = sum(p.main.tbs[main_keys[0]] for g in grids.values() for p in g.values())
            log(f"  {done} TBs decoded, {time.time() - began:.0f} s")
        pending = {case.name: sorted(set(sum((needed_points(grids[case.name], key, TARGET, case.step)
                                              for key in main_keys), []))) for case in selected}
        if not any(pending.values()):
            break
        log(f"  adding points {pending}")

    # nrLDPCDecode on the first TBs of the highest point where the float decoder is above 2 %. It takes
    # about a fifth of the time on the BG2 case, which therefore gets four times the TBs.
    cross_jobs = []
    for case in selected:
        points = sorted(grids[case.name].items())
        chosen = [s for s, p in points if p.main.bler(("float", FACTOR)) >= 2 * TARGET][-1:]
        count = args.cross_tbs * (4 if case.bg == 2 else 1)
        for es_n0 in chosen:
            for chunk in range(-(-count // args.chunk)):
                cross_jobs.append((case.name, es_n0, chunk, args.chunk, args.seed, [], [FACTOR], True))
    for name, es_n0, _, tally in store.run(pool, cross_jobs):
        grids[name][es_n0].cross.merge(tally)
    pool.close()
    pool.join()
    log(f"  nrLDPCDecode cross-check done, {time.time() - began:.0f} s")

    # tables
    summary = []
    for case in selected:
        grid = sorted(grids[case.name].items())
        keys = sorted({k for _, p in grid for k in p.main.tbs}, key=lambda k: (k[0] != "fixed", k[0], k[1]))
        log("")
        log(f"{case.name}: {case.title}, QPSK, AWGN, {MAX_ITER} iterations, ET {'on' if ET else 'off'}")
        log("  errors/TBs and BLER")
        log("  " + f"{'Es/N0':>6s} " + " ".join(f"{key_name(k):>20s}" for k in keys))
        for es_n0, point in grid:
            cells = []
            for key in keys:
                errors, tbs = point.main.curve_point(key)
                cells.append(f"{errors}/{tbs} {fmt(point.main.bler(key), 4)}" if tbs else "-")
            log("  " + f"{es_n0:6.2f} " + " ".join(f"{c:>20s}" for c in cells))
        log("  mean iterations")
        for es_n0, point in grid:
            log("  " + f"{es_n0:6.2f} " + " ".join(
                f"{point.main.iterations[k] / point.main.tbs[k]:20.2f}" if point.main.tbs.get(k) else f"{'-':>20s}"
                for k in keys))
        log("  saturated 8-bit LLRs (%)")
        for es_n0, point in grid:
            log("  " + f"{es_n0:6.2f} " + " ".join(
                f"x{s:g} {100.0 * point.main.saturated[s] / point.main.llrs[s]:.4f}" for s in sorted(point.main.llrs)))
        crossings = {key: crossing([(s,) + p.main.curve_point(key) for s, p in grid], TARGET) for key in keys}
        log("  Es/N0 (dB) at 1 % BLER")
        for key, (value, sigma, reason) in crossings.items():
            log(f"    {key_name(key):20s} " + (f"{value:.3f} +- {sigma:.3f}" if value is not None else f"- ({reason})"))
        fixed, fixed_sigma, _ = crossings[main_keys[0]]
        floating, float_sigma, _ = crossings[main_keys[1]]
        gap = None if fixed is None or floating is None else fixed - floating
        summary.append((case, fixed, floating, gap, fixed_sigma, float_sigma))

        # nrLDPCDecode against the float decoder on the same TBs
        float_curve = [(s, p.main.bler(main_keys[1])) for s, p in grid]
        for es_n0, point in grid:
            nr_errors, nr_tbs = point.cross.curve_point(("nr", FACTOR))
            if not nr_tbs:
                continue
            float_errors, _ = point.cross.curve_point(("float", FACTOR))
            shift, outside = horizontal_gap(float_curve, es_n0, nr_errors / nr_tbs)
            log(f"  nrLDPCDecode at {es_n0:g} dB: {nr_errors}/{nr_tbs} errors, float decoder {float_errors}/{nr_tbs} "
                f"on the same TBs, nrLDPCDecode less float {fmt(shift)} dB at {100.0 * nr_errors / nr_tbs:.1f} % BLER"
                + (" (float curve extrapolated)" if outside else ""))

    log("")
    log(f"Es/N0 (dB) at {TARGET:g} BLER, demapper scale x{args.scale:g}, factor {FACTOR}")
    # The decoders share their TBs, so the gap's error is at most the two errors combined.
    for case, fixed, floating, gap, fixed_sigma, float_sigma in summary:
        bound = None if gap is None else math.hypot(fixed_sigma, float_sigma)
        log(f"  {case.name:14s} bit-true {fmt(fixed)} +- {fmt(fixed_sigma)}, float {fmt(floating)} +- "
            f"{fmt(float_sigma)}, gap {fmt(gap)} +- {fmt(bound)}")
    passed = checks.passed
    failed = checks.failed
    for case, fixed, floating, gap, _, _ in summary:
        name = f"ldpc_accuracy_{case.name}"
        if gap is None:
            failed += 1
            log(f"FAIL {name}: a {TARGET:g} BLER point is not bracketed")
        elif gap <= LIMIT:
            passed += 1
            log(f"PASS {name}: bit-true to float gap {gap:.3f} dB within {LIMIT} dB")
        else:
            failed += 1
            log(f"FAIL {name}: bit-true to float gap {gap:.3f} dB over {LIMIT} dB")
    log(f"run time {time.time() - began:.0f} s with {args.workers} workers")
    log(f"{passed} passed, {failed} failed")
    return finish(failed)


def horizontal_gap(curve, es_n0, bler):
    """Es/N0 less the point where the float curve has this BLER (log-linear), and whether it was extrapolated."""
    points = [(s, b) for s, b in curve if b]
    if not bler or len(points) < 2:
        return None, False
    pairs = list(zip(points, points[1:]))
    for (a, ba), (b, bb) in pairs:
        if ba >= bler >= bb and ba > bb:
            break
    else:
        (a, ba), (b, bb) = pairs[0] if bler > points[0][1] else pairs[-1]
        if ba <= bb:
            return None, False
    at = a + (b - a) * (math.log(ba) - math.log(bler)) / (math.log(ba) - math.log(bb))
    return es_n0 - at, not ba >= bler >= bb


if __name__ == "__main__":
    sys.exit(main())
