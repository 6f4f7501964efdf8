#!/usr/bin/env python3
"""Build a top-level test case (APB writes, ticks, LLR beats, expected DCIs) from a scenario."""

import argparse
import json
import math
import os
import sys

import numpy as np
import py3gpp
from py3gpp import helper

# register and RAM addresses (interface.rst, register map)
ADDR_CTRL = 0x0008
ADDR_CELL_CFG = 0x0010
ADDR_COMMIT = 0x0020
ADDR_M_MAX = 0x0030
ADDR_C_MAX = 0x0040
ADDR_N_CAP = 0x0050
ADDR_N_CELLS = 0x0060
ADDR_IRQ_STATUS = 0x0080
ADDR_IRQ_ENABLE = 0x0084
ADDR_RESULT_LEVEL = 0x0088
ADDR_ERR_COUNT = 0x00C0
ADDR_SHADOW = 0x1000

WORD_BWP = 0x00
WORD_CELL = 0x04
WORD_SIZE = 0x08
WORD_RNTI = 0x10
WORD_CORESET = 0x20
WORD_SET = 0x68

NPRB = 275
REG_RES = 9
AL_LIST = [1, 2, 4, 8, 16]
BUNDLE_CODES = {2: 0, 3: 1, 6: 2}
HASH_A = [39827, 39829, 39839]
HASH_D = 65537
RNTI_TYPES = {"c": 0, "mcs-c": 1, "cs": 2, "tc": 3, "si": 4, "p": 5, "ra": 6, "group": 7}
CAUSES = ["TICK_OVERRUN", "OCCASION_OVERFLOW", "OCCASION_CROSSING", "CSS_OVER_LIMIT", "OVERBOOK_SCELL",
          "SIZE_BUDGET", "K_GT_E", "CFG_GEOMETRY", "INPUT_SHORT", "INPUT_UNPLANNED", "INPUT_FRAMING",
          "OVERBOOK_PCELL"]
M_MAX_RESET = [44, 36, 22, 20]


class ScenarioError(Exception):
    pass


def as_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def rnti_type(value):
    if isinstance(value, str) and value.lower() in RNTI_TYPES:
        return RNTI_TYPES[value.lower()]
    return as_int(value)


# ---------------------------------------------------------------------------
# Polar chain, TS 38.212 sections 5.3.1, 5.4.1 and 7.3

SUBBLOCK_PATTERN = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]


def reliability_order(code_length):
    # positions below N, least reliable first
    frozen, info = helper.generate_5g_ranking(0, code_length, sort=False)
    order = list(frozen) + list(info)
    assert len(order) == code_length
    return [int(x) for x in order]


def code_log_length(k, e):
    ceil_log_e = math.ceil(math.log2(e))
    if e <= (9 / 8) * 2 ** (ceil_log_e - 1) and 16 * k < 9 * e:
        n1 = ceil_log_e - 1
    else:
        n1 = ceil_log_e
    n2 = math.ceil(math.log2(8 * k))
    return max(min(n1, n2, 9), 5)


def subblock_index(n, code_length):
    return SUBBLOCK_PATTERN[(32 * n) // code_length] * (code_length // 32) + n % (code_length // 32)


def rate_mode(k, e, code_length):
    if e >= code_length:
        return "repetition"
    if 16 * k <= 7 * e:
        return "puncturing"
    return "shortening"


def info_positions(k, e, code_length):
    """Information set with the rate-matching frozen positions of TS 38.212 5.3.1.2."""
    mode = rate_mode(k, e, code_length)
    removed = set()
    if mode == "puncturing":
        for n in range(code_length - e):
            removed.add(subblock_index(n, code_length))
        if 4 * e >= 3 * code_length:
            count = math.ceil(3 * code_length / 4 - e / 2)
        else:
            count = math.ceil(9 * code_length / 16 - e / 4)
        removed.update(range(count))
    elif mode == "shortening":
        for n in range(e, code_length):
            removed.add(subblock_index(n, code_length))
    order = [x for x in reliability_order(code_length) if x not in removed]
    if len(order) < k:
        raise ScenarioError(f"K={k} does not fit E={e}")
    return sorted(order[-k:])


def polar_transform(u):
    x = np.array(u, dtype=np.int64) & 1
    step = 1
    while step < len(x):
        for start in range(0, len(x), 2 * step):
            x[start:start + step] ^= x[start + step:start + 2 * step]
        step *= 2
    return x


def polar_encode(bits, e):
    k = len(bits)
    code_length = 1 << code_log_length(k, e)
    u = np.zeros(code_length, dtype=np.int64)
    u[info_positions(k, e, code_length)] = bits
    return polar_transform(u), code_length


def bit_select(y, e, code_length, k):
    if e >= code_length:
        return np.array([y[i % code_length] for i in range(e)])
    if rate_mode(k, e, code_length) == "puncturing":
        return y[code_length - e:].copy()
    return y[:e].copy()


def dci_bits(payload, rnti):
    """Payload a_0..a_(A-1) to the interleaved polar input c' (TS 38.212 7.3.2, 7.3.3)."""
    a = list(payload)
    while len(a) < 12:
        a.append(0)
    crc_input = np.array([1] * 24 + a, dtype=np.int64)
    coded = py3gpp.nrCRCEncode(crc_input, "24C").flatten()
    parity = [int(x) for x in coded[-24:]]
    for i in range(16):
        parity[8 + i] ^= (rnti >> (15 - i)) & 1
    c = np.array(a + parity, dtype=np.int64)
    order = helper.polar_precode_interleave(len(c))
    return c[order]


def encode_dci(payload, rnti, e):
    interleaved = dci_bits(payload, rnti)
    k = len(interleaved)
    codeword, code_length = polar_encode(interleaved, e)
    y = np.array([codeword[subblock_index(n, code_length)] for n in range(code_length)])
    if e >= code_length:
        coded = np.array([y[i % code_length] for i in range(e)])
    elif 16 * k <= 7 * e:
        coded = y[code_length - e:]
    else:
        coded = y[:e]
    return coded.astype(np.int64), k, code_length


def check_against_py3gpp(rng):
    """Encoder and rate matching against py3gpp where its plain information set applies."""
    failures = []
    for k, e in [(36, 108), (36, 216), (60, 432), (100, 864), (164, 1728), (164, 864), (44, 1728)]:
        bits = rng.integers(0, 2, k)
        code_length = 1 << code_log_length(k, e)
        if e < code_length:
            continue
        ours, _ = polar_encode(bits, e)
        theirs = py3gpp.nrPolarEncode(bits, e, nmax=int(math.log2(code_length)), iil=False)
        if not np.array_equal(ours, np.array(theirs) & 1):
            failures.append(f"encoder K={k} E={e}")
        rm_module = sys.modules["py3gpp.nrRateMatchPolar"]
        matched = rm_module.nrRateMatchPolar(np.array(ours), k, e)
        mine = bit_select(np.array([ours[subblock_index(n, code_length)] for n in range(code_length)]),
                          e, code_length, k)
        if not np.array_equal(mine, matched):
            failures.append(f"rate match K={k} E={e}")
    return failures


# ---------------------------------------------------------------------------
# Self-check decoder: rate recovery and successive cancellation, noiseless only


def sc_decode(llrs, frozen):
    code_length = len(llrs)
    decisions = np.zeros(code_length, dtype=np.int64)

    def node(alpha, first):
        size = len(alpha)
        if size == 1:
            bit = 0 if (frozen[first] or alpha[0] >= 0) else 1
            decisions[first] = bit
            return np.array([bit])
        half = size // 2
        a, b = alpha[:half], alpha[half:]
        left = np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
        left[(a == 0) | (b == 0)] = 0
        beta_left = node(left, first)
        right = b + (1 - 2 * beta_left) * a
        beta_right = node(right, first + half)
        return np.concatenate([beta_left ^ beta_right, beta_right])

    node(np.array(llrs, dtype=np.float64), 0)
    return decisions


def self_check_decode(llrs, k, rnti, size):
    e = len(llrs)
    code_length = 1 << code_log_length(k, e)
    y = np.zeros(code_length)
    mode = rate_mode(k, e, code_length)
    if mode == "repetition":
        for i, value in enumerate(llrs):
            y[i % code_length] += value
    elif mode == "puncturing":
        y[code_length - e:] = llrs
    else:
        y[:e] = llrs
        y[e:] = 1e6
    channel = np.zeros(code_length)
    for n in range(code_length):
        channel[subblock_index(n, code_length)] = y[n]
    info = info_positions(k, e, code_length)
    frozen = np.ones(code_length, dtype=bool)
    frozen[info] = False
    u = sc_decode(channel, frozen)
    interleaved = u[info]
    order = helper.polar_precode_interleave(k)
    c = np.zeros(k, dtype=np.int64)
    c[order] = interleaved
    a = [int(x) for x in c[:k - 24]]
    check = dci_bits(a[:size], rnti)
    return np.array_equal(check, interleaved) and all(x == 0 for x in a[size:]), a[:size]


# ---------------------------------------------------------------------------
# Configuration


class Coreset:
    def __init__(self, spec, cell_id):
        self.index = as_int(spec["index"])
        self.bitmap = as_int(spec.get("bitmap", 1))
        self.offset = as_int(spec.get("offset", 0))
        self.duration = as_int(spec.get("duration", 1))
        self.interleaved = bool(spec.get("interleaved", False))
        self.bundle = as_int(spec.get("bundle", 6))
        self.ilv_size = as_int(spec.get("ilv_size", 2))
        self.shift = as_int(spec.get("shift", 0))
        self.qcl = spec.get("qcl")
        self.dmrs_id = spec.get("dmrs_id")
        self.hash_a = as_int(spec.get("hash_a", HASH_A[self.index % 3]))
        self.seed = as_int(spec.get("seed", 1))
        self.hash_d = as_int(spec.get("hash_d", HASH_D))
        self.valid = bool(spec.get("valid", True))
        self.n_id = as_int(self.dmrs_id) if self.dmrs_id is not None else cell_id
        self.groups = [g for g in range(45) if (self.bitmap >> g) & 1]
        self.n_rb = 6 * len(self.groups)
        self.n_reg = self.n_rb * self.duration
        self.n_cce = self.n_reg // 6

    def words(self):
        w0 = self.bitmap & 0xFFFFFFFF
        w1 = ((self.bitmap >> 32) & 0x1FFF) | (self.offset << 16) | (self.duration << 26)
        w1 |= (int(self.interleaved) << 28) | (int(self.valid) << 31)
        w2 = BUNDLE_CODES[self.bundle] | (BUNDLE_CODES[self.ilv_size] << 2) | (self.shift << 8)
        if self.qcl is not None:
            w2 |= (as_int(self.qcl) << 20) | (1 << 23)
        w3 = 0 if self.dmrs_id is None else (as_int(self.dmrs_id) & 0xFFFF) | (1 << 16)
        w4 = (self.hash_a & 0xFFFF) | ((self.seed & 0xFFFF) << 16)
        w5 = self.hash_d & 0x1FFFF
        return [w0, w1, w2, w3, w4, w5]

    def prb_of_rb(self, rb):
        return self.offset + 6 * self.groups[rb // 6] + rb % 6

    def bundle_size(self):
        return self.bundle if self.interleaved else 6

    def cce_regs(self, cce):
        """(symbol offset, PRB) of the six REGs of a CCE (TS 38.211 7.3.2.2)."""
        bundle = self.bundle_size()
        bundles = self.n_reg // bundle
        width = bundle // self.duration
        regs = []
        for k in range(6 // bundle):
            x = 6 * cce // bundle + k
            if self.interleaved:
                rows = self.ilv_size
                columns = self.n_reg // (bundle * rows)
                c, r = divmod(x, rows)
                f = (r * columns + c + self.shift) % bundles
            else:
                f = x
            for rb in range(f * width, f * width + width):
                for symbol in range(self.duration):
                    regs.append((symbol, self.prb_of_rb(rb)))
        return regs

    def usable(self):
        if not self.valid or not self.groups or self.duration == 0 or self.duration > 3:
            return False
        if self.offset + 6 * self.groups[-1] + 5 > 274:
            return False
        if self.interleaved:
            allowed = (3, 6) if self.duration == 3 else (2, 6)
            if self.bundle not in allowed:
                return False
            if self.n_reg % (self.bundle * self.ilv_size):
                return False
        return True


class SearchSet:
    def __init__(self, spec):
        self.index = as_int(spec["index"])
        self.period = as_int(spec.get("period", 1))
        self.offset = as_int(spec.get("offset", 0))
        self.coreset = as_int(spec.get("coreset", 0))
        self.css = bool(spec.get("css", False))
        self.enable = bool(spec.get("enable", True))
        self.duration = as_int(spec.get("duration", 1))
        self.symbols = [as_int(s) for s in spec.get("symbols", [0])]
        self.size_mask = as_int(spec.get("size_mask", 1))
        self.candidates = [as_int(m) for m in spec.get("candidates", [0, 0, 0, 0, 0])]
        self.rnti_mask = as_int(spec.get("rnti_mask", 1))

    def words(self):
        bitmap = sum(1 << s for s in self.symbols)
        w0 = self.period | (self.offset << 12) | (self.coreset << 24) | (int(self.css) << 28)
        w0 |= int(self.enable) << 31
        w1 = self.duration | (bitmap << 12) | (self.size_mask << 26)
        w2 = self.rnti_mask << 20
        for level, count in enumerate(self.candidates):
            w2 |= count << (4 * level)
        return [w0, w1, w2]


class Cell:
    def __init__(self, spec):
        self.cell = as_int(spec["cell"])
        self.cell_id = as_int(spec.get("cell_id", 0))
        self.enable = bool(spec.get("enable", True))
        self.primary = bool(spec.get("primary", self.cell == 0))
        self.band = as_int(spec.get("band", self.cell))
        self.bwps = {as_int(b["bwp"]): as_int(b.get("mu", 1)) for b in spec.get("bwps", [{"bwp": 0}])}
        self.sizes = [(as_int(s.get("a", 0)), as_int(s.get("class", 0)), as_int(s.get("rnti_mask", 1)))
                      for s in spec.get("sizes", [])]
        self.rntis = [(as_int(r["value"]), rnti_type(r.get("type", 0)), bool(r.get("valid", True)))
                      for r in spec.get("rntis", [])]
        self.coresets = {}
        for c in spec.get("coresets", []):
            coreset = Coreset(c, self.cell_id)
            self.coresets[coreset.index] = coreset
        self.sets = {}
        for s in spec.get("sets", []):
            search_set = SearchSet(s)
            self.sets[search_set.index] = search_set
        self.raw = {as_int(k): as_int(v) for k, v in spec.get("words", {}).items()}

    def words(self):
        words = [0] * 256
        for bwp, mu in self.bwps.items():
            words[WORD_BWP + bwp] = mu | (1 << 31)
        words[WORD_CELL] = self.cell_id
        for s, (a, cls, mask) in enumerate(self.sizes):
            words[WORD_SIZE + s] = a | (cls << 8) | (mask << 16)
        for r, (value, kind, valid) in enumerate(self.rntis):
            words[WORD_RNTI + r] = value | (kind << 16) | (int(valid) << 31)
        for k, coreset in self.coresets.items():
            words[WORD_CORESET + 6 * k:WORD_CORESET + 6 * k + 6] = coreset.words()
        for s, search_set in self.sets.items():
            words[WORD_SET + 3 * s:WORD_SET + 3 * s + 3] = search_set.words()
        for w, value in self.raw.items():
            words[w] = value
        return words

    def scrambling_crnti(self):
        for value, kind, valid in self.rntis:
            if valid and kind == 0:
                return value
        return 0

    def monitored(self, bwp, frame, slot):
        """Local set indices monitored in this slot, in priority order, with their CORESETs."""
        if bwp not in self.bwps:
            return []
        mu = self.bwps[bwp]
        n_abs = frame * 10 * (1 << mu) + slot
        wrap = 10240 * (1 << mu)
        result = []
        for css_pass in (True, False):
            for local in range(10):
                search_set = self.sets.get(10 * bwp + local)
                if search_set is None or not search_set.enable or search_set.css != css_pass:
                    continue
                coreset = self.coresets.get(3 * bwp + search_set.coreset)
                if coreset is None or not coreset.usable() or search_set.period == 0:
                    continue
                if ((n_abs - search_set.offset) % wrap) % search_set.period < search_set.duration:
                    result.append((search_set, coreset))
        return result


def hash_y(coreset, slot):
    y = coreset.seed
    for _ in range(slot + 1):
        y = (coreset.hash_a * y) % coreset.hash_d
    return y


def candidate_cce(coreset, search_set, level, m, slot):
    count = search_set.candidates[AL_LIST.index(level)]
    y = 0 if search_set.css else hash_y(coreset, slot)
    n_cce = coreset.n_cce
    return level * ((y + (m * n_cce) // (level * count)) % (n_cce // level))


# ---------------------------------------------------------------------------
# Case construction


def quantize(values, scale):
    return np.clip(np.round(values * scale), -31, 31).astype(np.int64)


def build_case(scenario, seed_override=None):
    seed = seed_override if seed_override is not None else as_int(scenario.get("seed", 1))
    rng = np.random.default_rng(seed)
    cells = {}
    for spec in scenario["cells"]:
        cell = Cell(spec)
        cells[cell.cell] = cell
    lines = [f"case {scenario['name']}", f"seed {seed}"]
    harness = scenario.get("harness", {})
    for key in sorted(harness):
        lines.append(f"option {key} {harness[key]}")
    checks = []
    shadow = dict(cells)
    active = dict(cells)
    pending = set(cells)
    m_max = list(M_MAX_RESET)
    for m, value in enumerate(scenario.get("registers", {}).get("m_max", [])):
        m_max[m] = as_int(value)

    def configure():
        lines.append("apb r 0000 4b504443")
        lines.append("apb r 0004 01000000")
        registers = scenario.get("registers", {})
        for m, value in enumerate(registers.get("m_max", [])):
            lines.append(f"apb w {ADDR_M_MAX + 4 * m:04x} {as_int(value):08x}")
        for m, value in enumerate(registers.get("c_max", [])):
            lines.append(f"apb w {ADDR_C_MAX + 4 * m:04x} {as_int(value):08x}")
        if "n_cap" in registers:
            lines.append(f"apb w {ADDR_N_CAP:04x} {as_int(registers['n_cap']):08x}")
        for m, value in enumerate(registers.get("n_cells", [])):
            lines.append(f"apb w {ADDR_N_CELLS + 4 * m:04x} {as_int(value):08x}")
        lines.append(f"apb w {ADDR_IRQ_ENABLE:04x} {as_int(registers.get('irq_enable', 0x10FFF)):08x}")
        commit = 0
        for c, cell in sorted(cells.items()):
            for w, value in enumerate(cell.words()):
                lines.append(f"apb w {ADDR_SHADOW + 4 * (256 * c + w):04x} {value:08x}")
            config = int(cell.enable) | (int(cell.primary) << 1) | (cell.band << 4)
            lines.append(f"apb w {ADDR_CELL_CFG + 4 * c:04x} {config:08x}")
            commit |= 1 << c
        lines.append(f"apb w {ADDR_COMMIT:04x} {commit:08x}")
        lines.append(f"apb w {ADDR_CTRL:04x} 00000001")
        shadow.update(cells)
        pending.update(cells)

    def reconfigure(event):
        """New cell specs to the shadow bank, written word by word where they differ."""
        mask = 0
        for spec in event["cells"]:
            cell = Cell(spec)
            old = shadow[cell.cell].words()
            for w, value in enumerate(cell.words()):
                if value != old[w]:
                    lines.append(f"apb w {ADDR_SHADOW + 4 * (256 * cell.cell + w):04x} {value:08x}")
            shadow[cell.cell] = cell
            mask |= 1 << cell.cell
        if event.get("commit", True):
            lines.append(f"apb w {ADDR_COMMIT:04x} {mask:08x}")
            pending.update(c for c in range(4) if (mask >> c) & 1)
        return mask

    configure()
    expected_count = 0
    repeated = [0]
    # beats of a slot that follow the next slot's tick, ahead of that slot's own beats
    deferred = []

    def events(kind_list):
        for event in kind_list:
            if event["kind"] == "config":
                reconfigure(event)
            elif event["kind"] == "errors" and "INPUT_UNPLANNED" in event.get("expect", {}) \
                    and event["expect"]["INPUT_UNPLANNED"] == "repeated":
                # every beat of a repeated slot is dropped as unplanned
                fixed = dict(event, expect=dict(event["expect"], INPUT_UNPLANNED=repeated[0]))
                lines.append(event_line(fixed, configure, lines, beats_of))
            else:
                lines.append(event_line(event, configure, lines, beats_of))

    def beats_of(event):
        data = as_int(event.get("data", 0))
        tuser = (as_int(event["cell"]) | (as_int(event["slot"]) << 2) | (as_int(event["symbol"]) << 9)
                 | (as_int(event["prb"]) << 13) | (as_int(event.get("re", 0)) << 22)
                 | (as_int(event.get("nre", 8)) << 26))
        return f"beat {tuser:08x} {data:024x} {int(bool(event.get('last', False)))}"

    for slot_index, slot_spec in enumerate(scenario["slots"]):
        events(slot_spec.get("before", []))
        ticks = slot_spec["ticks"]
        mask = 0
        fields = {}
        for tick in ticks:
            c = as_int(tick["cell"])
            mask |= 1 << c
            fields[c] = (as_int(tick.get("frame", 0)), as_int(tick["slot"]), as_int(tick.get("bwp", 0)))
        tick_fields = " ".join(f"{c} {f} {s} {b}" for c, (f, s, b) in sorted(fields.items()))
        if "commit_delay" in slot_spec:
            # The COMMIT write completes two cycles after it starts, and the tick comes
            # delay + 1 cycles after, so a delay of 2 or more puts the write in this copy.
            delay = as_int(slot_spec["commit_delay"])
            commit = as_int(slot_spec.get("commit_cells", mask))
            lines.append(f"tickd {delay} {mask:x} {tick_fields}")
            lines.append(f"apb w {ADDR_COMMIT:04x} {commit:08x}")
            late = {c for c in range(4) if (commit >> c) & 1}
            if delay >= 2:
                pending.update(late)
                late = set()
        elif "tick_skew" in slot_spec:
            lines.extend(skewed_ticks(fields, slot_spec["tick_skew"]))
            late = set()
        else:
            lines.append(f"tick {mask:x} {tick_fields}")
            late = set()
        for c in fields:
            if c in pending and c not in late:
                active[c] = shadow[c]
            pending.discard(c)
        pending.update(late)
        lines.append(f"gap {as_int(slot_spec.get('tick_gap', 200))}")
        beats_by_cell = {}
        interrupted = slot_spec.get("interrupted", False) or \
            any(e["kind"] in ("rst", "dp_reset") for e in slot_spec.get("after", []))
        silent = set(as_int(c) for c in slot_spec.get("silent_cells", []))
        for c, (frame, slot, bwp) in sorted(fields.items()):
            cell = active[c]
            grid, dcis = slot_grid(cell, bwp, frame, slot, slot_spec, rng, checks, interrupted, m_max)
            if slot_spec.get("omit_beats", False) or c in silent:
                continue
            beats_by_cell[c] = make_beats(c, slot, grid, slot_spec, rng)
            for dci in dcis:
                lines.append(dci)
                expected_count += 1
        beats = list(interleave(beats_by_cell, slot_spec.get("interleave_cells", False), rng))
        if slot_spec.get("defer_beats", False):
            deferred += beats
            beats = []
        else:
            beats = deferred + beats
            deferred = []
        if slot_spec.get("async_beats", False):
            lines.append("async")
        lines.extend(beats)
        for _ in range(as_int(slot_spec.get("repeat_beats", 0))):
            lines.append(f"gap {as_int(slot_spec.get('repeat_gap', 50))}")
            lines.extend(b for b in beats if b.startswith("beat"))
            repeated[0] += sum(1 for b in beats if b.startswith("beat"))
        # Counter reads wait for the drain, because pass 2 raises its causes only
        # when it ends. Without a drain they stay where the scenario puts them.
        after = slot_spec.get("after", [])
        drained = slot_spec.get("drain", 1) is not False
        counters = ("errors", "plan_errors")
        events([e for e in after if not (drained and e["kind"] in counters)])
        if drained:
            lines.append(f"drain {as_int(slot_spec.get('drain', 1))}")
            events([e for e in after if e["kind"] in counters])
    lines.append("end")
    return [x for x in lines if x is not None], checks, expected_count


def apb_flags(event):
    flags = ""
    if "mask" in event:
        flags += f" mask={as_int(event['mask']):08x}"
    if "strb" in event:
        flags += f" strb={as_int(event['strb']):x}"
    if event.get("error", False):
        flags += " err"
    if event.get("check", False):
        flags += " check"
    return flags


def event_line(event, configure, lines, beats_of):
    kind = event["kind"]
    check = " check" if event.get("check", False) else ""
    if kind == "gap":
        return f"gap {as_int(event['cycles'])}"
    if kind == "rst":
        lines.append(f"rst {as_int(event.get('cycles', 8))}{check}")
        for access in event.get("first", []):
            lines.append(event_line(access, configure, lines, beats_of))
        configure()
        return None
    if kind == "dp_reset":
        return f"dp_reset {as_int(event.get('cycles', 8))}{check}"
    if kind in ("apb", "write"):
        return f"apb w {as_int(event['addr']):04x} {as_int(event['data']):08x}{apb_flags(event)}"
    if kind == "read":
        return f"apb r {as_int(event['addr']):04x} {as_int(event.get('data', 0)):08x}{apb_flags(event)}"
    if kind == "level":
        return f"apb r {ADDR_RESULT_LEVEL:04x} {as_int(event['data']):08x} level"
    if kind == "dci_hold":
        return f"dci_hold {as_int(event.get('beats', 0))}"
    if kind == "dci_release":
        return "dci_release"
    if kind == "beats":
        # stray beats that the next events do not wait for
        lines.append("async")
        for beat in event["beats"]:
            lines.append(beats_of(beat))
        return None
    if kind == "plan_errors":
        return plan_error_reads(event)
    if kind == "errors":
        # ERR_COUNT and IRQ_STATUS: the model adds the plan causes and INPUT_SHORT,
        # the scenario gives the others as the specification derives them
        expect = {CAUSES.index(name): as_int(count) for name, count in event.get("expect", {}).items()}
        bits = sum(1 << i for i, count in expect.items() if count)
        for i in range(len(CAUSES)):
            lines.append(f"apb r {ADDR_ERR_COUNT + 4 * i:04x} {expect.get(i, 0):08x} cause={i}")
        lines.append(f"apb r {ADDR_IRQ_STATUS:04x} {bits:08x} mask=00000fff causes")
        if event.get("clear", True):
            lines.append(f"apb w {ADDR_IRQ_STATUS:04x} 00010fff")
            for i in range(len(CAUSES)):
                lines.append(f"apb w {ADDR_ERR_COUNT + 4 * i:04x} 00000000")
        return None
    raise ScenarioError(f"unknown event {kind}")


def overwritten(expected, index):
    """An earlier DCI whose REGs a later one overwrote need not be found."""
    if index is None:
        return
    fields = expected[index].split(" ")
    fields[10] = "0"
    expected[index] = " ".join(fields)


def skewed_ticks(fields, skew):
    """Tick lines of cells that tick in different cycles, the earliest first."""
    delays = {c: as_int(skew.get(str(c), 0)) for c in fields}
    lines = []
    elapsed = 0
    for delay in sorted(set(delays.values())):
        group = sorted(c for c in fields if delays[c] == delay)
        if delay > elapsed:
            lines.append(f"gap {delay - elapsed}")
            elapsed = delay
        mask = sum(1 << c for c in group)
        lines.append(f"tick {mask:x} " + " ".join(f"{c} {f} {s} {b}" for c in group for f, s, b in [fields[c]]))
    return lines


# causes that the model itself accounts for: the plan causes and INPUT_SHORT
MODEL_CAUSES = ["OCCASION_OVERFLOW", "OCCASION_CROSSING", "CSS_OVER_LIMIT", "OVERBOOK_SCELL", "SIZE_BUDGET",
                "K_GT_E", "CFG_GEOMETRY", "INPUT_SHORT", "OVERBOOK_PCELL"]


def plan_error_reads(event):
    """ERR_COUNT and IRQ_STATUS of the model's causes only, then every counter cleared."""
    lines = []
    mask = 0
    for name in MODEL_CAUSES:
        i = CAUSES.index(name)
        mask |= 1 << i
        lines.append(f"apb r {ADDR_ERR_COUNT + 4 * i:04x} 00000000 cause={i}")
    lines.append(f"apb r {ADDR_IRQ_STATUS:04x} 00000000 mask={mask:08x} causes")
    if not event.get("read", True):
        # a reset cut the plan short, so only the clear is in step with the model
        lines = []
    lines.append(f"apb w {ADDR_IRQ_STATUS:04x} 00010fff")
    for i in range(len(CAUSES)):
        lines.append(f"apb w {ADDR_ERR_COUNT + 4 * i:04x} 00000000")
    return "\n".join(lines)


def slot_grid(cell, bwp, frame, slot, slot_spec, rng, checks, interrupted=False, m_limits=None):
    """LLRs of every REG to send, keyed by (symbol, PRB), and the expected DCI lines."""
    monitored = cell.monitored(bwp, frame, slot)
    grid = {}

    # the generator does not drop sets, so a scenario must stay inside the blind-decode limit
    decodes = 0
    for search_set, coreset in monitored:
        sizes = sum(1 for s in range(len(cell.sizes)) if (search_set.size_mask >> s) & 1)
        counts = sum(m for i, m in enumerate(search_set.candidates) if AL_LIST[i] <= coreset.n_cce)
        decodes += len(search_set.symbols) * counts * sizes
    m_max = (m_limits or M_MAX_RESET)[min(cell.bwps[bwp], 3)]
    if decodes > m_max and not slot_spec.get("allow_drops", False):
        raise ScenarioError(f"cell {cell.cell} slot {slot} plans up to {decodes} decodes, above M_MAX {m_max}")
    noise_amplitude = as_int(slot_spec.get("noise_llr", 31))

    def noise_reg():
        return rng.integers(-noise_amplitude, noise_amplitude + 1, 18)

    # every REG of every monitored occasion
    for search_set, coreset in monitored:
        for first in search_set.symbols:
            if first + coreset.duration > 14:
                continue
            for symbol in range(first, first + coreset.duration):
                for rb in range(coreset.n_rb):
                    key = (symbol, coreset.prb_of_rb(rb))
                    if key not in grid:
                        grid[key] = noise_reg()
    for extra in slot_spec.get("noise_regs", []):
        key = (as_int(extra["symbol"]), as_int(extra["prb"]))
        grid[key] = noise_reg()
    if slot_spec.get("zero_fill", False):
        for key in grid:
            grid[key] = np.zeros(18, dtype=np.int64)

    snr_db = slot_spec.get("snr_db")
    used = {}
    expected = []
    for dci in slot_spec.get("dcis", []):
        if as_int(dci.get("cell", 0)) != cell.cell:
            continue
        set_index = 10 * bwp + as_int(dci["set"])
        pairs = [(s, c) for s, c in monitored if s.index == set_index]
        if not pairs:
            raise ScenarioError(f"set {set_index} not monitored in slot {slot} of cell {cell.cell}")
        search_set, coreset = pairs[0]
        level = as_int(dci["al"])
        first_symbol = as_int(dci.get("symbol", search_set.symbols[0]))
        if "cce" in dci:
            cce = as_int(dci["cce"])
        else:
            cce = candidate_cce(coreset, search_set, level, as_int(dci.get("candidate", 0)), slot)
        size_index = as_int(dci.get("size", 0))
        size = cell.sizes[size_index][0]
        rnti = as_int(dci["rnti"])
        kind = None
        for value, t, valid in cell.rntis:
            if valid and value == rnti:
                kind = t
                break
        if kind is None:
            kind = rnti_type(dci.get("rnti_type", 0))
        payload = dci.get("payload", "random")
        if payload == "random":
            bits = [int(x) for x in rng.integers(0, 2, size)]
        else:
            value = as_int(payload)
            bits = [(value >> i) & 1 for i in range(size)]
        e = 108 * level
        coded, k, code_length = encode_dci(bits, rnti, e)
        scrambled = (not search_set.css) and coreset.dmrs_id is not None
        n_rnti = cell.scrambling_crnti() if scrambled else 0
        c_init = (n_rnti * 65536 + coreset.n_id) % (1 << 31)
        gold = np.array(py3gpp.nrPRBS(c_init, e)).astype(np.int64)
        scrambled_bits = coded ^ gold

        # QPSK and the demapper's LLRs
        symbols = ((1 - 2 * scrambled_bits[0::2]) + 1j * (1 - 2 * scrambled_bits[1::2])) / math.sqrt(2)
        llr_scale = float(slot_spec.get("llr_scale", 20))
        dci_snr = dci.get("snr_db", snr_db)
        if dci_snr is not None:
            sigma = math.sqrt(10 ** (-float(dci_snr) / 10) / 2)
            symbols = symbols + sigma * (rng.standard_normal(len(symbols)) + 1j * rng.standard_normal(len(symbols)))
        llrs = np.empty(e)
        llrs[0::2] = symbols.real * math.sqrt(2)
        llrs[1::2] = symbols.imag * math.sqrt(2)
        quantized = quantize(llrs, llr_scale)

        # PDCCH order: symbol, then PRB
        regs = []
        for j in range(cce, cce + level):
            regs.extend(coreset.cce_regs(j))
        regs = sorted((first_symbol + s, prb) for s, prb in regs)
        for index, key in enumerate(regs):
            if key in used:
                if not dci.get("overlap", False):
                    raise ScenarioError(f"REG {key} used twice in slot {slot}")
                overwritten(expected, used[key])
            used[key] = len(expected) if dci.get("truth", "auto") != "none" else None
            grid[key] = quantized[18 * index:18 * index + 18]
        if dci_snr is None:
            ok, decoded = self_check_decode(quantized.astype(np.float64) * (1 - 2 * gold), k, rnti, size)
            checks.append((f"cell {cell.cell} slot {slot} cce {cce} al {level}", ok and decoded == bits))
        value = sum(b << i for i, b in enumerate(bits))
        # 1: must be found, 2: may be lost to a reset, 0: noisy
        noiseless = 0 if dci_snr is not None else (2 if interrupted else 1)
        if dci.get("truth", "auto") == "optional":
            noiseless = 0
        if "report_set" in dci:
            set_index = 10 * bwp + as_int(dci["report_set"])
        if dci.get("truth", "auto") == "none":
            continue
        expected.append(f"dci {cell.cell} {as_int(frame)} {slot} {first_symbol} {set_index} "
                        f"{AL_LIST.index(level)} {cce} {kind} {size} {noiseless} {value:x}")
    return grid, expected


def make_beats(cell, slot, grid, slot_spec, rng):
    """Beats of one cell, symbol by symbol, REGs ascending, up to eight REs a beat."""
    max_res = as_int(slot_spec.get("beat_res", 8))
    random_split = bool(slot_spec.get("random_split", False))
    shuffle = bool(slot_spec.get("shuffle_regs", False))
    # REGs lost on the way: "omit" sends nothing, "framing" leaves out RE 0
    lost = {(as_int(x["symbol"]), as_int(x["prb"])): x.get("how", "omit")
            for x in slot_spec.get("lost_regs", []) if as_int(x.get("cell", 0)) == cell}
    gaps = {as_int(k): as_int(v) for k, v in slot_spec.get("symbol_gaps", {}).items()}
    # a pause halfway through a symbol keeps its window open for that long
    pauses = {as_int(k): as_int(v) for k, v in slot_spec.get("symbol_pauses", {}).items()}
    open_symbols = set(as_int(x) for x in slot_spec.get("no_tlast", []))
    skipped = set(as_int(x["symbol"]) for x in slot_spec.get("skip_symbols", []) if as_int(x["cell"]) == cell)
    beats = []
    for symbol in sorted({s for s, _ in grid} - skipped):
        prbs = sorted(p for s, p in grid if s == symbol)
        if shuffle:
            prbs = [prbs[i] for i in rng.permutation(len(prbs))]
        stream = []
        for prb in prbs:
            llrs = grid[(symbol, prb)]
            how = lost.get((symbol, prb))
            if how == "omit":
                continue
            for re in range(1 if how == "framing" else 0, REG_RES):
                stream.append((prb, re, int(llrs[2 * re]), int(llrs[2 * re + 1])))
        if symbol in gaps:
            beats.append(["gap", gaps[symbol], 0])
        position = 0
        symbol_beats = []
        while position < len(stream):
            limit = int(rng.integers(1, max_res + 1)) if random_split else max_res
            first_prb, first_re = stream[position][0], stream[position][1]
            count = 0
            while count < limit and position + count < len(stream):
                prb, re = stream[position + count][0], stream[position + count][1]
                if count > 0:
                    previous_prb, previous_re = stream[position + count - 1][0], stream[position + count - 1][1]
                    follows = (prb, re) == (previous_prb, previous_re + 1) or \
                        (previous_re == REG_RES - 1 and (prb, re) == (previous_prb + 1, 0))
                    if not follows:
                        break
                if prb != first_prb and prb != first_prb + 1:
                    break
                count += 1
            data = 0
            for j in range(count):
                _, _, even, odd = stream[position + j]
                data |= (even & 0x3F) << (12 * j)
                data |= (odd & 0x3F) << (12 * j + 6)
            tuser = cell | (slot << 2) | (symbol << 9) | (first_prb << 13) | (first_re << 22) | (count << 26)
            symbol_beats.append([tuser, data, 0])
            position += count
        if symbol_beats and symbol not in open_symbols:
            symbol_beats[-1][2] = 1
        if symbol in pauses and len(symbol_beats) > 1:
            half = len(symbol_beats) // 2
            symbol_beats.insert(half, ["gap", pauses[symbol], 0])
        beats.extend(symbol_beats)
    return [f"gap {d}" if t == "gap" else f"beat {t:08x} {d:024x} {last}" for t, d, last in beats]


def interleave(beats_by_cell, mixed, rng):
    if not mixed:
        for c in sorted(beats_by_cell):
            yield from beats_by_cell[c]
        return
    queues = {c: list(b) for c, b in beats_by_cell.items() if b}
    while queues:
        c = list(queues)[int(rng.integers(0, len(queues)))]
        yield queues[c].pop(0)
        if not queues[c]:
            del queues[c]


def random_scenario(base, seed):
    """A random but legal configuration within the limits, with DCIs on free candidates."""
    rng = np.random.default_rng(seed)
    params = base["random"]
    cell_count = int(rng.integers(1, as_int(params.get("max_cells", 4)) + 1))
    slot_count = as_int(params.get("slots", 2))
    cells = []
    for c in range(cell_count):
        coresets = []
        for k in range(int(rng.integers(1, 3))):
            duration = int(rng.integers(1, 4))
            # six groups at most keep every set inside the CCE limit; CORESETs never overlap
            groups = int(rng.integers(1, 7))
            bitmap = 0
            for g in sorted(rng.choice(15, groups, replace=False)):
                bitmap |= 1 << int(g)
            spec = {"index": k, "bitmap": bitmap, "offset": 160 * k + int(rng.integers(0, 20)), "duration": duration,
                    "seed": int(rng.integers(1, 65536))}
            n_reg = 6 * groups * duration
            if rng.random() < 0.6:
                bundles = [b for b in ((3, 6) if duration == 3 else (2, 6))]
                options = [(b, r) for b in bundles for r in (2, 3, 6) if n_reg % (b * r) == 0]
                if options:
                    bundle, rows = options[int(rng.integers(0, len(options)))]
                    spec.update({"interleaved": True, "bundle": bundle, "ilv_size": rows,
                                 "shift": int(rng.integers(0, 275))})
            if rng.random() < 0.5:
                spec["dmrs_id"] = int(rng.integers(0, 65536))
            coresets.append(spec)
        a_values = []
        while len(a_values) < 2:
            a = int(rng.integers(1, 141))
            if all(max(a, 12) != max(x, 12) for x in a_values):
                a_values.append(a)
        sizes = [{"a": a_values[0], "class": 0, "rnti_mask": "0x03"},
                 {"a": a_values[1], "class": 1, "rnti_mask": "0x10"}]
        rntis = [{"value": int(rng.integers(1, 0xFFF0)), "type": "c"}, {"value": "0xFFFF", "type": "si"}]
        sets = []
        used_symbols = {}
        for index in range(int(rng.integers(1, 4))):
            k = int(rng.integers(0, len(coresets)))
            css = index == 0 and rng.random() < 0.4
            symbol = int(rng.choice([0, 3, 6, 9]))
            if symbol + coresets[k]["duration"] > 14:
                symbol = 0
            candidates = [int(rng.integers(0, 3)) for _ in range(5)]
            if sum(candidates) == 0:
                candidates[2] = 1
            sets.append({"index": index, "period": int(rng.integers(1, 3)), "coreset": k, "css": bool(css),
                         "symbols": [symbol], "size_mask": 2 if css else 1, "candidates": candidates,
                         "rnti_mask": "0x10" if css else "0x01"})
        cells.append({"cell": c, "cell_id": int(rng.integers(0, 1008)), "band": c,
                      "bwps": [{"bwp": 0, "mu": int(rng.integers(0, 2))}], "sizes": sizes, "rntis": rntis,
                      "coresets": coresets, "sets": sets})

    scenario = {"name": base["name"], "seed": seed, "cells": cells, "slots": [],
                "harness": base.get("harness", {})}
    parsed = {c["cell"]: Cell(c) for c in cells}
    for index in range(slot_count):
        ticks = [{"cell": c["cell"], "frame": int(rng.integers(0, 1024)), "slot": int(rng.integers(0, 20)), "bwp": 0}
                 for c in cells]
        dcis = []
        for tick in ticks:
            cell = parsed[tick["cell"]]
            monitored = cell.monitored(0, tick["frame"], tick["slot"])
            taken = set()
            for _ in range(int(rng.integers(1, 4))):
                if not monitored:
                    break
                search_set, coreset = monitored[int(rng.integers(0, len(monitored)))]
                levels = [AL_LIST[i] for i, m in enumerate(search_set.candidates)
                          if m > 0 and AL_LIST[i] <= coreset.n_cce]
                if not levels:
                    continue
                level = levels[int(rng.integers(0, len(levels)))]
                size = 1 if search_set.css else 0
                if max(cell.sizes[size][0], 12) + 24 > 108 * level:
                    continue
                m = int(rng.integers(0, search_set.candidates[AL_LIST.index(level)]))
                cce = candidate_cce(coreset, search_set, level, m, tick["slot"])
                key = set((search_set.symbols[0], coreset.index, x) for x in range(cce, cce + level))
                if key & taken:
                    continue
                taken |= key
                rnti = cell.rntis[1][0] if search_set.css else cell.rntis[0][0]
                dcis.append({"cell": tick["cell"], "set": search_set.index, "al": level, "cce": cce,
                             "rnti": rnti, "size": size})
        scenario["slots"].append({"ticks": ticks, "dcis": dcis, "interleave_cells": True, "random_split": True})
    return scenario


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", nargs="*")
    parser.add_argument("-o", "--out", default=".")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--check-py3gpp", action="store_true")
    args = parser.parse_args()
    status = 0
    if args.check_py3gpp:
        failures = check_against_py3gpp(np.random.default_rng(1))
        print("FAIL py3gpp cross-check: " + ", ".join(failures) if failures else "PASS py3gpp cross-check")
        status |= bool(failures)
    os.makedirs(args.out, exist_ok=True)
    for path in args.scenario:
        with open(path) as handle:
            scenario = json.load(handle)
        try:
            if "random" in scenario:
                scenario = random_scenario(scenario, args.seed if args.seed is not None else as_int(scenario["seed"]))
            lines, checks, count = build_case(scenario, args.seed)
        except ScenarioError as error:
            print(f"FAIL gen {path}: {error}")
            status = 1
            continue
        bad = [name for name, ok in checks if not ok]
        if bad:
            print(f"FAIL gen {scenario['name']}: self-decode failed for " + "; ".join(bad))
            status = 1
        out = os.path.join(args.out, scenario["name"] + ".case")
        with open(out, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
