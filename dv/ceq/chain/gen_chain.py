#!/usr/bin/env python3
"""Chain test stimulus: REs of transmitted PDCCHs for kpd_ceq, the engine's setup and the DCIs expected."""

import argparse
import json
import math
import os
import sys

import numpy as np
import py3gpp

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
from gen_case import (AL_LIST, ADDR_CELL_CFG, ADDR_COMMIT, ADDR_CTRL, ADDR_ERR_COUNT, ADDR_IRQ_ENABLE,  # noqa: E402
                      ADDR_SHADOW, CAUSES, M_MAX_RESET, Cell, ScenarioError, as_int, candidate_cce, encode_dci,
                      self_check_decode)

# kpd_ceq registers (kpd_ceq interface, register tables)
CEQ_ID = 0x000
CEQ_CTRL = 0x008
CEQ_STATUS = 0x00C
CEQ_IRQ_STATUS = 0x010
CEQ_COMMIT = 0x018
CEQ_CELL_BASE = 0x100
CEQ_CELL_STRIDE = 0x40
CEQ_CELL_CFG = 0x00
CEQ_LLR_SCALE = 0x04
CEQ_NOISE_INIT = 0x08
CEQ_DROPPED = 0x14
CEQ_FRAMING = 0x18
CEQ_OVERLAP = 0x1C
CEQ_DESC_BASE = 0x400
CEQ_ID_VALUE = 0x4B434551
ENGINE_ID = 0x0000
ENGINE_ID_VALUE = 0x4B504443
C_MAX_RESET = [56, 56, 48, 32]

ANTENNA_CODES = {1: 0, 2: 1, 4: 2}
WIDTH_CODES = {1: 0, 3: 1, 5: 2, 7: 3}
BUNDLE_CODES = {2: 0, 3: 1, 6: 2}

# payload REs of a REG in subcarrier order, then the DMRS subcarriers
PAYLOAD_SC = [0, 2, 3, 4, 6, 7, 8, 10, 11]
DMRS_SC = [1, 5, 9]

# received amplitude of a unit-power RE in 16-bit samples
SAMPLE_SCALE = 4096.0


class CeqCell:
    """The kpd_ceq side of one cell: antennas, settings, descriptors and its channel."""

    def __init__(self, cell, spec, rng, snr_db):
        self.cell = cell
        self.antennas = as_int(spec.get("antennas", 2))
        self.bwp_start = as_int(spec.get("bwp_start", 0))
        self.alpha = as_int(spec.get("alpha", 2))
        self.llr_scale = as_int(spec.get("llr_scale", 256))
        self.scs_khz = 15 * (1 << cell.bwps[0])
        self.n0 = 10 ** (-snr_db / 10)
        # sigma2 of the tracker for a flat channel: half the noise power per part, in samples squared
        self.noise_init = as_int(spec.get("noise_init", round(self.n0 / 2 * SAMPLE_SCALE ** 2)))
        self.coreset_options = {as_int(k): v for k, v in spec.get("coresets", {}).items()}

        # static multipath: fixed tap powers, random phases per antenna, unit average power
        delays = [float(x) for x in spec.get("delays_ns", [0, 110, 250, 410])]
        powers_db = [float(x) for x in spec.get("powers_db", [0, -6, -10, -14])]
        powers = np.array([10 ** (p / 10) for p in powers_db])
        powers /= powers.sum()
        self.taps = []
        for _ in range(self.antennas):
            phases = rng.uniform(0, 2 * math.pi, len(delays))
            self.taps.append([(math.sqrt(p) * complex(math.cos(f), math.sin(f)), d * 1e-9)
                              for p, f, d in zip(powers, phases, delays)])

    def response(self, antenna, subcarrier):
        spacing = self.scs_khz * 1e3
        return sum(g * np.exp(-2j * math.pi * subcarrier * spacing * delay) for g, delay in self.taps[antenna])

    def options(self, k):
        return self.coreset_options.get(k, {})

    def descriptor(self, coreset):
        opts = self.options(coreset.index)
        width = WIDTH_CODES[as_int(opts.get("width", 3))]
        ref = 1 if opts.get("ref", "crb0") == "coreset" else 0
        contiguous = 1 if opts.get("granularity", "bundle") == "contiguous" else 0
        bundle = coreset.bundle if coreset.interleaved else 6
        w0 = 1 | (ref << 1) | (contiguous << 2) | (width << 3) | ((coreset.duration & 3) << 5)
        w0 |= BUNDLE_CODES[bundle] << 7
        w0 |= (coreset.n_id & 0xFFFF) << 16
        w1 = (self.bwp_start & 0xFFF) | ((coreset.offset & 0x1FF) << 16)
        w2 = coreset.bitmap & 0xFFFFFFFF
        w3 = (coreset.bitmap >> 32) & 0x1FFF
        return [w0, w1, w2, w3]

    def dmrs_rb(self, coreset, prb):
        if self.options(coreset.index).get("ref", "crb0") == "coreset":
            return prb - coreset.offset
        return self.bwp_start + prb


GOLD_CACHE = {}


def dmrs_symbols(n_id, slot, symbol, rb):
    """The three DMRS symbols of RB index rb (TS 38.211, section 7.4.1.3)."""
    c_init = ((1 << 17) * (14 * slot + symbol + 1) * (2 * n_id + 1) + 2 * n_id) % (1 << 31)
    sequence = GOLD_CACHE.get(c_init)
    if sequence is None or len(sequence) < 6 * rb + 6:
        sequence = np.array(py3gpp.nrPRBS(c_init, 6 * (rb + 300))).astype(np.int64)
        GOLD_CACHE[c_init] = sequence
    bits = sequence[6 * rb:6 * rb + 6]
    return [((1 - 2 * bits[2 * g]) + 1j * (1 - 2 * bits[2 * g + 1])) / math.sqrt(2) for g in range(3)]


def qpsk(bits):
    return ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / math.sqrt(2)


def engine_limits(cell, monitored):
    """Upper bounds of the blind decodes and CCEs of one slot, which must stay within the limits."""
    decodes = 0
    cces = 0
    for search_set, coreset in monitored:
        sizes = sum(1 for s, (a, _, mask) in enumerate(cell.sizes)
                    if (search_set.size_mask >> s) & 1 and a and mask & search_set.rnti_mask)
        counts = sum(m for i, m in enumerate(search_set.candidates) if AL_LIST[i] <= coreset.n_cce)
        decodes += len(search_set.symbols) * counts * sizes
        cces += len(search_set.symbols) * coreset.n_cce
    mu = min(cell.bwps[0], 3)
    if decodes > M_MAX_RESET[mu] or cces > C_MAX_RESET[mu]:
        raise ScenarioError(f"cell {cell.cell} plans up to {decodes} decodes and {cces} CCEs, "
                            f"above the limits {M_MAX_RESET[mu]} and {C_MAX_RESET[mu]}")


def pick_dcis(cell, monitored, slot, count, rng):
    """Random DCIs on free candidates of the monitored sets, with no REG used twice."""
    chosen = []
    used_regs = set()
    attempts = 0
    while len(chosen) < count and attempts < 40 * count and monitored:
        attempts += 1
        search_set, coreset = monitored[int(rng.integers(0, len(monitored)))]
        levels = [AL_LIST[i] for i, m in enumerate(search_set.candidates) if m > 0 and AL_LIST[i] <= coreset.n_cce]
        size_index = 1 if search_set.css else 0
        size = cell.sizes[size_index][0]
        levels = [level for level in levels if max(size, 12) + 24 <= 108 * level]
        if not levels:
            continue
        level = levels[int(rng.integers(0, len(levels)))]
        m = int(rng.integers(0, search_set.candidates[AL_LIST.index(level)]))
        cce = candidate_cce(coreset, search_set, level, m, slot)
        first = search_set.symbols[int(rng.integers(0, len(search_set.symbols)))]
        regs = set()
        for j in range(cce, cce + level):
            regs.update((first + s, prb) for s, prb in coreset.cce_regs(j))
        if regs & used_regs:
            continue
        used_regs |= regs
        rnti = cell.rntis[1][0] if search_set.css else cell.rntis[0][0]
        chosen.append((search_set, coreset, level, cce, first, size_index, rnti))
    return chosen


class Chain:
    def __init__(self, scenario, seed):
        self.scenario = scenario
        self.rng = np.random.default_rng(seed)
        self.snr_db = float(scenario.get("snr_db", 8.0))
        self.cells = {}
        self.ceq = {}
        for spec in scenario["cells"]:
            cell = Cell(spec)
            if set(cell.bwps) != {0}:
                raise ScenarioError("the chain uses BWP 0 of every cell")
            self.cells[cell.cell] = cell
            self.ceq[cell.cell] = CeqCell(cell, spec.get("ceq", {}), self.rng, self.snr_db)
        self.lines = [f"case {scenario['name']}", f"seed {seed}"]
        self.expected = 0

    # setup of both blocks

    def configure(self):
        lines = self.lines
        lines.append(f"capb r {CEQ_ID:03x} {CEQ_ID_VALUE:08x} ffffffff")
        lines.append(f"kapb r {ENGINE_ID:04x} {ENGINE_ID_VALUE:08x} ffffffff")
        lines.append(f"capb w {CEQ_CTRL:03x} 00000001")
        commit = 0
        for c, cell in sorted(self.cells.items()):
            ceq = self.ceq[c]
            base = CEQ_CELL_BASE + CEQ_CELL_STRIDE * c
            config = 1 | (ANTENNA_CODES[ceq.antennas] << 1) | (ceq.alpha << 3)
            lines.append(f"capb w {base + CEQ_CELL_CFG:03x} {config:08x}")
            lines.append(f"capb w {base + CEQ_LLR_SCALE:03x} {ceq.llr_scale:08x}")
            lines.append(f"capb w {base + CEQ_NOISE_INIT:03x} {ceq.noise_init:08x}")
            for k, coreset in sorted(cell.coresets.items()):
                for w, value in enumerate(ceq.descriptor(coreset)):
                    address = CEQ_DESC_BASE + 0x10 * (12 * c + k) + 4 * w
                    lines.append(f"capb w {address:03x} {value:08x}")
            commit |= 1 << c
        lines.append(f"capb w {CEQ_COMMIT:03x} {commit:08x}")

        lines.append(f"kapb w {ADDR_IRQ_ENABLE:04x} 00010fff")
        for c, cell in sorted(self.cells.items()):
            for w, value in enumerate(cell.words()):
                lines.append(f"kapb w {ADDR_SHADOW + 4 * (256 * c + w):04x} {value:08x}")
            config = int(cell.enable) | (int(cell.primary) << 1) | (cell.band << 4)
            lines.append(f"kapb w {ADDR_CELL_CFG + 4 * c:04x} {config:08x}")
        lines.append(f"kapb w {ADDR_COMMIT:04x} {commit:08x}")
        lines.append(f"kapb w {ADDR_CTRL:04x} 00000001")
        # the first run of a cell waits for the copy's scale anyway, this only keeps the log tidy
        lines.append("cidle")

    # one slot of both cells

    def slot(self, frame, index, count):
        ticks = {}
        grids = {}
        for c, cell in sorted(self.cells.items()):
            slot = index % (10 << cell.bwps[0])
            monitored = cell.monitored(0, frame, slot)
            engine_limits(cell, monitored)
            ticks[c] = (frame, slot)
            grids[c] = self.cell_grid(cell, monitored, frame, slot, count)
        mask = sum(1 << c for c in ticks)
        fields = " ".join(f"{ticks.get(c, (0, 0))[0]} {ticks.get(c, (0, 0))[1]} 0" for c in range(4))
        self.lines.append(f"tick {mask:x} {fields}")
        self.lines.append("gap 300")

        # symbol by symbol, the cells in turn, the CORESETs of a cell symbol as runs in PRB order
        for symbol in range(14):
            for c in sorted(grids):
                runs = grids[c].get(symbol)
                if not runs:
                    continue
                for position, (coreset, prbs) in enumerate(runs):
                    last_run = position == len(runs) - 1
                    self.run_beats(c, ticks[c][1], symbol, coreset, prbs, last_run)

    def cell_grid(self, cell, monitored, frame, slot, count):
        """Transmitted REs of every CORESET symbol of the slot, and the expected DCI lines."""
        ceq = self.ceq[cell.cell]
        symbols = {}
        for search_set, coreset in monitored:
            for first in search_set.symbols:
                for symbol in range(first, first + coreset.duration):
                    symbols.setdefault(symbol, {})[coreset.index] = coreset
        # payload REs: random QPSK of other users unless a DCI lands there
        payload = {}
        sent = []
        for symbol, coresets in symbols.items():
            prbs_seen = set()
            for coreset in coresets.values():
                for rb in range(coreset.n_rb):
                    prb = coreset.prb_of_rb(rb)
                    if prb in prbs_seen:
                        raise ScenarioError(f"cell {cell.cell} symbol {symbol}: two CORESETs share PRB {prb}")
                    prbs_seen.add(prb)
                    payload[(symbol, prb)] = qpsk(self.rng.integers(0, 2, 18))

        for search_set, coreset, level, cce, first, size_index, rnti in pick_dcis(cell, monitored, slot, count,
                                                                                  self.rng):
            size = cell.sizes[size_index][0]
            bits = [int(x) for x in self.rng.integers(0, 2, size)]
            e = 108 * level
            coded, k, _ = encode_dci(bits, rnti, e)
            # TS 38.211, section 7.3.2.3
            scrambled = (not search_set.css) and coreset.dmrs_id is not None
            n_rnti = cell.scrambling_crnti() if scrambled else 0
            c_init = (n_rnti * 65536 + coreset.n_id) % (1 << 31)
            gold = np.array(py3gpp.nrPRBS(c_init, e)).astype(np.int64)
            symbols_tx = qpsk(coded ^ gold)
            regs = []
            for j in range(cce, cce + level):
                regs.extend(coreset.cce_regs(j))
            regs = sorted((first + s, prb) for s, prb in regs)
            for index, key in enumerate(regs):
                payload[key] = symbols_tx[9 * index:9 * index + 9]
            sent.append((regs, gold, k, rnti, bits))
            kind = next(t for value, t, valid in cell.rntis if valid and value == rnti)
            value = sum(b << i for i, b in enumerate(bits))
            self.lines.append(f"dci {cell.cell} {frame} {slot} {first} {search_set.index} {AL_LIST.index(level)} "
                              f"{cce} {kind} {size} {value:x}")
            self.expected += 1

        # received REs: channel, AWGN, 16-bit samples
        runs = {}
        received = {}
        sigma = math.sqrt(ceq.n0 / 2)
        for symbol in sorted(symbols):
            runs[symbol] = []
            for coreset in sorted(symbols[symbol].values(), key=lambda x: x.offset):
                prbs = []
                for rb in range(coreset.n_rb):
                    prb = coreset.prb_of_rb(rb)
                    tx = np.zeros(12, dtype=complex)
                    tx[PAYLOAD_SC] = payload[(symbol, prb)]
                    tx[DMRS_SC] = dmrs_symbols(coreset.n_id, slot, symbol, ceq.dmrs_rb(coreset, prb))
                    rx = np.zeros((4, 12), dtype=complex)
                    for a in range(4):
                        if a < ceq.antennas:
                            h = np.array([ceq.response(a, 12 * prb + sc) for sc in range(12)])
                            noise = sigma * (self.rng.standard_normal(12) + 1j * self.rng.standard_normal(12))
                            rx[a] = h * tx + noise
                        else:
                            # lanes above the antenna count must be ignored, so they carry junk
                            rx[a] = self.rng.uniform(-4, 4, 12) + 1j * self.rng.uniform(-4, 4, 12)
                    prbs.append((prb, rx))
                    received[(symbol, prb)] = rx
                runs[symbol].append((coreset, prbs))
        for regs, gold, k, rnti, bits in sent:
            self.check_decodable(cell, ceq, regs, received, gold, k, rnti, bits, frame, slot)
        return runs

    def check_decodable(self, cell, ceq, regs, received, gold, k, rnti, bits, frame, slot):
        """A DCI that a float receiver with the true channel cannot decode makes a bad test."""
        llrs = np.zeros(18 * len(regs))
        for index, (symbol, prb) in enumerate(regs):
            rx = received[(symbol, prb)]
            for j, sc in enumerate(PAYLOAD_SC):
                z = 0j
                for a in range(ceq.antennas):
                    z += np.conj(ceq.response(a, 12 * prb + sc)) * rx[a][sc]
                llrs[18 * index + 2 * j] = 2 * math.sqrt(2) * z.real / ceq.n0
                llrs[18 * index + 2 * j + 1] = 2 * math.sqrt(2) * z.imag / ceq.n0
        ok, decoded = self_check_decode(llrs * (1 - 2 * gold), k, rnti, len(bits))
        if not (ok and decoded == bits):
            raise ScenarioError(f"cell {cell.cell} frame {frame} slot {slot}: a DCI fails even with the true "
                                "channel, choose another seed")

    def run_beats(self, c, slot, symbol, coreset, prbs, last_run):
        for index, (prb, rx) in enumerate(prbs):
            for group in range(3):
                end = index == len(prbs) - 1 and group == 2
                tlast = end and last_run
                tuser = c | (slot << 2) | (symbol << 9) | (coreset.index << 13) | (prb << 17) | (group << 26)
                tuser |= int(end) << 28
                data = 0
                for a in range(4):
                    for j in range(4):
                        value = rx[a][4 * group + j] * SAMPLE_SCALE
                        real = int(np.clip(round(value.real), -32768, 32767)) & 0xFFFF
                        imag = int(np.clip(round(value.imag), -32768, 32767)) & 0xFFFF
                        data |= (real | (imag << 16)) << (32 * (4 * a + j))
                self.lines.append(f"re {tuser:08x} {int(tlast)} {data:0128x}")

    # final reads: no error anywhere for a well-formed stream

    def final_checks(self):
        self.lines.append("drain")
        for i in range(len(CAUSES)):
            self.lines.append(f"kapb r {ADDR_ERR_COUNT + 4 * i:04x} 00000000 0000ffff")
        for c in sorted(self.cells):
            base = CEQ_CELL_BASE + CEQ_CELL_STRIDE * c
            for offset in (CEQ_DROPPED, CEQ_FRAMING, CEQ_OVERLAP):
                self.lines.append(f"capb r {base + offset:03x} 00000000 0000ffff")
        self.lines.append(f"capb r {CEQ_IRQ_STATUS:03x} 00000000 00000007")
        self.lines.append(f"capb r {CEQ_STATUS:03x} 00000000 00000fff")
        self.lines.append("end")


def build(scenario, seed):
    chain = Chain(scenario, seed)
    chain.configure()
    frame = as_int(scenario.get("frame", 0))
    first_slot = as_int(scenario.get("first_slot", 0))
    count = as_int(scenario.get("dcis_per_cell", 3))
    for index in range(as_int(scenario.get("slots", 2))):
        chain.slot(frame, first_slot + index, count)
    chain.final_checks()
    return chain


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", nargs="+")
    parser.add_argument("-o", "--out", default=".")
    parser.add_argument("--seed", type=int)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    status = 0
    for path in args.scenario:
        with open(path) as handle:
            scenario = json.load(handle)
        seed = args.seed if args.seed is not None else as_int(scenario.get("seed", 1))
        try:
            chain = build(scenario, seed)
        except ScenarioError as error:
            print(f"FAIL gen_chain {path}: {error}")
            status = 1
            continue
        out = os.path.join(args.out, scenario["name"] + ".stim")
        with open(out, "w") as handle:
            handle.write("\n".join(chain.lines) + "\n")
        beats = sum(1 for line in chain.lines if line.startswith("re "))
        print(f"gen_chain {scenario['name']}: {beats} RE beats, {chain.expected} DCIs")
    return status


if __name__ == "__main__":
    sys.exit(main())
