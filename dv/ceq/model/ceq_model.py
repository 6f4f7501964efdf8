"""Bit-exact transaction model of kpd_ceq, driven by the port events of a trace.

Use (the chain and performance benches import this too):

    model = CeqModel()
    model.reset()                               # rst_n pulse, also the power-up state
    err = model.apb_write(cycle, addr, data)    # -> pslverr
    data, err = model.apb_read(cycle, addr)     # valid at quiescent points
    model.beat(cycle, tuser, tlast, tdata)      # one accepted RE beat
    model.flush()                               # close the open run (only before a reset)
    model.out                                   # list of OutBeat, in order
    model.closes, model.starts                  # (cycle, cell, PRB carried it), (cycle, cell)

Events are given in cycle order, APB accesses of a cycle before the beat of
the same cycle. Every OutBeat carries the cycle of the last input beat of its
run, for the latency check.
"""

import os
from dataclasses import dataclass, field

import numpy as np

from py3gpp import nrPRBS

# register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_COMMIT = 0x018
REG_NOISE_FLOOR = 0x01C
CELL_BASE = 0x100
CELL_STRIDE = 0x40
DESC_BASE = 0x400
DESC_STRIDE = 0x10

CR_CELL_CFG = 0x00
CR_LLR_SCALE = 0x04
CR_NOISE_INIT = 0x08
CR_NOISE_EST = 0x0C
CR_NOISE_SCALE = 0x10
CR_DROPPED = 0x14
CR_FRAMING = 0x18
CR_OVERLAP = 0x1C
CR_SATURATED = 0x20

ID_VALUE = 0x4B434551
VERSION_VALUE = 0x01000000

IRQ_DROPPED = 0
IRQ_FRAMING = 1
IRQ_OVERLAP = 2
IRQ_FLOOR = 3
IRQ_COMMIT = 4

CELLS = 4
ANTENNAS = 4
CORESETS = 12
NPRB = 275
BITMAP_GROUPS = 45
FIFO_DEPTH = 128

LLR_SCALE_RESET = 0x0800
NOISE_INIT_RESET = 0x00010000
FLOOR_RESET = 1

# field masks of the shadow registers as read back
CELL_CFG_MASK = 0x7F
LLR_SCALE_MASK = 0xFFFF
DESC_WORD_MASK = (0xFFFF01FF, 0x01FF0FFF, 0xFFFFFFFF, 0x00001FFF)

ANTENNA_CODES = (1, 2, 4, 4)
WIDTH_CODES = (1, 3, 5, 7)
BUNDLE_CODES = (2, 3, 6, 6)
RECIPROCAL = (None, 32768, 16384, 10923, 8192, 6554, 5461, 4681)


# tuser fields

def re_tuser(cell, slot, symbol, coreset, prb, group, run_end):
    return (cell | slot << 2 | symbol << 9 | coreset << 13 | prb << 17
            | group << 26 | run_end << 28)


def split_re_tuser(tuser):
    return dict(cell=tuser & 3, slot=(tuser >> 2) & 0x7F, symbol=(tuser >> 9) & 0xF,
                coreset=(tuser >> 13) & 0xF, prb=(tuser >> 17) & 0x1FF,
                group=(tuser >> 26) & 3, run_end=(tuser >> 28) & 1)


def llr_tuser(cell, slot, symbol, reg, re, nre):
    return cell | slot << 2 | symbol << 9 | reg << 13 | re << 22 | nre << 26


def split_llr_tuser(tuser):
    return dict(cell=tuser & 3, slot=(tuser >> 2) & 0x7F, symbol=(tuser >> 9) & 0xF,
                reg=(tuser >> 13) & 0x1FF, re=(tuser >> 22) & 0xF, nre=(tuser >> 26) & 0xF)


def pack_llrs(llrs):
    value = 0
    for i, llr in enumerate(llrs):
        value |= (llr & 0x3F) << (6 * i)
    return value


def unpack_llrs(tdata):
    out = []
    for i in range(16):
        v = (tdata >> (6 * i)) & 0x3F
        out.append(v - 64 if v & 0x20 else v)
    return out


def pack_re_tdata(samples):
    """samples: int array [4 antennas, 4 REs, 2 (real, imaginary)] -> 512-bit int."""
    value = 0
    for a in range(ANTENNAS):
        for j in range(4):
            k = 4 * a + j
            re_part = int(samples[a][j][0]) & 0xFFFF
            im_part = int(samples[a][j][1]) & 0xFFFF
            value |= (re_part | im_part << 16) << (32 * k)
    return value


def unpack_re_tdata(tdata):
    out = np.zeros((ANTENNAS, 4, 2), dtype=np.int64)
    for k in range(16):
        lane = (tdata >> (32 * k)) & 0xFFFFFFFF
        re_part = lane & 0xFFFF
        im_part = lane >> 16
        out[k // 4, k % 4, 0] = re_part - 0x10000 if re_part & 0x8000 else re_part
        out[k // 4, k % 4, 1] = im_part - 0x10000 if im_part & 0x8000 else im_part
    return out


# arithmetic of the specification

def round_shift(v, k):
    """round(v / 2^k), half up; v itself for k = 0. Works on ints and int64 arrays."""
    if k == 0:
        return v
    return (v + (1 << (k - 1))) >> k


def sat(v, bits):
    lo = -(1 << (bits - 1))
    hi = (1 << (bits - 1)) - 1
    return np.clip(v, lo, hi)


# DMRS

def c_init(slot, symbol, nid):
    return ((1 << 17) * (14 * slot + symbol + 1) * (2 * nid + 1) + 2 * nid) % (1 << 31)


class GoldCache:
    """c(i) of TS 38.211, section 5.2.1 from py3gpp's nrPRBS, grown on demand.

    nrPRBS takes about a quarter of a second for a whole BWP, so the sequences
    are also kept as files in the folder named by CEQ_GOLD_CACHE when it is set.
    """

    def __init__(self):
        self._seq = {}
        self.folder = os.environ.get("CEQ_GOLD_CACHE")

    def _load(self, cinit, length):
        if not self.folder:
            return None
        path = os.path.join(self.folder, "%08x.npy" % cinit)
        try:
            seq = np.load(path)
        except (OSError, ValueError):
            return None
        return seq if len(seq) >= length else None

    def _store(self, cinit, seq):
        if not self.folder:
            return
        os.makedirs(self.folder, exist_ok=True)
        path = os.path.join(self.folder, "%08x.npy" % cinit)
        temporary = "%s.%d.tmp.npy" % (path, os.getpid())
        np.save(temporary, seq)
        os.replace(temporary, path)

    def bits(self, cinit, length):
        seq = self._seq.get(cinit)
        if seq is None or len(seq) < length:
            seq = self._load(cinit, length)
        if seq is None:
            grown = max(length, 6 * NPRB)
            seq = np.asarray(nrPRBS(cinit, grown), dtype=np.int8)
            self._store(cinit, seq)
        self._seq[cinit] = seq
        return seq


GOLD = GoldCache()


def dmrs_bits(slot, symbol, nid, n):
    """The six bits c(6n) .. c(6n + 5) of RB index n, as a list."""
    seq = GOLD.bits(c_init(slot, symbol, nid), 6 * n + 6)
    return [int(b) for b in seq[6 * n:6 * n + 6]]


def dmrs_symbols(slot, symbol, nid, n):
    """The three DMRS symbols (s0 + j s1) / sqrt(2) of RB index n."""
    b = dmrs_bits(slot, symbol, nid, n)
    return np.array([((1 - 2 * b[2 * g]) + 1j * (1 - 2 * b[2 * g + 1])) / np.sqrt(2)
                     for g in range(3)])


# descriptors

@dataclass
class Descriptor:
    valid: int = 0
    ref: int = 0
    gran: int = 0
    width: int = 0
    dur: int = 0
    bundle: int = 0
    nid: int = 0
    bwp_start: int = 0
    first: int = 0
    bitmap: int = 0

    @classmethod
    def from_words(cls, words):
        w0, w1, w2, w3 = words
        return cls(valid=w0 & 1, ref=(w0 >> 1) & 1, gran=(w0 >> 2) & 1, width=(w0 >> 3) & 3,
                   dur=(w0 >> 5) & 3, bundle=(w0 >> 7) & 3, nid=(w0 >> 16) & 0xFFFF,
                   bwp_start=w1 & 0xFFF, first=(w1 >> 16) & 0x1FF,
                   bitmap=(w2 & 0xFFFFFFFF) | (w3 & 0x1FFF) << 32)

    def words(self):
        w0 = (self.valid | self.ref << 1 | self.gran << 2 | self.width << 3 | self.dur << 5
              | self.bundle << 7 | self.nid << 16)
        w1 = self.bwp_start | self.first << 16
        return [w0, w1, self.bitmap & 0xFFFFFFFF, (self.bitmap >> 32) & 0x1FFF]

    def member(self, prb):
        if prb < self.first:
            return False
        q = (prb - self.first) // 6
        return q < BITMAP_GROUPS and (self.bitmap >> q) & 1 == 1

    def bundle_width(self):
        size = BUNDLE_CODES[self.bundle]
        duration = max(self.dur, 1)
        return size // duration if size % duration == 0 else 1

    def rb_index(self, prb):
        return prb - self.first if self.ref else self.bwp_start + prb


def descriptor_words(valid=1, ref=0, gran=0, width=1, dur=1, bundle=2, nid=0, bwp_start=0,
                     first=0, bitmap=(1 << BITMAP_GROUPS) - 1):
    """Descriptor words from field values (codes as in the register table)."""
    return Descriptor(valid, ref, gran, width, dur, bundle, nid, bwp_start, first, bitmap).words()


# scale and tracker

def llr_scale_of(x, sigma2):
    """(M, e) of the specification for LLR_SCALE x and variance sigma2 > 0."""
    if x == 0:
        return 0, 0
    q0 = (x << 7) // sigma2
    if q0 >= 1 << 15:
        return min(q0, 0xFFFF), 0
    for e in range(1, 48):
        q = (x << (7 + e)) // sigma2
        if q >= 1 << 15:
            return q, e
    return (x << (7 + 47)) // sigma2, 47


# the estimator and equalizer of one precoding unit

def estimate_unit(groups, bits, antennas, width):
    """Per-RE channel estimates and noise samples of one unit.

    groups: int64 [A, J, 4, 2] REs of the unit's groups in order (J = 3 x PRBs).
    bits:   int64 [J, 2] DMRS bits b0, b1 of each group.
    Returns (payload y [A, J, 3, 2], H [A, J, 3, 2], LS [A, J, 2], noise sum, count).
    """
    y = groups[:antennas]
    count_j = y.shape[1]
    s0 = (1 - 2 * bits[:, 0])[None, :]
    s1 = (1 - 2 * bits[:, 1])[None, :]
    y_i = y[:, :, 1, 0]
    y_q = y[:, :, 1, 1]
    ls = np.zeros((antennas, count_j, 2), dtype=np.int64)
    ls[:, :, 0] = sat(round_shift(s0 * y_i + s1 * y_q, 1), 16)
    ls[:, :, 1] = sat(round_shift(s0 * y_q - s1 * y_i, 1), 16)

    half = (width - 1) // 2
    h = np.zeros_like(ls)
    for j in range(count_j):
        lo = max(0, j - half)
        hi = min(count_j - 1, j + half)
        m = hi - lo + 1
        total = ls[:, lo:hi + 1, :].sum(axis=1)
        h[:, j, :] = sat(round_shift(total * RECIPROCAL[m], 15), 16)

    est = np.zeros((antennas, count_j, 3, 2), dtype=np.int64)
    for j in range(count_j):
        if j == 0:
            est[:, j, 0, :] = h[:, 0, :]
        else:
            est[:, j, 0, :] = round_shift(h[:, j - 1, :] + 3 * h[:, j, :], 2)
        if j == count_j - 1:
            est[:, j, 1, :] = h[:, j, :]
            est[:, j, 2, :] = h[:, j, :]
        else:
            est[:, j, 1, :] = round_shift(3 * h[:, j, :] + h[:, j + 1, :], 2)
            est[:, j, 2, :] = round_shift(h[:, j, :] + h[:, j + 1, :], 1)

    payload = y[:, :, [0, 2, 3], :]
    diff = ls[:, 1:, :] - ls[:, :-1, :]
    noise_sum = int((diff[:, :, 0] ** 2 + diff[:, :, 1] ** 2).sum())
    noise_count = antennas * (count_j - 1)
    return payload, est, ls, noise_sum, noise_count


def equalize(payload, est, mant, shift):
    """LLRs [J, 3, 2] and the number saturated, from y and H of the unit."""
    y_i = payload[..., 0]
    y_q = payload[..., 1]
    h_i = est[..., 0]
    h_q = est[..., 1]
    z = np.zeros(payload.shape[1:], dtype=np.int64)
    z[..., 0] = (h_i * y_i + h_q * y_q).sum(axis=0)
    z[..., 1] = (h_i * y_q - h_q * y_i).sum(axis=0)
    t = sat(round_shift(z, shift), 16)
    llr = round_shift(t * mant, 15)
    saturated = int(np.count_nonzero((llr < -31) | (llr > 31)))
    return np.clip(llr, -31, 31), saturated


# model state

@dataclass
class CellSettings:
    cfg: int = 0
    llr_scale: int = LLR_SCALE_RESET
    noise_init: int = NOISE_INIT_RESET
    descs: list = field(default_factory=lambda: [[0, 0, 0, 0] for _ in range(CORESETS)])

    def copy(self):
        return CellSettings(self.cfg, self.llr_scale, self.noise_init,
                            [list(w) for w in self.descs])

    @property
    def enable(self):
        return self.cfg & 1

    @property
    def antennas(self):
        return ANTENNA_CODES[(self.cfg >> 1) & 3]

    @property
    def alpha(self):
        return (self.cfg >> 3) & 0xF


@dataclass
class OutBeat:
    tuser: int
    tlast: int
    tdata: int
    run_last_cycle: int = -1
    kind: str = "data"

    def describe(self):
        f = split_llr_tuser(self.tuser)
        return ("cell %d slot %d sym %d reg %d re %d nre %d tlast %d llrs %s"
                % (f["cell"], f["slot"], f["symbol"], f["reg"], f["re"], f["nre"], self.tlast,
                   unpack_llrs(self.tdata)[:2 * f["nre"]]))


class Run:
    def __init__(self, key, cycle):
        self.cell, self.slot, self.symbol, self.coreset = key
        self.key = key
        self.first_cycle = cycle
        self.last_cycle = cycle
        self.dropped = False
        self.error = False
        self.closed = False
        self.antennas = 1
        self.desc = None
        self.width = 1
        self.scale = (0, 0)
        self.framing_counted = False
        self.prb = None
        self.group = 0
        self.groups = []
        self.last_whole = None
        self.released = []


class CeqModel:
    def __init__(self):
        self.out = []
        self.closes = []
        self.starts = []
        self.reset()

    # reset and registers

    def reset(self):
        self.ctrl = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.noise_floor = FLOOR_RESET
        self.shadow = [CellSettings() for _ in range(CELLS)]
        self.active = [CellSettings() for _ in range(CELLS)]
        self.commit_at = [None] * CELLS
        self.has_prev = [False] * CELLS
        self.prev_slot = [0] * CELLS
        self.forget_at = [0] * CELLS
        self.sigma2 = [0] * CELLS
        self.scale = [None] * CELLS
        self.noise_sum = [0] * CELLS
        self.noise_count = [0] * CELLS
        self.dropped = [0] * CELLS
        self.framing = [0] * CELLS
        self.overlap = [0] * CELLS
        self.saturated = [0] * CELLS
        self.bitmap = [0] * CELLS
        self.bitmap_tag = [None] * CELLS
        self.run = None
        self.limit_notes = []

    def _floor(self):
        return max(self.noise_floor, 1)

    def _event(self, bit):
        self.irq_status |= 1 << bit

    def _count16(self, counters, cell):
        counters[cell] = min(counters[cell] + 1, 0xFFFF)

    def _recompute(self, cell):
        if self.sigma2[cell] == 0:
            self.scale[cell] = None
        else:
            self.scale[cell] = llr_scale_of(self.active[cell].llr_scale, self.sigma2[cell])

    def _copy(self, cell):
        was_enabled = self.active[cell].enable
        self.active[cell] = self.shadow[cell].copy()
        self.commit_at[cell] = None
        self._event(IRQ_COMMIT)
        if self.active[cell].enable and not was_enabled:
            self.sigma2[cell] = max(self.active[cell].noise_init, self._floor())
            self.noise_sum[cell] = 0
            self.noise_count[cell] = 0
        if not self.active[cell].enable:
            self.has_prev[cell] = False
        self._recompute(cell)

    def _copies_at_once(self, cycle):
        """Copies of cells without a previous run whose COMMIT completed at or before cycle."""
        for cell in range(CELLS):
            t = self.commit_at[cell]
            if t is None or self.has_prev[cell]:
                continue
            if max(t, self.forget_at[cell]) <= cycle:
                self._copy(cell)

    def _forget_all(self, cycle):
        for cell in range(CELLS):
            self.has_prev[cell] = False
            self.forget_at[cell] = cycle

    @staticmethod
    def decode(addr):
        """(kind, cell, index) of a byte address, kind None when unmapped."""
        a = addr & 0xFFC
        if a < 0x020:
            return ("global", None, a)
        if CELL_BASE <= a < CELL_BASE + CELLS * CELL_STRIDE:
            cell = (a - CELL_BASE) // CELL_STRIDE
            offset = a & (CELL_STRIDE - 1)
            if offset <= CR_SATURATED:
                return ("cell", cell, offset)
            return (None, None, None)
        if DESC_BASE <= a < DESC_BASE + CELLS * CORESETS * DESC_STRIDE:
            index = (a - DESC_BASE) // DESC_STRIDE
            return ("desc", index // CORESETS, (index % CORESETS, (a >> 2) & 3))
        return (None, None, None)

    def apb_write(self, cycle, addr, data):
        """An APB write that completes in cycle; returns pslverr."""
        self._copies_at_once(cycle - 1)
        data &= 0xFFFFFFFF
        kind, cell, index = self.decode(addr)
        if kind is None:
            return 1
        if kind == "global":
            if index in (REG_ID, REG_VERSION, REG_STATUS):
                return 1
            if index == REG_CTRL:
                self.ctrl = data & 1
                if not self.ctrl:
                    self._forget_all(cycle)
            elif index == REG_IRQ_STATUS:
                self.irq_status &= ~data & 0x1F
            elif index == REG_IRQ_ENABLE:
                self.irq_enable = data & 0x1F
            elif index == REG_COMMIT:
                for c in range(CELLS):
                    if (data >> c) & 1 and self.commit_at[c] is None:
                        self.commit_at[c] = cycle
            elif index == REG_NOISE_FLOOR:
                self.noise_floor = data
            return 0
        if kind == "cell":
            shadow = self.shadow[cell]
            if index == CR_CELL_CFG:
                shadow.cfg = data & CELL_CFG_MASK
            elif index == CR_LLR_SCALE:
                shadow.llr_scale = data & LLR_SCALE_MASK
            elif index == CR_NOISE_INIT:
                shadow.noise_init = data
            elif index in (CR_NOISE_EST, CR_NOISE_SCALE):
                return 1
            elif index == CR_DROPPED:
                self.dropped[cell] = 0
            elif index == CR_FRAMING:
                self.framing[cell] = 0
            elif index == CR_OVERLAP:
                self.overlap[cell] = 0
            elif index == CR_SATURATED:
                self.saturated[cell] = 0
            else:
                return 1
            return 0
        coreset, word = index
        self.shadow[cell].descs[coreset][word] = data & DESC_WORD_MASK[word]
        return 0

    def status(self):
        run_open = 1 << self.run.cell if self.run is not None else 0
        commit = sum(1 << c for c in range(CELLS) if self.commit_at[c] is not None)
        return run_open | commit << 8

    def irq(self):
        return int(self.irq_status & self.irq_enable != 0)

    def apb_read(self, cycle, addr):
        """(prdata, pslverr) of a read in cycle, exact at a quiescent point."""
        self._copies_at_once(cycle - 1)
        kind, cell, index = self.decode(addr)
        if kind is None:
            return 0, 1
        if kind == "global":
            value = {REG_ID: ID_VALUE, REG_VERSION: VERSION_VALUE, REG_CTRL: self.ctrl,
                     REG_STATUS: self.status(), REG_IRQ_STATUS: self.irq_status,
                     REG_IRQ_ENABLE: self.irq_enable,
                     REG_COMMIT: sum(1 << c for c in range(CELLS)
                                     if self.commit_at[c] is not None),
                     REG_NOISE_FLOOR: self.noise_floor}[index]
            return value, 0
        if kind == "cell":
            shadow = self.shadow[cell]
            if index == CR_NOISE_SCALE:
                mant, shift = self.scale[cell] if self.scale[cell] else (0, 0)
                return mant | shift << 16, 0
            value = {CR_CELL_CFG: shadow.cfg, CR_LLR_SCALE: shadow.llr_scale,
                     CR_NOISE_INIT: shadow.noise_init, CR_NOISE_EST: self.sigma2[cell],
                     CR_DROPPED: self.dropped[cell], CR_FRAMING: self.framing[cell],
                     CR_OVERLAP: self.overlap[cell], CR_SATURATED: self.saturated[cell]}[index]
            return value, 0
        coreset, word = index
        return self.shadow[cell].descs[coreset][word], 0

    def read_is_defined(self, addr):
        """False for NOISE_SCALE of a cell whose sigma2 is still 0 (no scale defined)."""
        kind, cell, index = self.decode(addr)
        return not (kind == "cell" and index == CR_NOISE_SCALE and self.scale[cell] is None)

    # RE stream

    def beat(self, cycle, tuser, tlast, tdata):
        f = split_re_tuser(tuser)
        key = (f["cell"], f["slot"], f["symbol"], f["coreset"])
        end = f["run_end"] or tlast
        run = self.run

        if run is not None and run.key != key:
            if not run.dropped and not run.error:
                self._framing(run)
            self._close(run)
            self.run = run = None

        if run is None:
            run = self._start(cycle, key)
            self.run = run
        if not run.error:
            run.last_cycle = cycle

        released_close = False
        if not run.dropped and not run.error:
            released_close = self._frame(run, f, tdata, end, tlast)

        if end:
            self._close(run)
            self.run = None
        if tlast:
            self._symbol_close(run, f["cell"], released_close, cycle)

    def _start(self, cycle, key):
        cell, slot, symbol, coreset = key
        run = Run(key, cycle)
        self.starts.append((cycle, cell))

        if self.bitmap_tag[cell] != (slot, symbol):
            self.bitmap[cell] = 0
            self.bitmap_tag[cell] = (slot, symbol)

        self._copies_at_once(cycle)
        pending = self.commit_at[cell]
        if (pending is not None and pending <= cycle and self.has_prev[cell]
                and self.prev_slot[cell] != slot):
            self._copy(cell)

        active = self.active[cell]
        counts = self.ctrl and active.enable
        if counts:
            self.has_prev[cell] = True
            self.prev_slot[cell] = slot
        desc = Descriptor.from_words(active.descs[coreset]) if coreset < CORESETS else None
        if not counts or desc is None or not desc.valid:
            run.dropped = True
            self._count16(self.dropped, cell)
            self._event(IRQ_DROPPED)
            return run

        run.antennas = active.antennas
        run.desc = desc
        run.width = WIDTH_CODES[desc.width]
        run.scale = self.scale[cell] if self.scale[cell] else (0, 0)
        if self.scale[cell] is None:
            self.limit_notes.append("run of cell %d at cycle %d with no scale (sigma2 = 0)"
                                    % (cell, cycle))
        return run

    def _framing(self, run):
        """Framing error: the run closes at its last whole PRB and stays open until run end."""
        run.error = True
        run.prb = None
        run.groups = []
        if not run.framing_counted:
            run.framing_counted = True
            self._count16(self.framing, run.cell)
            self._event(IRQ_FRAMING)
        self._close(run)

    def _frame(self, run, f, tdata, end, tlast):
        """Framing of one beat of a processed run; True when it releases a PRB with tlast."""
        prb = f["prb"]
        group = f["group"]
        if run.prb is None:
            ok = group == 0 and (run.last_whole is None or prb > run.last_whole)
        else:
            ok = group == run.group + 1 and prb == run.prb
        ok = ok and run.desc.member(prb)
        if ok and end and group < 2:
            ok = False
        if not ok:
            self._framing(run)
            return False

        run.groups.append(unpack_re_tdata(tdata))
        if group < 2:
            run.prb = prb
            run.group = group
            return False

        run.prb = None
        run.last_whole = prb
        cell = run.cell
        if (self.bitmap[cell] >> prb) & 1:
            self._count16(self.overlap, cell)
            self._event(IRQ_OVERLAP)
            run.groups = []
            return False
        self.bitmap[cell] |= 1 << prb
        run.released.append([prb, np.stack(run.groups), False])
        run.groups = []
        if tlast:
            run.released[-1][2] = True
            return True
        return False

    def _symbol_close(self, run, cell, released_close, cycle):
        self.closes.append((cycle, cell, released_close))
        if not released_close:
            zero = None
            for p in range(NPRB):
                if not (self.bitmap[cell] >> p) & 1:
                    zero = p
                    break
            if zero is not None:
                header = (cell, run.slot, run.symbol)
                self.out.append(OutBeat(llr_tuser(*header, zero, 0, 8), 0, 0, cycle, "marker"))
                self.out.append(OutBeat(llr_tuser(*header, zero, 8, 1), 1, 0, cycle, "marker"))
        self.bitmap[cell] = 0
        self._update(cell)

    def _update(self, cell):
        count = self.noise_count[cell]
        total = self.noise_sum[cell]
        self.noise_sum[cell] = 0
        self.noise_count[cell] = 0
        if count >= 1 << 12 or total >= 1 << 45:
            self.limit_notes.append("noise sums of cell %d past their width (count %d)"
                                    % (cell, count))
        if count == 0:
            self._recompute(cell)
            return
        measured = min(total // (2 * count), (1 << 32) - 1)
        sigma2 = self.sigma2[cell]
        nxt = sigma2 + ((measured - sigma2) >> self.active[cell].alpha)
        floor = self._floor()
        if nxt < floor:
            self._event(IRQ_FLOOR)
        self.sigma2[cell] = max(nxt, floor)
        self._recompute(cell)

    def _close(self, run):
        """Run end: unit split, estimate, equalize, pack."""
        if run.closed:
            return
        run.closed = True
        if run.dropped or not run.released:
            return
        desc = run.desc
        units = []
        previous = None
        w = desc.bundle_width()
        for entry in run.released:
            prb = entry[0]
            new = (previous is None or prb != previous + 1
                   or (desc.gran == 0 and (prb - desc.first) % w == 0))
            if new:
                units.append([])
            units[-1].append(entry)
            previous = prb

        cell = run.cell
        mant, shift = run.scale
        prb_llrs = []
        for unit in units:
            groups = np.concatenate([e[1] for e in unit], axis=0)
            groups = np.transpose(groups, (1, 0, 2, 3))
            bits = []
            for e in unit:
                b = dmrs_bits(run.slot, run.symbol, desc.nid, desc.rb_index(e[0]))
                bits.extend([[b[0], b[1]], [b[2], b[3]], [b[4], b[5]]])
            payload, est, _, noise_sum, noise_count = estimate_unit(
                groups, np.array(bits, dtype=np.int64), run.antennas, run.width)
            self.noise_sum[cell] += noise_sum
            self.noise_count[cell] += noise_count
            llrs, saturated = equalize(payload, est, mant, shift)
            self.saturated[cell] = min(self.saturated[cell] + saturated, (1 << 32) - 1)
            for u, e in enumerate(unit):
                prb_llrs.append((e[0], llrs[3 * u:3 * u + 3].reshape(9, 2), e[2]))

        self._pack(run, prb_llrs)

    def _pack(self, run, prb_llrs):
        header = (run.cell, run.slot, run.symbol)
        pending = []

        def send(tlast):
            reg, re = pending[0][0], pending[0][1]
            llrs = []
            for entry in pending:
                llrs.extend(entry[2])
            llrs.extend([0] * (16 - len(llrs)))
            self.out.append(OutBeat(llr_tuser(*header, reg, re, len(pending)), tlast,
                                    pack_llrs(llrs), run.last_cycle))
            pending.clear()

        for i, (prb, llrs, carries_close) in enumerate(prb_llrs):
            for r in range(9):
                pending.append((prb, r, [int(llrs[r][0]), int(llrs[r][1])]))
                if len(pending) == 8:
                    send(carries_close and r == 8)
            last = i == len(prb_llrs) - 1
            if pending and (last or prb_llrs[i + 1][0] != prb + 1):
                send(carries_close)

    def flush(self):
        """Close the open run as at run end, for the output in flight at a reset."""
        if self.run is not None:
            self._close(self.run)
            self.run = None
