#!/usr/bin/env python3
"""Stimulus for the kpd_ceq testbench, from a scenario JSON file or a random seed.

Use from other benches:

    from gen_ceq_case import Builder, random_scenario
    builder = Builder(scenario_dict)    # scenario as in dv/tests/cases/ceq/*.json
    builder.build()
    builder.write(stim_path, meta_path)
    builder.transmitter                 # the channel and transmitter state

A stimulus file has one command a line. The A (APB), S (RE stream) and R
(LLR tready) commands go to their own threads, Y, Q, X and E hold all three
threads together:

    A W addr data        APB write
    A R addr q           APB read, q = 1 at a quiescent point
    A I n                n idle cycles
    S B gap tuser tlast tdata
    S I n
    R L n / R H n        tready low / high for n cycles
    Y id                 barrier
    Q n                  barrier, then wait until both streams were idle n cycles
    X n e                barrier, then rst_n low n cycles (e = 1: the next APB
                         access completes in the first cycle after the reset)
    E                    end
"""

import argparse
import json
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import ceq_model as cm  # noqa: E402
from py3gpp import nrSymbolModulate  # noqa: E402

FFT_SIZE = 4096
QUIET_CYCLES = 300


def bitmap_of(groups):
    """Bitmap from "all", a list of group numbers, or {"alternate": 0 or 1}, {"holes": [...]}."""
    full = (1 << cm.BITMAP_GROUPS) - 1
    if groups == "all" or groups is None:
        return full
    if isinstance(groups, int):
        return groups & full
    if isinstance(groups, dict):
        count = groups.get("count", cm.BITMAP_GROUPS)
        base = (1 << count) - 1
        if "alternate" in groups:
            return sum(1 << g for g in range(count) if g % 2 == groups["alternate"])
        if "holes" in groups:
            return base & ~sum(1 << g for g in groups["holes"])
        return base
    return sum(1 << g for g in groups)


class Transmitter:
    """PDCCH REs of the runs: QPSK payload, DMRS, precoder phase, channel, noise."""

    def __init__(self, rng, amplitude=4096, snr_db=None, channel="multipath", antennas=4):
        self.rng = rng
        self.amplitude = amplitude
        self.snr_db = snr_db
        self.channel = {}
        self.kind = channel
        self.antennas = antennas
        self.phases = {}
        self.sent = {}
        self.pairs = {}

    def kind_of(self, cell):
        """"multipath", "flat" or {"rotate": angle}, or a dict of those by cell number."""
        kind = self.kind
        if isinstance(kind, dict) and "rotate" not in kind:
            kind = kind.get(str(cell), "multipath")
        return kind

    def ideal(self, cell):
        kind = self.kind_of(cell)
        return kind == "flat" or isinstance(kind, dict)

    def response(self, cell):
        """Per-antenna response over the 3300 subcarriers of the BWP."""
        if cell not in self.channel:
            k = np.arange(cm.NPRB * 12)
            h = np.zeros((cm.ANTENNAS, len(k)), dtype=complex)
            kind = self.kind_of(cell)
            for a in range(cm.ANTENNAS):
                if kind == "flat":
                    h[a] = 1.0
                elif isinstance(kind, dict):
                    h[a] = np.exp(1j * (kind["rotate"] + 0.5 * a))
                else:
                    taps = int(self.rng.integers(2, 5))
                    delays = np.sort(self.rng.integers(0, 48, size=taps))
                    delays[0] = 0
                    power = np.exp(-np.arange(taps) / 1.5)
                    gains = (self.rng.normal(size=taps) + 1j * self.rng.normal(size=taps))
                    gains *= np.sqrt(power / 2 / power.sum())
                    for g, d in zip(gains, delays):
                        h[a] += g * np.exp(-2j * np.pi * k * d / FFT_SIZE)
            self.channel[cell] = h
        return self.channel[cell]

    def precoder(self, cell, slot, symbol, coreset, desc, prb, block):
        if self.ideal(cell):
            return 1.0
        if desc.gran == 0:
            unit = ("bundle", (prb - desc.first) // desc.bundle_width())
        else:
            unit = ("block", block)
        key = (cell, slot, symbol, coreset, unit)
        if key not in self.phases:
            self.phases[key] = np.exp(2j * np.pi * self.rng.random())
        return self.phases[key]

    def prb_groups(self, cell, slot, symbol, coreset, desc, prb, block):
        """Beats of one PRB: three int arrays [4 antennas, 4 REs, 2] and the payload bits."""
        bits = self.rng.integers(0, 2, size=18)
        payload = np.asarray(nrSymbolModulate(bits, "qpsk"))
        reference = cm.dmrs_symbols(slot, symbol, desc.nid, desc.rb_index(prb))
        signs = cm.dmrs_bits(slot, symbol, desc.nid, desc.rb_index(prb))
        counts = self.pairs.setdefault(str(cell), [0, 0, 0, 0])
        for g in range(3):
            counts[2 * signs[2 * g] + signs[2 * g + 1]] += 1
        x = np.zeros(12, dtype=complex)
        x[[0, 2, 3, 4, 6, 7, 8, 10, 11]] = payload
        x[[1, 5, 9]] = reference
        h = self.response(cell)[:, 12 * prb:12 * prb + 12]
        y = h * self.precoder(cell, slot, symbol, coreset, desc, prb, block) * x[None, :]
        if self.snr_db is not None:
            sigma = np.sqrt(10 ** (-self.snr_db / 10) / 2)
            y = y + sigma * (self.rng.normal(size=y.shape) + 1j * self.rng.normal(size=y.shape))
        scaled = np.round(y * self.amplitude)
        re_part = np.clip(scaled.real, -32768, 32767).astype(np.int64)
        im_part = np.clip(scaled.imag, -32768, 32767).astype(np.int64)
        groups = []
        for g in range(3):
            s = np.zeros((cm.ANTENNAS, 4, 2), dtype=np.int64)
            s[:, :, 0] = re_part[:, 4 * g:4 * g + 4]
            s[:, :, 1] = im_part[:, 4 * g:4 * g + 4]
            groups.append(s)
        self.sent.setdefault((cell, slot, symbol, prb), [int(b) for b in bits])
        return groups


class Stimulus:
    def __init__(self):
        self.lines = []
        self.barriers = 0
        self.apb_count = 0
        self.beat_count = 0

    def apb_write(self, addr, data):
        self.lines.append("A W %03x %08x" % (addr, data & 0xFFFFFFFF))
        self.apb_count += 1
        return self.apb_count - 1

    def apb_read(self, addr, quiet=0):
        self.lines.append("A R %03x %d" % (addr, quiet))
        self.apb_count += 1
        return self.apb_count - 1

    def apb_idle(self, n):
        if n > 0:
            self.lines.append("A I %d" % n)

    def beat(self, gap, tuser, tlast, tdata):
        self.lines.append("S B %d %08x %d %0128x" % (gap, tuser, tlast, tdata))
        self.beat_count += 1
        return self.beat_count - 1

    def stream_idle(self, n):
        if n > 0:
            self.lines.append("S I %d" % n)

    def ready(self, level, n):
        if n > 0:
            self.lines.append("R %s %d" % ("H" if level else "L", n))

    def barrier(self):
        self.barriers += 1
        self.lines.append("Y %d" % self.barriers)

    def quiesce(self, n=QUIET_CYCLES):
        self.lines.append("Q %d" % n)

    def reset(self, n, early=0):
        self.lines.append("X %d %d" % (n, early))

    def end(self):
        self.lines.append("E")


def global_reads():
    return [cm.REG_ID, cm.REG_VERSION, cm.REG_CTRL, cm.REG_STATUS, cm.REG_IRQ_STATUS,
            cm.REG_IRQ_ENABLE, cm.REG_COMMIT, cm.REG_NOISE_FLOOR]


def cell_reads(cell):
    base = cm.CELL_BASE + cm.CELL_STRIDE * cell
    return [base + off for off in (cm.CR_CELL_CFG, cm.CR_LLR_SCALE, cm.CR_NOISE_INIT,
                                   cm.CR_NOISE_EST, cm.CR_NOISE_SCALE, cm.CR_DROPPED,
                                   cm.CR_FRAMING, cm.CR_OVERLAP, cm.CR_SATURATED)]


class Builder:
    """Turns a scenario (a list of steps) into a stimulus and its meta data."""

    def __init__(self, scenario, name="case"):
        self.scenario = scenario
        self.name = scenario.get("name", name)
        self.rng = np.random.default_rng(scenario.get("seed", 1))
        self.transmitter = Transmitter(self.rng, scenario.get("amplitude", 4096),
                                       scenario.get("snr_db"), scenario.get("channel",
                                                                            "multipath"))
        self.stim = Stimulus()
        self.descs = {}
        self.meta = {"name": self.name, "description": scenario.get("description", ""),
                     "checks": scenario.get("checks", {}), "align": [], "full_scale": [],
                     "held_writes": [], "backpressure": False, "max_cycles": 0}
        self.beats = 0

    # configuration

    def desc(self, cell, coreset):
        return self.descs.get((cell, coreset), cm.Descriptor())

    def step_desc(self, s):
        d = cm.Descriptor(valid=s.get("valid", 1), ref=s.get("ref", 0), gran=s.get("gran", 0),
                          width=cm.WIDTH_CODES.index(s.get("W", 3)),
                          dur=s.get("D", 1), bundle={2: 0, 3: 1, 6: 2}[s.get("L", 6)],
                          nid=s.get("nid", 0), bwp_start=s.get("bwp_start", 0),
                          first=s.get("first", 0), bitmap=bitmap_of(s.get("groups", "all")))
        self.descs[(s["cell"], s["coreset"])] = d
        for w, value in enumerate(d.words()):
            self.stim.apb_write(cm.DESC_BASE + cm.DESC_STRIDE * (12 * s["cell"] + s["coreset"])
                                + 4 * w, value)

    def step_cell(self, s):
        base = cm.CELL_BASE + cm.CELL_STRIDE * s["cell"]
        code = {1: 0, 2: 1, 4: 2}[s.get("antennas", 4)]
        cfg = s.get("enable", 1) | code << 1 | s.get("alpha", 0) << 3
        self.stim.apb_write(base + cm.CR_CELL_CFG, cfg)
        if "llr_scale" in s or s.get("all", True):
            self.stim.apb_write(base + cm.CR_LLR_SCALE, s.get("llr_scale", 0x400))
        if "noise_init" in s or s.get("all", True):
            self.stim.apb_write(base + cm.CR_NOISE_INIT, s.get("noise_init", 0x10000))

    # the RE stream

    def prb_list(self, cell, coreset, prbs):
        d = self.desc(cell, coreset)
        members = [p for p in range(cm.NPRB) if d.member(p)]
        if prbs == "all" or prbs is None:
            return members
        if isinstance(prbs, dict):
            chosen = members
            if "from" in prbs:
                chosen = [p for p in chosen if prbs["from"] <= p <= prbs.get("to", cm.NPRB)]
            if "step" in prbs:
                chosen = chosen[prbs.get("offset", 0)::prbs["step"]]
            if "drop" in prbs:
                chosen = [p for p in chosen if p not in prbs["drop"]]
            if "count" in prbs:
                chosen = chosen[:prbs["count"]]
            return chosen
        return list(prbs)

    def run_beats(self, run, slot, symbol, cell):
        coreset = run["coreset"]
        d = self.desc(cell, coreset)
        prbs = self.prb_list(cell, coreset, run.get("prbs"))
        beats = []
        block = 0
        previous = None
        for p in prbs:
            if previous is not None and p != previous + 1:
                block += 1
            previous = p
            groups = self.transmitter.prb_groups(cell, slot, symbol, coreset, d, p, block)
            for g in range(3):
                beats.append({"cell": cell, "slot": slot, "symbol": symbol, "coreset": coreset,
                              "prb": p, "group": g, "end": 0, "tlast": 0,
                              "data": cm.pack_re_tdata(groups[g])})
        for fault in run.get("faults", []):
            kind = fault["kind"]
            at = fault.get("at", 0)
            if at < 0:
                at += len(beats)
            if not beats:
                break
            if kind != "truncate":
                at = max(0, min(at, len(beats) - 1))
            if kind == "drop":
                del beats[at]
            elif kind == "repeat":
                beats.insert(at, dict(beats[at]))
            elif kind == "set":
                beats[at] = dict(beats[at], **{k: v for k, v in fault.items()
                                               if k not in ("kind", "at")})
            elif kind == "insert":
                new = dict(beats[min(at, len(beats) - 1)])
                new.update({k: v for k, v in fault.items() if k not in ("kind", "at")})
                beats.insert(at, new)
            elif kind == "truncate":
                del beats[at:]
        if beats and run.get("run_end", True):
            beats[-1]["end"] = 1
        if beats and run.get("end_at") is not None:
            beats[run["end_at"]]["end"] = 1
        return beats

    def send(self, beats, gap=0):
        for b in beats:
            if isinstance(gap, str):
                g = int(self.rng.integers(0, int(gap.split(":")[1]) + 1))
            elif isinstance(gap, list):
                g = int(self.rng.integers(gap[0], gap[1] + 1))
            else:
                g = gap
            tuser = cm.re_tuser(b["cell"], b["slot"], b["symbol"], b["coreset"], b["prb"],
                                b["group"], b["end"])
            self.stim.beat(g, tuser, b["tlast"], b["data"])
            self.beats += 1

    def symbol_beats(self, s):
        """Beats of the runs of one symbol of one cell, tlast on the last beat."""
        beats = []
        for run in s["runs"]:
            beats.extend(self.run_beats(run, s["slot"], s["symbol"], s["cell"]))
        if beats and s.get("tlast", True):
            beats[-1]["tlast"] = 1
        return beats

    def step_symbols(self, s):
        """Symbols of several cells, symbol by symbol (the load pattern)."""
        for symbol in s["symbols"]:
            for cell in s["cells"]:
                runs = [dict(r) for r in s["runs"]]
                beats = self.symbol_beats({"cell": cell, "slot": s["slot"], "symbol": symbol,
                                           "runs": runs, "tlast": s.get("tlast", True)})
                self.send(beats, s.get("gap", 0))

    def quiet_reads(self, cells=range(cm.CELLS), extra=()):
        self.stim.quiesce()
        for addr in global_reads():
            self.stim.apb_read(addr, 1)
        for c in cells:
            for addr in cell_reads(c):
                self.stim.apb_read(addr, 1)
        for addr in extra:
            self.stim.apb_read(addr, 1)
        self.stim.barrier()

    def step_sync_commit(self, s):
        """COMMIT write completing offset cycles after the first beat of the next run."""
        offset = s["offset"]
        self.stim.quiesce()
        self.stim.barrier()
        if offset >= 1:
            idle, gap = offset - 1, 0
        else:
            idle, gap = 0, 1 - offset
        self.stim.apb_idle(idle)
        apb = self.stim.apb_write(cm.REG_COMMIT, sum(1 << c for c in s["cells"]))
        beats = self.symbol_beats(s["symbol"])
        first = self.stim.beat_count
        self.send(beats[:1], gap)
        self.send(beats[1:], 0)
        self.meta["align"].append({"apb": apb, "beat": first, "offset": offset})

    def step_held_write(self, s):
        """APB writes placed around the first beat of the symbol right after a tlast.

        s["symbol"] ends with tlast and starts its cell's noise update, and the
        first beat of s["next"] is taken in the cycle after it. Each write
        [addr, data, at] completes at cycles after that take: below 0 before
        it, 0 in the same cycle, 1 or more while the beat is held.
        """
        self.stim.quiesce()
        self.stim.barrier()
        closing = self.symbol_beats(s["symbol"])
        held = self.symbol_beats(s["next"])
        if not closing or len(held) < 2 or s["symbol"]["cell"] != s["next"]["cell"]:
            raise ValueError("held_write needs a closing symbol and a held run of two beats "
                             "of the same cell")

        # the first closing beat is taken when the barrier opens, one beat a cycle after it
        writes = []
        previous = None
        for addr, data, at in s["writes"]:
            if previous is None:
                idle = len(closing) + at - 1
            else:
                idle = at - previous - 2
            if idle < 0:
                raise ValueError("held_write: a write at %d cannot be placed" % at)
            self.stim.apb_idle(idle)
            writes.append({"apb": self.stim.apb_write(addr, data), "at": at})
            previous = at

        self.send(closing, 0)
        first = self.stim.beat_count
        self.send(held, 0)
        self.meta["held_writes"].append({"beat": first, "writes": writes})

    def build(self):
        st = self.stim
        for s in self.scenario["steps"]:
            op = s["op"]
            if op == "ctrl":
                st.apb_write(cm.REG_CTRL, s.get("enable", 1))
            elif op == "cell":
                self.step_cell(s)
            elif op == "desc":
                self.step_desc(s)
            elif op == "commit":
                st.apb_write(cm.REG_COMMIT, sum(1 << c for c in s["cells"]))
            elif op == "write":
                st.apb_write(s["addr"], s["data"])
            elif op == "read":
                st.apb_read(s["addr"], s.get("quiet", 0))
            elif op == "floor":
                st.apb_write(cm.REG_NOISE_FLOOR, s["value"])
            elif op == "irq_enable":
                st.apb_write(cm.REG_IRQ_ENABLE, s.get("value", 0x1F))
            elif op == "apb_idle":
                st.apb_idle(s["cycles"])
            elif op == "idle":
                st.stream_idle(s["cycles"])
            elif op == "barrier":
                st.barrier()
            elif op == "quiesce":
                st.quiesce(s.get("cycles", QUIET_CYCLES))
            elif op == "check":
                self.quiet_reads(s.get("cells", range(cm.CELLS)), s.get("extra", ()))
            elif op == "run":
                beats = self.run_beats(s, s["slot"], s["symbol"], s["cell"])
                if beats and s.get("tlast"):
                    beats[-1]["tlast"] = 1
                self.send(beats, s.get("gap", 0))
            elif op == "symbol":
                self.send(self.symbol_beats(s), s.get("gap", 0))
            elif op == "symbols":
                self.step_symbols(s)
            elif op == "ready":
                self.step_ready(s)
            elif op == "reset":
                st.reset(s.get("cycles", 4), s.get("apb_early", 0))
            elif op == "burst":
                tuser = cm.re_tuser(s["cell"], s.get("slot", 0), s.get("symbol", 0), s["coreset"],
                                    s.get("prb", 0), s.get("group", 0), 1)
                for _ in range(s["count"]):
                    st.beat(0, tuser, 0, 0)
                self.beats += s["count"]
            elif op == "at":
                st.barrier()
                st.apb_idle(s["cycles"])
                for addr, data in s["writes"]:
                    st.apb_write(addr, data)
            elif op == "sync_commit":
                self.step_sync_commit(s)
            elif op == "held_write":
                self.step_held_write(s)
            elif op == "full_scale":
                self.meta["full_scale"].append(s["cells"])
            else:
                raise ValueError("unknown step %r" % op)
        self.quiet_reads(extra=self.scenario.get("final_reads", ()))
        st.end()
        self.meta["max_cycles"] = 200000 + 40 * self.beats + self.meta.get("stall_cycles", 0)
        self.meta["dmrs_pairs"] = self.transmitter.pairs
        self.meta["sent"] = {"%d,%d,%d,%d" % k: v for k, v in self.transmitter.sent.items()}

    def step_ready(self, s):
        self.meta["backpressure"] = True
        if "low" in s:
            self.stim.ready(0, s["low"])
            self.meta["stall_cycles"] = self.meta.get("stall_cycles", 0) + s["low"]
        if "high" in s:
            self.stim.ready(1, s["high"])
        if "random" in s:
            pct = s.get("pct", 50)
            left = s["random"]
            while left > 0:
                level = int(self.rng.random() * 100 < pct)
                n = int(min(left, self.rng.integers(1, s.get("burst", 8) + 1)))
                self.stim.ready(level, n)
                left -= n

    def write(self, stim_path, meta_path):
        with open(stim_path, "w") as f:
            f.write("H %d\n" % self.meta["max_cycles"])
            f.write("\n".join(self.stim.lines) + "\n")
        with open(meta_path, "w") as f:
            json.dump(self.meta, f)


# constrained-random scenarios

def random_scenario(seed):
    rng = np.random.default_rng(1000 + seed)
    steps = []
    cells = list(range(int(rng.integers(1, 5))))
    steps.append({"op": "irq_enable", "value": int(rng.integers(0, 32))})
    if rng.random() < 0.3:
        steps.append({"op": "floor", "value": int(rng.choice([1, 100, 5000, 1 << 20]))})
    nids = {}
    for c in cells:
        steps.append({"op": "cell", "cell": c, "enable": 1,
                      "antennas": int(rng.choice([1, 2, 4])), "alpha": int(rng.integers(0, 5)),
                      "llr_scale": int(rng.choice([0x100, 0x400, 0x1000, int(rng.integers(0,
                                                                                         65536))])),
                      "noise_init": int(rng.choice([0x10000, 0x1000, 0x400000]))})
        for k in range(int(rng.integers(1, 3))):
            coreset = k if k == 0 else int(rng.integers(1, 12))
            first = int(rng.integers(0, 60))
            nids[(c, coreset)] = True
            groups = int(rng.integers(2, 20))
            holes = [int(g) for g in rng.choice(groups, size=int(rng.integers(0, 3)),
                                                replace=False)]
            steps.append({"op": "desc", "cell": c, "coreset": coreset, "ref": int(coreset == 0),
                          "gran": int(rng.integers(0, 2)), "W": int(rng.choice([1, 3, 5, 7])),
                          "D": int(rng.integers(1, 4)), "L": int(rng.choice([2, 3, 6])),
                          "nid": int(rng.integers(0, 65536)),
                          "bwp_start": int(rng.choice([0, rng.integers(0, 300),
                                                       rng.integers(0, 4096)],
                                                      p=[0.4, 0.45, 0.15])), "first": first,
                          "groups": {"count": min(groups, (275 - first) // 6), "holes": holes}})
    steps.append({"op": "commit", "cells": cells})
    steps.append({"op": "ctrl", "enable": 1})
    steps.append({"op": "quiesce"})
    coresets = {}
    for s in steps:
        if s["op"] == "desc":
            coresets.setdefault(s["cell"], []).append(s["coreset"])

    slot = int(rng.integers(0, 80))
    for _ in range(int(rng.integers(2, 5))):
        slot = (slot + 1) % 80
        if rng.random() < 0.4:
            steps.append({"op": "ready", "random": int(rng.integers(500, 4000)),
                          "pct": int(rng.integers(20, 90))})
        if rng.random() < 0.15:
            steps.append({"op": "ready", "low": int(rng.integers(200, 2000))})
        for symbol in range(int(rng.integers(1, 4))):
            order = list(cells)
            rng.shuffle(order)
            for c in order:
                runs = []
                for coreset in coresets[c]:
                    pieces = int(rng.integers(1, 3))
                    for piece in range(pieces):
                        prbs = {"step": int(rng.choice([1, 1, 2, 3])), "offset": piece}
                        if rng.random() < 0.3:
                            prbs["count"] = int(rng.integers(1, 12))
                        run = {"coreset": coreset, "prbs": prbs}
                        if rng.random() < 0.12:
                            run["faults"] = [random_fault(rng)]
                        if rng.random() < 0.05:
                            run["run_end"] = False
                        runs.append(run)
                if rng.random() < 0.1:
                    runs.append({"coreset": int(rng.integers(12, 16)), "prbs": [0, 1]})
                gap = "random:%d" % int(rng.integers(0, 4)) if rng.random() < 0.4 else 0
                steps.append({"op": "symbol", "cell": c, "slot": slot, "symbol": symbol,
                              "runs": runs, "gap": gap})
                if rng.random() < 0.1:
                    steps.append({"op": "barrier"})
                    steps.append({"op": "write", "addr": cm.CELL_BASE + 0x40 * c + 4,
                                  "data": int(rng.integers(0, 65536))})
                    steps.append({"op": "commit", "cells": [c]})
        if rng.random() < 0.3:
            steps.append({"op": "check"})
        if rng.random() < 0.1 and len(cells) > 1:
            c = int(rng.choice(cells[1:]))
            steps.append({"op": "barrier"})
            steps.append({"op": "cell", "cell": c, "enable": 0, "all": False})
            steps.append({"op": "commit", "cells": [c]})
            steps.append({"op": "symbol", "cell": c, "slot": (slot + 1) % 80, "symbol": 0,
                          "runs": [{"coreset": coresets[c][0], "prbs": {"count": 4}}]})
            steps.append({"op": "quiesce"})
            steps.append({"op": "cell", "cell": c, "enable": 1, "all": False,
                          "antennas": int(rng.choice([1, 2, 4]))})
            steps.append({"op": "commit", "cells": [c]})
            steps.append({"op": "quiesce"})
        if rng.random() < 0.08:
            steps.append({"op": "quiesce"})
            steps.append({"op": "ctrl", "enable": 0})
            steps.append({"op": "quiesce"})
            c = int(rng.choice(cells))
            steps.append({"op": "symbol", "cell": c, "slot": slot, "symbol": 13,
                          "runs": [{"coreset": coresets[c][0], "prbs": {"count": 3}}]})
            steps.append({"op": "quiesce"})
            steps.append({"op": "ctrl", "enable": 1})
            steps.append({"op": "quiesce"})
        if rng.random() < 0.08:
            steps.append({"op": "reset", "cycles": int(rng.integers(1, 6))})
            steps.extend(s for s in steps[:steps.index({"op": "quiesce"})] if s["op"] != "quiesce")
            steps.append({"op": "quiesce"})

    # The COMMIT near a first beat is drawn last, from a stream of its own, so
    # that every seed keeps the steps and stimulus it had before this draw.
    extra = np.random.default_rng((1000 + seed, 1))
    if extra.random() < 0.4:
        steps.extend(commit_timing_steps(extra, coresets, steps, (slot + 2) % 80))
    return {"name": "random_%d" % seed, "seed": seed,
            "description": "constrained-random scenario of seed %d" % seed,
            "snr_db": float(rng.choice([5.0, 15.0, 30.0])), "channel": "multipath",
            "amplitude": int(rng.choice([1024, 4096, 12000])), "steps": steps}


def commit_timing_steps(rng, coresets, steps, slot):
    """COMMIT completing within two cycles of the first beat of a run in a new slot."""
    cells = sorted(coresets)
    descs = {(s["cell"], s["coreset"]): s for s in steps if s["op"] == "desc"}
    sent = [c for c in cells if any(set(range(descs[(c, k)]["groups"]["count"]))
                                    - set(descs[(c, k)]["groups"]["holes"]) for k in coresets[c])]
    if not sent:
        return []
    cell = int(rng.choice(sent))
    committed = [cell] + [c for c in cells if c != cell and rng.random() < 0.3]
    extra = [{"op": "quiesce"},
             {"op": "write", "addr": cm.CELL_BASE + cm.CELL_STRIDE * cell + cm.CR_LLR_SCALE,
              "data": int(rng.integers(0x80, 0x2000))}]
    if rng.random() < 0.5:
        extra.append(dict(descs[(cell, coresets[cell][0])], W=int(rng.choice([1, 3, 5, 7]))))
    runs = [{"coreset": k, "prbs": {"count": int(rng.integers(2, 12))}} for k in coresets[cell]]
    extra.append({"op": "sync_commit", "cells": committed, "offset": int(rng.integers(-2, 3)),
                  "symbol": {"cell": cell, "slot": slot, "symbol": 0, "runs": runs}})

    # the next slot shows the copy of every committed cell
    for c in committed:
        extra.append({"op": "symbol", "cell": c, "slot": (slot + 1) % 80, "symbol": 0,
                      "runs": [{"coreset": coresets[c][0], "prbs": {"count": 4}}]})
    return extra


def random_fault(rng):
    kind = rng.choice(["drop", "repeat", "set_group", "end_early", "outside"])
    at = int(rng.integers(0, 6))
    if kind == "drop":
        return {"kind": "drop", "at": at}
    if kind == "repeat":
        return {"kind": "repeat", "at": at}
    if kind == "set_group":
        return {"kind": "set", "at": at, "group": int(rng.integers(0, 3))}
    if kind == "end_early":
        return {"kind": "set", "at": at, "end": 1}
    return {"kind": "set", "at": at, "prb": 274}


def random_settings(scenario):
    """Settings a random scenario draws, as (setting, value) pairs to be counted.

    Steps that the reset draw sends again are the same objects as the
    originals, so they are counted once.
    """
    seen = set()
    steps = [s for s in scenario["steps"] if id(s) not in seen and not seen.add(id(s))]
    cells = sorted({s["cell"] for s in steps if s["op"] == "cell"})
    pairs = [("cells", len(cells)), ("snr_db", scenario["snr_db"]),
             ("amplitude", scenario["amplitude"])]
    for s in steps:
        op = s["op"]
        if op == "cell" and "antennas" in s:
            pairs.append(("antennas", s["antennas"]))
        elif op == "desc":
            count = s["groups"]["count"]
            holes = sum(1 for g in set(s["groups"]["holes"]) if g < count)
            pairs += [("granularity", s["gran"]), ("reference point", s["ref"]),
                      ("W", s["W"]), ("L", s["L"]), ("duration", s["D"]),
                      ("bitmap holes", holes)]
        elif op == "ready":
            pairs.append(("backpressure", "random" if "random" in s else "stall"))
        elif op == "symbol":
            gap = s.get("gap", 0)
            most = int(gap.split(":")[1]) if isinstance(gap, str) else gap
            pairs.append(("beat gap", "0 to %d cycles" % most if most else "none"))
            for run in s["runs"]:
                prbs = run["prbs"]
                if isinstance(prbs, dict):
                    pairs.append(("run PRB step", prbs.get("step", 1)))
                    pairs.append(("run PRB count", "limited" if "count" in prbs else "all"))
                for fault in run.get("faults", []):
                    pairs.append(("run fault", fault["kind"] if fault["kind"] != "set" else
                                  "set " + "/".join(k for k in fault if k not in ("kind", "at"))))
                if not run.get("run_end", True):
                    pairs.append(("run fault", "no run end"))
        elif op == "commit":
            pairs.append(("COMMIT", "at start" if s is steps[[t["op"] for t in steps]
                                                             .index("commit")] else "mid-traffic"))
        elif op == "sync_commit":
            pairs.append(("COMMIT", "first-beat offset %+d" % s["offset"]))
        elif op in ("reset", "floor", "check"):
            pairs.append(("other", op))
        elif op == "ctrl" and not s.get("enable", 1):
            pairs.append(("other", "CTRL.ENABLE cleared"))
    kinds = {key for key, _ in pairs}
    for key in ("backpressure", "COMMIT"):
        if key not in kinds:
            pairs.append((key, "none"))
    return pairs


def write_settings(path, scenarios):
    """Histogram of the random settings over the seeds, one setting a line."""
    counts = {}
    seeds = {}
    for scenario in scenarios:
        pairs = random_settings(scenario)
        for pair in pairs:
            counts[pair] = counts.get(pair, 0) + 1
        for pair in set(pairs):
            seeds[pair] = seeds.get(pair, 0) + 1
    with open(path, "w") as f:
        f.write("%d random seeds: setting, value, times drawn, seeds drawing it\n"
                % len(scenarios))
        for key, value in sorted(counts, key=lambda p: (p[0], str(p[1]))):
            f.write("%-16s %-22s %6d %5d\n" % (key, value, counts[(key, value)],
                                                seeds[(key, value)]))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("scenarios", nargs="*", help="scenario JSON files")
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="random scenario of this seed")
    parser.add_argument("-o", "--out", required=True, help="output folder")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="scenarios built at once")
    parser.add_argument("--settings", default=None,
                        help="write the histogram of the random seeds' settings here")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    jobs = []
    for path in args.scenarios:
        with open(path) as f:
            scenario = json.load(f)
        name = os.path.splitext(os.path.basename(path))[0]
        scenario.setdefault("name", name)
        jobs.append((name, scenario))
    for seed in args.seed:
        jobs.append(("random_%d" % seed, random_scenario(seed)))
    if args.settings:
        write_settings(args.settings, [scenario for name, scenario in jobs[len(args.scenarios):]])
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            pool.starmap(build_one, [(name, scenario, args.out) for name, scenario in jobs])
    else:
        for name, scenario in jobs:
            build_one(name, scenario, args.out)


def build_one(name, scenario, out):
    builder = Builder(scenario, name)
    builder.build()
    builder.write(os.path.join(out, name + ".stim"), os.path.join(out, name + ".meta.json"))


if __name__ == "__main__":
    main()
