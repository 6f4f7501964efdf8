#!/usr/bin/env python3
"""Accuracy of kpd_ceq at 1 % BLER: the fixed-point chain against the same estimator in floating point."""

import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np
import py3gpp
from py3gpp import helper

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "unit", "model"))

import bler  # noqa: E402
import ceq_float as cf  # noqa: E402
import ceq_model as cm  # noqa: E402
import test_model as chain  # noqa: E402

# one DCI of K = 76 at AL 4 fills a two-symbol CORESET of 12 PRBs
K = 76
E = 432
PAYLOAD_BITS = K - 24
RNTI = 0x4601
N_ID = 1
CORESET_PRBS = 12
CORESET_SYMBOLS = 2
BITMAP = 0b11
BUNDLE_WIDTH = 3
SLOTS = 20
SCS_HZ = 30e3

# kpd_ceq settings of the run
SAMPLE_SCALE = 4096.0
WIDTH = 7
WIDTH_CODE = 3
BUNDLE_CODE = 2
ALPHA = 2
FLOOR = 1

# static three-tap channel with fixed delays and powers, and random phases per antenna
TAP_DELAYS_NS = (0.0, 300.0, 700.0)
TAP_POWERS_DB = (0.0, -3.0, -6.0)

GRANULARITIES = ("bundle", "contiguous")
GRAN_NAMES = {"bundle": "sameAsREG-bundle", "contiguous": "allContiguousRBs"}
CHANNELS = ("awgn", "taps")
CHANNEL_NAMES = {"awgn": "AWGN", "taps": "three-tap"}
ANTENNAS = (1, 2, 4)
ANTENNA_CODES = {1: 0, 2: 1, 4: 2}

# Es/N0 per receive antenna (dB) near the 1 % points, from short runs. The run adds points
# below or above until every curve is bracketed.
CENTRES = {
    (1, "awgn", "bundle"): -2.0, (1, "awgn", "contiguous"): -2.125,
    (1, "taps", "bundle"): -1.375, (1, "taps", "contiguous"): -1.625,
    (2, "awgn", "bundle"): -4.0, (2, "awgn", "contiguous"): -4.25,
    (2, "taps", "bundle"): -3.75, (2, "taps", "contiguous"): -4.0,
    (4, "awgn", "bundle"): -6.5, (4, "awgn", "contiguous"): -6.75,
    (4, "taps", "bundle"): -6.125, (4, "taps", "contiguous"): -6.25,
}
# ideal receiver, the same for both granularities because it knows the precoder phase
IDEAL_CENTRES = {
    (1, "awgn"): -3.75, (1, "taps"): -3.75,
    (2, "awgn"): -6.75, (2, "taps"): -6.625,
    (4, "awgn"): -9.75, (4, "taps"): -9.25,
}
STEP = 0.25
POINTS = 3
SCALE_GRID = (512, 724, 1024, 1448, 2048, 2896, 4096, 5793, 8192)
CHUNK = 250
ROUNDS = 4

PAYLOAD_RE = (0, 2, 3)
PAYLOAD_SC = np.array([4 * g + r for g in range(3) for r in PAYLOAD_RE])
DMRS_SC = np.array([1, 5, 9])


# tables shared with the workers

def dmrs_table():
    """DMRS bits [slot, symbol, PRB, group, 2] and symbols [slot, symbol, PRB, group]."""
    bits = np.zeros((SLOTS, CORESET_SYMBOLS, CORESET_PRBS, 3, 2), dtype=np.int64)
    for slot in range(SLOTS):
        for symbol in range(CORESET_SYMBOLS):
            for prb in range(CORESET_PRBS):
                b = cm.dmrs_bits(slot, symbol, N_ID, prb)
                bits[slot, symbol, prb] = np.array(b).reshape(3, 2)
    symbols = ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / math.sqrt(2)
    return bits, symbols


def channel_table(seed):
    """Frequency response [4 antennas, subcarriers] of the three-tap channel, unit mean power a tap set."""
    rng = np.random.default_rng([seed, 7])
    powers = 10 ** (np.array(TAP_POWERS_DB) / 10)
    powers /= powers.sum()
    delays = np.array(TAP_DELAYS_NS) * 1e-9
    subcarriers = np.arange(12 * CORESET_PRBS)
    response = np.zeros((4, len(subcarriers)), dtype=complex)
    phases = rng.uniform(0, 2 * math.pi, (4, len(delays)))
    for a in range(4):
        gains = np.sqrt(powers) * np.exp(1j * phases[a])
        response[a] = (gains[None, :] * np.exp(-2j * math.pi * subcarriers[:, None] * SCS_HZ
                                               * delays[None, :])).sum(axis=1)
    return response, phases


def units(gran):
    """(first group, groups) of each precoding unit of a CORESET symbol."""
    if gran == "contiguous":
        return [(0, 3 * CORESET_PRBS)]
    return [(3 * start, 3 * BUNDLE_WIDTH) for start in range(0, CORESET_PRBS, BUNDLE_WIDTH)]


def noise_init(n0):
    return max(int(round(n0 / 2 * SAMPLE_SCALE ** 2)), FLOOR)


# frames

class Frames:
    """Received REs of a chunk of frames of one configuration and Es/N0."""

    def __init__(self, config, es_n0, seed, count, tables):
        antennas, channel, gran = config
        rng = np.random.default_rng(seed)
        bits_table, dmrs_symbols, response = tables["bits"], tables["dmrs"], tables["response"]
        self.count = count
        self.n0 = 10 ** (-es_n0 / 10)
        self.slots = np.arange(count) % SLOTS
        self.sent = []
        coded = np.zeros((count, E), dtype=np.int64)
        for f in range(count):
            c, scrambled = bler.encode(rng.integers(0, 2, PAYLOAD_BITS), RNTI, K, E, tables["scrambling"])
            self.sent.append(c)
            coded[f] = scrambled

        # frequency first, then time (TS 38.211, section 7.3.2.5)
        qpsk = ((1 - 2 * coded[:, 0::2]) + 1j * (1 - 2 * coded[:, 1::2])) / math.sqrt(2)
        tx = np.zeros((count, CORESET_SYMBOLS, CORESET_PRBS, 12), dtype=complex)
        tx[..., PAYLOAD_SC] = qpsk.reshape(count, CORESET_SYMBOLS, CORESET_PRBS, 9)
        tx[..., DMRS_SC] = dmrs_symbols[self.slots]

        # one precoder phase a REG bundle (both symbols), or one for the contiguous block
        if gran == "bundle":
            phase = rng.uniform(0, 2 * math.pi, (count, CORESET_PRBS // BUNDLE_WIDTH))
            phase = np.repeat(phase, BUNDLE_WIDTH, axis=1)
        else:
            phase = np.repeat(rng.uniform(0, 2 * math.pi, (count, 1)), CORESET_PRBS, axis=1)
        precoder = np.exp(1j * phase)[:, None, None, :, None]

        if channel == "awgn":
            h = np.ones((antennas, CORESET_PRBS, 12), dtype=complex)
        else:
            h = response[:antennas].reshape(antennas, CORESET_PRBS, 12)
        # h_true [F, A, symbols, PRBs, 12]
        self.h = h[None, :, None, :, :] * precoder
        noise = rng.standard_normal((2, count, antennas, CORESET_SYMBOLS, CORESET_PRBS, 12))
        noise = math.sqrt(self.n0 / 2) * (noise[0] + 1j * noise[1])
        self.y = self.h * tx[:, None] + noise

        scaled = self.y * SAMPLE_SCALE
        parts = np.stack([scaled.real, scaled.imag], axis=-1)
        self.clipped = int(np.count_nonzero((parts > 32767.5) | (parts < -32768.5)))
        self.yq = np.clip(np.round(parts), -32768, 32767).astype(np.int64)
        # yq [F, A, symbols, PRBs, 12, 2]
        self.dmrs_bits = bits_table[self.slots]
        self.dmrs = dmrs_symbols[self.slots]


# fixed-point estimator, vectorized over frames (checked against ceq_model on every run)

def fixed_estimate(yq, bits, gran):
    """z [F, J, 3, 2] and noise sums [F] of one CORESET symbol.

    yq: int64 [F, A, PRBs, 12, 2]; bits: int64 [F, PRBs, 3, 2].
    """
    frames, antennas = yq.shape[:2]
    groups = yq.reshape(frames, antennas, 3 * CORESET_PRBS, 4, 2)
    b = bits.reshape(frames, 1, 3 * CORESET_PRBS, 2)
    s0 = 1 - 2 * b[..., 0]
    s1 = 1 - 2 * b[..., 1]
    y_i = groups[:, :, :, 1, 0]
    y_q = groups[:, :, :, 1, 1]
    ls = np.stack([cm.sat(cm.round_shift(s0 * y_i + s1 * y_q, 1), 16),
                   cm.sat(cm.round_shift(s0 * y_q - s1 * y_i, 1), 16)], axis=-1)

    half = (WIDTH - 1) // 2
    reciprocal = np.array([0 if r is None else r for r in cm.RECIPROCAL], dtype=np.int64)
    est = np.zeros(groups.shape[:3] + (3, 2), dtype=np.int64)
    noise = np.zeros(frames, dtype=np.int64)
    for start, length in units(gran):
        part = ls[:, :, start:start + length]
        total = np.concatenate([np.zeros_like(part[:, :, :1]), np.cumsum(part, axis=2)], axis=2)
        j = np.arange(length)
        lo = np.maximum(j - half, 0)
        hi = np.minimum(j + half, length - 1)
        window = total[:, :, hi + 1] - total[:, :, lo]
        m = reciprocal[hi - lo + 1][None, None, :, None]
        h = cm.sat(cm.round_shift(window * m, 15), 16)

        # the edge REs take the nearest DMRS, which the padded form gives exactly
        before = np.concatenate([h[:, :, :1], h[:, :, :-1]], axis=2)
        after = np.concatenate([h[:, :, 1:], h[:, :, -1:]], axis=2)
        est[:, :, start:start + length, 0] = cm.round_shift(before + 3 * h, 2)
        est[:, :, start:start + length, 1] = cm.round_shift(3 * h + after, 2)
        est[:, :, start:start + length, 2] = cm.round_shift(h + after, 1)

        d = part[:, :, 1:] - part[:, :, :-1]
        noise += (d[..., 0] ** 2 + d[..., 1] ** 2).sum(axis=(1, 2))

    payload = groups[:, :, :, list(PAYLOAD_RE), :]
    z = np.zeros((frames, 3 * CORESET_PRBS, 3, 2), dtype=np.int64)
    z[..., 0] = (est[..., 0] * payload[..., 0] + est[..., 1] * payload[..., 1]).sum(axis=1)
    z[..., 1] = (est[..., 0] * payload[..., 1] - est[..., 1] * payload[..., 0]).sum(axis=1)
    return z, noise


def noise_count(antennas, gran):
    return antennas * sum(length - 1 for _, length in units(gran))


def track(noise, count, llr_scale, sigma2):
    """Scales (M, e) in force for each symbol, and sigma2 after it, with one update a symbol.

    noise: int sums [symbols in order]. Returns arrays M, e, sigma2_after.
    """
    mants, shifts, after = [], [], []
    for total in noise:
        mant, shift = cm.llr_scale_of(llr_scale, sigma2)
        mants.append(mant)
        shifts.append(shift)
        measured = min(int(total) // (2 * count), (1 << 32) - 1)
        sigma2 = max(sigma2 + ((measured - sigma2) >> ALPHA), FLOOR)
        after.append(sigma2)
    return np.array(mants, dtype=np.int64), np.array(shifts, dtype=np.int64), after


def fixed_llrs(z, mant, shift):
    """Six-bit LLRs [F, PRBs * 18] and the number saturated, each frame with its own scale."""
    e = shift[:, None, None, None]
    t = cm.sat((z + ((1 << e) >> 1)) >> e, 16)
    llr = cm.round_shift(t * mant[:, None, None, None], 15)
    saturated = int(np.count_nonzero((llr < -31) | (llr > 31)))
    return np.clip(llr, -31, 31).reshape(len(z), -1), saturated


def fixed_chain(frames, antennas, gran, scales):
    """Per LLR_SCALE: LLRs [F, E] (codeword order, not descrambled) and saturation count."""
    z = []
    noise = []
    for symbol in range(CORESET_SYMBOLS):
        zs, ns = fixed_estimate(frames.yq[:, :, symbol], frames.dmrs_bits[:, symbol], gran)
        z.append(zs)
        noise.append(ns)
    z = np.stack(z, axis=1)
    order = np.stack(noise, axis=1).ravel()
    count = noise_count(antennas, gran)
    out = {}
    for scale in scales:
        mant, shift, after = track(order, count, scale, noise_init(frames.n0))
        llrs, saturated = fixed_llrs(z.reshape((-1,) + z.shape[2:]), mant, shift)
        out[scale] = (llrs.reshape(frames.count, E), saturated, after)
    return out


# floating-point chains

def float_chain(frames, gran):
    settings = {"width": WIDTH, "gran": 0 if gran == "bundle" else 1, "bundle": BUNDLE_WIDTH, "first": 0}
    tracker = cf.FloatTracker(alpha=ALPHA, sigma2=frames.n0, floor=1e-12)
    prbs = list(range(CORESET_PRBS))
    out = np.zeros((frames.count, E))
    for f in range(frames.count):
        parts = []
        for symbol in range(CORESET_SYMBOLS):
            llrs, samples = cf.run_llrs(prbs, frames.y[f, :, symbol], frames.dmrs[f, symbol], settings,
                                        tracker.sigma2)
            tracker.update(samples)
            parts.append(llrs.ravel())
        out[f] = np.concatenate(parts)
    return out


def ideal_chain(frames):
    """Exact LLRs with the true channel (precoder included) and the true N0."""
    z = (np.conj(frames.h) * frames.y).sum(axis=1)[..., PAYLOAD_SC]
    llrs = np.stack([z.real, z.imag], axis=-1) * 2 * math.sqrt(2) / frames.n0
    return llrs.reshape(frames.count, E)


# workers

state = {}


def start_worker(cli, tables):
    state["model"] = chain.Model(cli)
    state["tables"] = tables
    code_length = 1 << chain.code_log_length(K, E)
    information = chain.information_set(K, E, code_length)
    frozen = np.ones(code_length, int)
    frozen[information] = 0
    state["code"] = (frozen, information, helper.polar_precode_interleave(K))


def engine_decode(llrs, c):
    expected = "".join(str(int(b)) for b in c[:PAYLOAD_BITS])
    answer = state["model"].ask("fdci" + chain.dci_command(K, PAYLOAD_BITS, RNTI, E, llrs)[3:])
    if answer[0] not in ("hit", "miss"):
        raise RuntimeError(f"unparsed model answer {' '.join(answer)[:60]}")
    return answer[0] == "hit" and answer[3] == expected


def float_decode(llrs, c):
    frozen, information, deinterleave = state["code"]
    decided = bler.reference_decode(llrs, K, RNTI, frozen, information, deinterleave)
    return decided is not None and np.array_equal(decided, c)


def run_job(job):
    config, es_n0, seed, count, curves, scales = job
    antennas, _, gran = config
    tables = state["tables"]
    sign = 1 - 2 * tables["scrambling"]
    frames = Frames(config, es_n0, seed, count, tables)
    errors = {}
    notes = {"clipped": frames.clipped, "samples": frames.yq.size}
    if "fixed" in curves:
        for scale, (llrs, saturated, _) in fixed_chain(frames, antennas, gran, scales).items():
            name = ("fixed", scale)
            errors[name] = sum(not engine_decode(row * sign, c) for row, c in zip(llrs, frames.sent))
            notes[("saturated", scale)] = saturated
            notes["llrs"] = llrs.size
    if "float" in curves:
        llrs = float_chain(frames, gran)
        errors["float"] = sum(not float_decode(row * sign, c) for row, c in zip(llrs, frames.sent))
    if "ideal" in curves:
        llrs = ideal_chain(frames)
        errors["ideal"] = sum(not float_decode(row * sign, c) for row, c in zip(llrs, frames.sent))
    return config, es_n0, count, errors, notes


# the vectorized estimator against the bit-exact model

def model_llrs(frames, antennas, gran, scale, rng):
    """LLRs [F, E] and sigma2 after every symbol from CeqModel, fed beat by beat."""
    model = cm.CeqModel()
    cycle = 10
    base = cm.CELL_BASE
    writes = [(cm.REG_CTRL, 1),
              (base + cm.CR_CELL_CFG, 1 | ANTENNA_CODES[antennas] << 1 | ALPHA << 3),
              (base + cm.CR_LLR_SCALE, scale),
              (base + cm.CR_NOISE_INIT, noise_init(frames.n0))]
    words = cm.descriptor_words(valid=1, ref=0, gran=0 if gran == "bundle" else 1, width=WIDTH_CODE,
                                dur=CORESET_SYMBOLS, bundle=BUNDLE_CODE, nid=N_ID, bwp_start=0, first=0,
                                bitmap=BITMAP)
    writes += [(cm.DESC_BASE + 4 * w, value) for w, value in enumerate(words)]
    writes.append((cm.REG_COMMIT, 1))
    for address, value in writes:
        if model.apb_write(cycle, address, value):
            raise RuntimeError(f"model refused the write of {address:03x}")
        cycle += 2
    cycle += 100

    llrs = np.zeros((frames.count, CORESET_SYMBOLS, CORESET_PRBS * 9, 2), dtype=np.int64)
    sigma2 = []
    for f in range(frames.count):
        slot = int(frames.slots[f])
        for symbol in range(CORESET_SYMBOLS):
            mark = len(model.out)
            for prb in range(CORESET_PRBS):
                for group in range(3):
                    last = prb == CORESET_PRBS - 1 and group == 2
                    samples = rng.integers(-32768, 32768, (4, 4, 2))
                    samples[:antennas] = frames.yq[f, :, symbol, prb, 4 * group:4 * group + 4]
                    tuser = cm.re_tuser(0, slot, symbol, 0, prb, group, int(last))
                    model.beat(cycle, tuser, int(last), cm.pack_re_tdata(samples))
                    cycle += 1
            for beat in model.out[mark:]:
                fields = cm.split_llr_tuser(beat.tuser)
                if beat.kind != "data" or fields["slot"] != slot or fields["symbol"] != symbol:
                    raise RuntimeError(f"unexpected model beat {beat.describe()}")
                first = 9 * fields["reg"] + fields["re"]
                values = np.array(cm.unpack_llrs(beat.tdata)[:2 * fields["nre"]]).reshape(-1, 2)
                llrs[f, symbol, first:first + fields["nre"]] = values
            value, _ = model.apb_read(cycle, base + cm.CR_NOISE_EST)
            sigma2.append(value)
            cycle += 70
    return llrs.reshape(frames.count, E), sigma2


def check_model(tables, frames_per_case, seed):
    """Compare fixed_chain with CeqModel, returning the report lines and the number of cases that differ."""
    lines = []
    failed = 0
    rng = np.random.default_rng([seed, 5])
    # every configuration at the reset scale and a larger one, each at the 1 % point and 12 dB above,
    # where many LLRs saturate
    cases = []
    for number, (a, ch, g) in enumerate((a, ch, g) for a in ANTENNAS for ch in CHANNELS for g in GRANULARITIES):
        high = number % 2
        cases += [(a, ch, g, cm.LLR_SCALE_RESET, 12.0 * high), (a, ch, g, 4096, 12.0 * (1 - high))]
    compared = 0
    for index, (antennas, channel, gran, scale, offset) in enumerate(cases):
        config = (antennas, channel, gran)
        es_n0 = CENTRES[config] + offset
        frames = Frames(config, es_n0, [seed, 900, index], frames_per_case, tables)
        theirs, their_sigma2 = model_llrs(frames, antennas, gran, scale, rng)
        llrs, _, sigma2 = fixed_chain(frames, antennas, gran, [scale])[scale]
        bad_llrs = int(np.count_nonzero(theirs != llrs))
        bad_sigma2 = sum(a != b for a, b in zip(sigma2, their_sigma2))
        compared += frames_per_case
        if bad_llrs or bad_sigma2 or len(sigma2) != len(their_sigma2):
            failed += 1
            lines.append(f"FAIL model_check {antennas} antennas {channel} {gran} LLR_SCALE {scale} "
                         f"Es/N0 {es_n0:.2f} dB: {bad_llrs} LLRs and {bad_sigma2} sigma2 values differ")
    lines.append(f"{'PASS' if not failed else 'FAIL'} model_check: vectorized estimator against CeqModel on "
                 f"{compared} frames ({len(cases)} cases of {frames_per_case}, {compared * E} LLRs), "
                 f"{failed} cases differ")
    return lines, failed


# grids and curves

def crossing(points, target):
    """First fall through the target, interpolated in log BLER, or why there is none."""
    for (x0, b0), (x1, b1) in zip(points, points[1:]):
        if b0 >= target > b1:
            if b1 == 0:
                return None, "no errors above the crossing"
            return bler.crossing([(x0, b0), (x1, b1)], target), None
    if points and points[0][1] < target:
        return None, "below the target at the lowest point"
    return None, "above the target at the highest point"


def seed_of(base, config, es_n0, chunk):
    antennas, channel, gran = config
    return [base, antennas, CHANNELS.index(channel), GRANULARITIES.index(gran),
            int(round(100 * es_n0)) + 10000, chunk]


class Study:
    """Curves of one configuration that share a grid and a set of jobs."""

    def __init__(self, name, config, curves, scales, grid):
        self.name = name
        self.config = config
        self.curves = curves
        self.scales = scales
        self.grid = sorted(grid)
        self.done = set()
        self.totals = {}

    def curve_names(self):
        names = []
        if "fixed" in self.curves:
            names += [("fixed", s) for s in self.scales]
        names += [c for c in ("float", "ideal") if c in self.curves]
        return names

    def jobs(self, frames, seed):
        out = []
        for es_n0 in self.grid:
            if es_n0 in self.done:
                continue
            self.done.add(es_n0)
            for chunk, start in enumerate(range(0, frames, CHUNK)):
                out.append((self.config, es_n0, seed_of(seed, self.config, es_n0, chunk),
                            min(CHUNK, frames - start), self.curves, self.scales))
        return out

    def add(self, es_n0, count, errors, notes):
        entry = self.totals.setdefault(es_n0, {"frames": 0, "errors": {}, "notes": {}})
        entry["frames"] += count
        for name, value in errors.items():
            entry["errors"][name] = entry["errors"].get(name, 0) + value
        for name, value in notes.items():
            entry["notes"][name] = entry["notes"].get(name, 0) + value

    def saturation(self, scale, es_n0):
        notes = self.totals[es_n0]["notes"]
        return notes[("saturated", scale)] / notes["llrs"]

    def points(self, name):
        return [(x, self.totals[x]["errors"][name] / self.totals[x]["frames"]) for x in sorted(self.totals)]

    def extend(self, target):
        """Add grid points where a curve is not bracketed; False when nothing was added."""
        added = set()
        for name in self.curve_names():
            value, why = crossing(self.points(name), target)
            if value is not None:
                continue
            if why.startswith("below"):
                added.add(self.grid[0] - STEP)
            elif why.startswith("above"):
                added.add(self.grid[-1] + STEP)
            else:
                for (x0, b0), (x1, b1) in zip(self.points(name), self.points(name)[1:]):
                    if b0 >= target > b1:
                        added.add(round((x0 + x1) / 2, 3))
                        break
        added -= set(self.grid)
        self.grid = sorted(set(self.grid) | added)
        return bool(added)


def centred(centre):
    return [round(centre + STEP * (i - (POINTS - 1) / 2), 3) for i in range(POINTS)]


def run_studies(pool, studies, frames, seed, target, log):
    for round_index in range(ROUNDS):
        jobs = []
        for index, study in enumerate(studies):
            jobs += [(index, job) for job in study.jobs(frames, seed)]
        if not jobs:
            break
        began = time.time()
        for done, (index, (config, es_n0, count, errors, notes)) in enumerate(
                pool.imap_unordered(run_indexed, jobs), 1):
            studies[index].add(es_n0, count, errors, notes)
            if done % 40 == 0:
                print(f"    {done} of {len(jobs)} jobs, {time.time() - began:.0f} s", flush=True)
        log(f"  round {round_index + 1}: {len(jobs)} jobs in {time.time() - began:.0f} s")
        if round_index == ROUNDS - 1 or not any([study.extend(target) for study in studies]):
            break


def run_indexed(job):
    index, work = job
    return index, run_job(work)


# report

def describe(config):
    antennas, channel, gran = config
    return f"{antennas} antenna{'s' if antennas > 1 else ''}, {CHANNEL_NAMES[channel]}, {GRAN_NAMES[gran]}"


def point_table(study, log):
    names = study.curve_names()
    labels = [f"fixed {n[1]}" if isinstance(n, tuple) else n for n in names]
    if study.name == "ideal":
        log(f"ideal: {study.config[0]} antenna{'s' if study.config[0] > 1 else ''}, "
            f"{CHANNEL_NAMES[study.config[1]]}, true channel and N0")
    else:
        log(f"{study.name}: {describe(study.config)}")
    log("  Es/N0 dB   frames" + "".join(f"  {label:>17s}" for label in labels) + "   clipped")
    for x in study.grid:
        entry = study.totals.get(x)
        if entry is None:
            continue
        row = f"  {x:8.2f} {entry['frames']:8d}"
        for name in names:
            errors = entry["errors"][name]
            row += f"  {errors:6d} {errors / entry['frames']:10.5f}"
        notes = entry["notes"]
        row += f"  {notes['clipped'] / notes['samples']:8.1e}"
        log(row)
    fixed = [n for n in names if isinstance(n, tuple)]
    if fixed:
        low, high = min(study.totals), max(study.totals)
        log("  saturated LLRs at the grid's lowest and highest point: "
            + ", ".join(f"{n[1]} {study.saturation(n[1], low):.1e} {study.saturation(n[1], high):.1e}"
                        for n in fixed))


def fmt(value):
    return "not bracketed" if value is None else f"{value:7.3f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cli", help="the engine model's command-line front end")
    parser.add_argument("--frames", type=int, default=2000, help="frames per Es/N0 point")
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check-frames", type=int, default=16,
                        help="frames per case of the check against CeqModel (24 cases)")
    parser.add_argument("--target", type=float, default=0.01)
    parser.add_argument("--limit", type=float, default=0.25, help="design target of the fixed-to-float gap, dB")
    parser.add_argument("--antennas", type=int, nargs="+", default=list(ANTENNAS), choices=ANTENNAS)
    parser.add_argument("--results", default=None, help="results file")
    args = parser.parse_args()
    if args.frames < 1 or args.workers < 1 or args.workers > 4:
        parser.error("--frames must be at least 1 and --workers 1 to 4")

    lines = []

    def log(text=""):
        print(text, flush=True)
        lines.append(text)

    began = time.time()
    bits, symbols = dmrs_table()
    response, phases = channel_table(args.seed)
    tables = {"bits": bits, "dmrs": symbols, "response": response,
              "scrambling": np.asarray(py3gpp.nrPRBS(N_ID, E), dtype=np.int64)}
    log(f"kpd_ceq accuracy: K {K}, E {E}, AL 4, CORESET of {CORESET_PRBS} PRBs and {CORESET_SYMBOLS} symbols, "
        f"{args.frames} frames a point, seed {args.seed}, {args.workers} workers")
    log(f"settings: W {WIDTH}, alpha {ALPHA}, NOISE_INIT the true sigma2, NOISE_FLOOR {FLOOR}, "
        f"unit-power RE = {SAMPLE_SCALE:.0f}, REG bundle {BUNDLE_WIDTH} RBs, 30 kHz")
    log(f"three-tap channel: delays {TAP_DELAYS_NS} ns, powers {TAP_POWERS_DB} dB, phases (rad) per antenna "
        + "; ".join(" ".join(f"{p:.3f}" for p in row) for row in phases))
    log(f"mean |h|^2 over the CORESET per antenna: "
        + " ".join(f"{v:.3f}" for v in (np.abs(response) ** 2).mean(axis=1)))

    check_lines, check_failed = check_model(tables, args.check_frames, args.seed)
    for line in check_lines:
        log(line)
    failed = check_failed
    passed = 0 if check_failed else 1

    cli = os.path.abspath(args.cli)
    with multiprocessing.Pool(args.workers, initializer=start_worker, initargs=(cli, tables)) as pool:
        # LLR_SCALE at 2 antennas, AWGN, both granularities, fixed chain only
        log("")
        log("LLR_SCALE sweep, fixed-point chain")
        sweep = [Study("sweep", (2, "awgn", g), ["fixed"], list(SCALE_GRID), centred(CENTRES[(2, "awgn", g)]))
                 for g in GRANULARITIES]
        run_studies(pool, sweep, args.frames, args.seed, args.target, log)
        mean_points = {}
        for study in sweep:
            point_table(study, log)
        log("  LLR_SCALE    " + "   ".join(f"{GRAN_NAMES[s.config[2]]:>17s}" for s in sweep) + "       mean")
        for scale in SCALE_GRID:
            values = [crossing(s.points(("fixed", scale)), args.target)[0] for s in sweep]
            mean_points[scale] = None if None in values else float(np.mean(values))
            log(f"  {scale:6d} 0x{scale:04x}" + "".join(f"   {fmt(v):>17s}" for v in values)
                + f"   {fmt(mean_points[scale])}")
        usable = {s: v for s, v in mean_points.items() if v is not None}
        if not usable:
            log("FAIL llr_scale_choice: no LLR_SCALE has both crossings bracketed")
            return 1
        chosen = min(usable, key=lambda s: (usable[s], s))
        log(f"chosen LLR_SCALE {chosen} (0x{chosen:04x}): least mean Es/N0 at {args.target:g} BLER "
            f"over the grid, {usable[chosen]:.3f} dB; reset value 0x{cm.LLR_SCALE_RESET:04x} gives "
            f"{fmt(mean_points.get(cm.LLR_SCALE_RESET))} dB")

        # every configuration, fixed and float on one grid, ideal on its own
        log("")
        log(f"Configurations at LLR_SCALE 0x{chosen:04x}")
        studies = []
        ideal = {}
        for antennas in args.antennas:
            for channel in CHANNELS:
                for gran in GRANULARITIES:
                    config = (antennas, channel, gran)
                    studies.append(Study("estimated", config, ["fixed", "float"], [chosen],
                                         centred(CENTRES[config])))
                ideal[(antennas, channel)] = Study("ideal", (antennas, channel, "bundle"), ["ideal"], [],
                                                   centred(IDEAL_CENTRES[(antennas, channel)]))
        run_studies(pool, studies + list(ideal.values()), args.frames, args.seed, args.target, log)

    for study in studies + list(ideal.values()):
        point_table(study, log)

    log("")
    log(f"Es/N0 per receive antenna (dB) at {args.target:g} BLER, {args.frames} frames a point")
    header = (f"  {'configuration':46s} {'ideal':>13s} {'float':>13s} {'fixed':>13s} "
              f"{'fixed-float':>12s} {'fixed-ideal':>12s}")
    log(header)
    summary = []
    for estimated in studies:
        fixed_point = crossing(estimated.points(("fixed", chosen)), args.target)[0]
        float_point = crossing(estimated.points("float"), args.target)[0]
        ideal_point = crossing(ideal[estimated.config[:2]].points("ideal"), args.target)[0]
        gap = None if fixed_point is None or float_point is None else fixed_point - float_point
        loss = None if fixed_point is None or ideal_point is None else fixed_point - ideal_point
        log(f"  {describe(estimated.config):46s} {fmt(ideal_point):>13s} {fmt(float_point):>13s} "
            f"{fmt(fixed_point):>13s} {fmt(gap):>12s} {fmt(loss):>12s}")
        summary.append((estimated.config, gap))
    for config, gap in summary:
        name = f"ceq_accuracy_{config[0]}ant_{config[1]}_{config[2]}"
        if gap is None:
            failed += 1
            log(f"FAIL {name}: a {args.target:g} BLER point is not bracketed")
        elif gap <= args.limit:
            passed += 1
            log(f"PASS {name}: fixed-to-float gap {gap:.3f} dB within {args.limit} dB")
        else:
            failed += 1
            log(f"FAIL {name}: fixed-to-float gap {gap:.3f} dB over {args.limit} dB")
    log(f"run time {time.time() - began:.0f} s with {args.workers} workers")
    log(f"{passed} passed, {failed} failed")

    if args.results:
        os.makedirs(os.path.dirname(os.path.abspath(args.results)), exist_ok=True)
        with open(args.results, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
