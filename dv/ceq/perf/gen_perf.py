#!/usr/bin/env python3
"""RE streams for the kpd_ceq throughput, latency and load benches, with the LLR beats expected."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
try:
    import ceq_model
except ImportError as missing:  # the model is written alongside the RTL
    ceq_model = None
    MODEL_ERROR = str(missing)

if ceq_model is not None:
    # The model's Gold cache grows to the exact length asked for, so RB indices above
    # 1,023 in ascending order regrow it at every PRB. Asking for the whole RB range
    # once gives the same bits in a fraction of the time.
    _model_bits = ceq_model.GoldCache.bits
    ceq_model.GoldCache.bits = lambda self, cinit, length: _model_bits(self, cinit, max(length, 6 * (4096 + 275)))

# registers (kpd_ceq interface)
CTRL = 0x008
COMMIT = 0x018
CELL_BASE = 0x100
CELL_STRIDE = 0x40
DESC_BASE = 0x400
ALL_GROUPS = (1 << 45) - 1
ANTENNA_CODES = {1: 0, 2: 1, 4: 2}
WIDTH_CODES = {1: 0, 3: 1, 5: 2, 7: 3}
BUNDLE_CODES = {2: 0, 3: 1, 6: 2}
REG_RES = 9
BEAT_RES = 8


class Coreset:
    def __init__(self, index, bitmap=ALL_GROUPS, first=0, width=3, duration=1, bundle=6, contiguous=False,
                 ref_coreset=False, n_id=0):
        self.index = index
        self.bitmap = bitmap
        self.first = first
        self.width = width
        self.duration = duration
        self.bundle = bundle
        self.contiguous = contiguous
        self.ref_coreset = ref_coreset
        self.n_id = n_id

    def words(self, bwp_start):
        w0 = 1 | (int(self.ref_coreset) << 1) | (int(self.contiguous) << 2) | (WIDTH_CODES[self.width] << 3)
        w0 |= (self.duration & 3) << 5 | BUNDLE_CODES[self.bundle] << 7 | (self.n_id & 0xFFFF) << 16
        w1 = (bwp_start & 0xFFF) | (self.first << 16)
        return [w0, w1, self.bitmap & 0xFFFFFFFF, (self.bitmap >> 32) & 0x1FFF]

    def prbs(self):
        return [p for p in range(275)
                if p >= self.first and (p - self.first) // 6 < 45 and (self.bitmap >> ((p - self.first) // 6)) & 1]


class CellSetup:
    def __init__(self, antennas, coresets, bwp_start=0, alpha=2, llr_scale=0x100, noise_init=2_000_000):
        self.antennas = antennas
        self.coresets = {c.index: c for c in coresets}
        self.bwp_start = bwp_start
        self.alpha = alpha
        self.llr_scale = llr_scale
        self.noise_init = noise_init


class Stream:
    """Stimulus lines, the model fed with the same events, and the LLR beats the packing rules give."""

    def __init__(self, name, cells, seed):
        self.name = name
        self.cells = cells
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.expected = []
        self.model = ceq_model.CeqModel() if ceq_model is not None else None
        self.cycle = 10
        self.symbol = {c: (0, 0) for c in cells}
        self.sent = {c: set() for c in cells}
        self.runs = 0
        self.beats = 0
        self.configure()

    def apb(self, address, data):
        self.lines.append(f"apb w {address:03x} {data:08x}")
        if self.model is not None:
            self.model.apb_write(self.cycle, address, data)
        self.cycle += 3

    def configure(self):
        self.apb(CTRL, 1)
        mask = 0
        for c, setup in sorted(self.cells.items()):
            base = CELL_BASE + CELL_STRIDE * c
            self.apb(base, 1 | ANTENNA_CODES[setup.antennas] << 1 | setup.alpha << 3)
            self.apb(base + 4, setup.llr_scale)
            self.apb(base + 8, setup.noise_init)
            for k, coreset in sorted(setup.coresets.items()):
                for w, value in enumerate(coreset.words(setup.bwp_start)):
                    self.apb(DESC_BASE + 0x10 * (12 * c + k) + 4 * w, value)
            mask |= 1 << c
        self.apb(COMMIT, mask)
        self.lines.append("idle")
        self.cycle += 200

    def control(self, line):
        self.lines.append(line)

    def next_symbol(self, cell):
        slot, symbol = self.symbol[cell]
        symbol += 1
        if symbol == 14:
            slot, symbol = (slot + 1) % 80, 0
        self.symbol[cell] = (slot, symbol)
        self.sent[cell] = set()

    def run(self, cell, coreset_index, prbs, tlast=False, gap_chance=0.0):
        """One run of whole PRBs in ascending order, closing the cell's symbol when tlast is set."""
        coreset = self.cells[cell].coresets[coreset_index]
        allowed = set(coreset.prbs())
        assert prbs and all(p in allowed for p in prbs), "PRB outside the CORESET"
        assert all(b > a for a, b in zip(prbs, prbs[1:])), "PRBs not ascending"
        assert not set(prbs) & self.sent[cell], "PRB sent twice in a symbol"
        self.sent[cell] |= set(prbs)
        slot, symbol = self.symbol[cell]
        antennas = self.cells[cell].antennas
        samples = np.clip(np.round(self.rng.normal(0, 2500, (len(prbs), 3, 4, 4, 2))), -32768, 32767).astype(np.int64)
        # lanes above the antenna count carry junk that must be ignored
        samples[:, :, antennas:, :, :] = self.rng.integers(-32768, 32768, samples[:, :, antennas:, :, :].shape)
        for index, prb in enumerate(prbs):
            for group in range(3):
                end = index == len(prbs) - 1 and group == 2
                last = end and tlast
                tuser = (cell | slot << 2 | symbol << 9 | coreset_index << 13 | prb << 17 | group << 26
                         | int(end) << 28)
                lanes = samples[index, group].reshape(16, 2) & 0xFFFF
                words = (lanes[:, 0] | (lanes[:, 1] << 16)).astype("<u4")
                tdata = int.from_bytes(words.tobytes(), "little")
                if gap_chance and self.rng.random() < gap_chance:
                    gap = int(self.rng.integers(1, 6))
                    self.lines.append(f"gap {gap}")
                    self.cycle += gap
                self.lines.append(f"re {tuser:08x} {int(last)} {tdata:0128x}")
                if self.model is not None:
                    self.model.beat(self.cycle, tuser, int(last), tdata)
                self.cycle += 1
                self.beats += 1
        self.pack(cell, slot, symbol, prbs, tlast)
        self.runs += 1
        if tlast:
            self.next_symbol(cell)
            # the model's noise update takes no time, the block's takes up to the budget
            self.cycle += 64

    def pack(self, cell, slot, symbol, prbs, tlast):
        """The LLR beats of a run as the packing rules give them: tuser, tlast and whether the run ends there."""
        beats = []
        current = []
        for index, prb in enumerate(prbs):
            for re in range(REG_RES):
                current.append((prb, re))
                if len(current) == BEAT_RES:
                    beats.append(current)
                    current = []
            adjacent = index + 1 < len(prbs) and prbs[index + 1] == prb + 1
            if current and not adjacent:
                beats.append(current)
                current = []
        for position, beat in enumerate(beats):
            prb, re = beat[0]
            tuser = cell | slot << 2 | symbol << 9 | prb << 13 | re << 22 | len(beat) << 26
            last = position == len(beats) - 1
            self.expected.append((tuser, int(last and tlast), int(last)))

    def write(self, path):
        data = None
        note = "structure"
        if self.model is not None:
            model_beats = self.model.out
            if len(model_beats) != len(self.expected) or any(
                    (m.tuser, m.tlast) != (tuser, tlast) for m, (tuser, tlast, _) in zip(model_beats, self.expected)):
                raise SystemExit(f"FAIL gen_perf {self.name}: the model's {len(model_beats)} beats differ from the "
                                 f"{len(self.expected)} beats of the packing rules")
            data = [m.tdata for m in model_beats]
            note = "model"
        with open(path, "w") as handle:
            handle.write(f"case {self.name}\n")
            handle.write(f"values {note}\n")
            for index, (tuser, tlast, run_last) in enumerate(self.expected):
                value = f"{data[index]:024x}" if data is not None else "x"
                handle.write(f"expect {tuser:08x} {tlast} {run_last} {value}\n")
            handle.write("\n".join(self.lines) + "\n")
            handle.write("end\n")
        return note


def random_subset(rng, prbs, keep):
    return [p for p in prbs if rng.random() < keep] or prbs[:1]


def throughput(seed):
    """Every gap pattern at full input rate, four cells, and a stretch of output backpressure."""
    cells = {
        0: CellSetup(4, [Coreset(0, width=7, duration=3, n_id=11), Coreset(1, bitmap=0x5555_5555_5555 & ALL_GROUPS,
                                                                           width=5, bundle=2, duration=1)]),
        1: CellSetup(2, [Coreset(0, bitmap=0xAAAA_AAAA_AAAA & ALL_GROUPS, first=3, width=5, contiguous=True)],
                     bwp_start=7),
        2: CellSetup(1, [Coreset(2, bitmap=0x3F, first=100, width=1, ref_coreset=True, duration=2, bundle=6)]),
        3: CellSetup(4, [Coreset(0, width=3, bundle=2, duration=1, n_id=977)], bwp_start=2000),
    }
    s = Stream("throughput", cells, seed)
    rng = s.rng
    full = cells[0].coresets[0].prbs()

    # long runs at full rate, back to back symbols of one cell
    for _ in range(3):
        s.run(0, 0, full, tlast=True)

    # alternating-group bitmaps
    for _ in range(2):
        s.run(0, 1, cells[0].coresets[1].prbs(), tlast=True)
        s.run(1, 0, cells[1].coresets[0].prbs(), tlast=True)

    # every other PRB, one PRB per unit
    s.run(3, 0, full[0::2], tlast=True)
    s.run(3, 0, full[1::2], tlast=True)

    # several runs per symbol, out of PRB order across runs, other cells in between
    chunks = [full[120:180], full[0:40], full[200:270], full[41:100], full[181:199]]
    for index, chunk in enumerate(chunks):
        s.run(0, 0, chunk, tlast=index == len(chunks) - 1)
        if index == 1:
            s.run(2, 2, cells[2].coresets[2].prbs()[:12], tlast=False)
    s.run(2, 2, cells[2].coresets[2].prbs()[12:], tlast=True)

    # four cells interleaved, symbol by symbol, random holes and idle input cycles
    for _ in range(4):
        for c in range(4):
            k = min(cells[c].coresets)
            s.run(c, k, random_subset(rng, cells[c].coresets[k].prbs(), 0.7), tlast=True, gap_chance=0.03)

    # short symbols of one cell back to back, where the noise update wait shows
    for _ in range(6):
        s.run(2, 2, random_subset(rng, cells[2].coresets[2].prbs(), 0.3), tlast=True)

    # output backpressure, light and then heavy enough to fill the output FIFO, then full rate again
    s.control("ready random 40")
    for _ in range(3):
        for c in (0, 3):
            s.run(c, 0, random_subset(rng, full, 0.8), tlast=True)
    s.control("ready random 95")
    for c in (0, 1, 3):
        k = min(cells[c].coresets)
        s.run(c, k, cells[c].coresets[k].prbs(), tlast=True)
    s.control("ready always")
    for c in range(4):
        k = min(cells[c].coresets)
        s.run(c, k, cells[c].coresets[k].prbs(), tlast=True)
    return s


def latency(seed):
    """Runs of many shapes, each after an idle stretch and back to back, output always ready."""
    cells = {
        0: CellSetup(4, [Coreset(0, width=7, duration=3), Coreset(1, bitmap=0x5555_5555_5555 & ALL_GROUPS,
                                                                  width=5, bundle=2)]),
        1: CellSetup(2, [Coreset(0, width=5, contiguous=True)], bwp_start=15),
        2: CellSetup(1, [Coreset(0, width=1, ref_coreset=True)]),
        3: CellSetup(4, [Coreset(0, width=3, bundle=3, duration=3)], bwp_start=1000),
    }
    s = Stream("latency", cells, seed)
    rng = s.rng
    shapes = []
    for c in range(4):
        full = cells[c].coresets[0].prbs()
        shapes += [(c, 0, full[:1]), (c, 0, full[10:12]), (c, 0, full[20:23]), (c, 0, full[30:37]),
                   (c, 0, full[40:100:2]), (c, 0, full[150:270]), (c, 0, full[100:101] + full[103:104])]
    shapes.append((0, 1, cells[0].coresets[1].prbs()))
    for idle in (True, False):
        for cell, k, prbs in shapes:
            if idle:
                s.control(f"gap {int(rng.integers(80, 160))}")
            if set(prbs) & s.sent[cell]:
                # a later symbol left open, so that the shape can be sent again
                s.next_symbol(cell)
            s.run(cell, k, prbs, tlast=bool(rng.random() < 0.5))
    for c in range(4):
        k = 0
        rest = [p for p in cells[c].coresets[k].prbs() if p not in s.sent[c]]
        if rest:
            s.run(c, k, rest[-1:], tlast=True)
    return s


def load(seed, slots=2):
    """Four mu = 3 cells, four antennas, 3-symbol CORESETs of 270 PRBs, symbol by symbol."""
    cells = {c: CellSetup(4, [Coreset(0, width=5, duration=3, n_id=100 + c)], bwp_start=10 * c) for c in range(4)}
    s = Stream("load", cells, seed)
    full = cells[0].coresets[0].prbs()
    assert len(full) == 270
    for _ in range(slots):
        for symbol in range(3):
            for c in range(4):
                s.run(c, 0, full, tlast=True)
        for c in range(4):
            s.symbol[c] = ((s.symbol[c][0] + 1) % 80, 0)
    return s


SHAPES = {"throughput": throughput, "latency": latency, "load": load}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("shape", choices=sorted(SHAPES))
    parser.add_argument("-o", "--out", default=".")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    stream = SHAPES[args.shape](args.seed)
    path = os.path.join(args.out, args.shape + ".stim")
    note = stream.write(path)
    print(f"gen_perf {args.shape}: {stream.runs} runs, {stream.beats} RE beats, {len(stream.expected)} LLR beats, "
          f"values from the {note}" + ("" if ceq_model is not None else f" (model not importable: {MODEL_ERROR})"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
