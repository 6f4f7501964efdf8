#!/usr/bin/env python3
"""Check a kpd_ceq testbench trace against the model: LLR beats, register reads, timing."""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import ceq_model as cm  # noqa: E402

# registers whose value follows from the APB writes alone
FIXED_GLOBAL = (cm.REG_ID, cm.REG_VERSION, cm.REG_CTRL, cm.REG_IRQ_ENABLE, cm.REG_NOISE_FLOOR)
FIXED_CELL = (cm.CR_CELL_CFG, cm.CR_LLR_SCALE, cm.CR_NOISE_INIT)

LATENCY_LIMIT = 64
UPDATE_WAIT = 64
COPY_WAIT = 96
DMRS_LATENCY = 10


class Trace:
    def __init__(self, path):
        self.events = []
        self.outputs = []
        self.input_stalls = []
        self.output_stalls = []
        self.errors = []
        self.end = None
        with open(path) as f:
            for number, line in enumerate(f, 1):
                words = line.split()
                if not words:
                    continue
                kind = words[0]
                if kind == "RST":
                    self.events.append((int(words[1]), 0, "RST", int(words[2])))
                elif kind == "AW":
                    self.events.append((int(words[1]), 1, "AW", int(words[2], 16),
                                        int(words[3], 16), int(words[4])))
                elif kind == "AR":
                    self.events.append((int(words[1]), 1, "AR", int(words[2], 16),
                                        int(words[3], 16), int(words[4]), int(words[5]),
                                        int(words[6])))
                elif kind == "IN":
                    self.events.append((int(words[1]), 2, "IN", int(words[2], 16),
                                        int(words[3]), int(words[4], 16)))
                elif kind == "OUT":
                    self.outputs.append((int(words[1]), int(words[2], 16), int(words[3]),
                                         int(words[4], 16)))
                elif kind == "SI":
                    self.input_stalls.append((int(words[1]), int(words[2])))
                elif kind == "OR":
                    self.output_stalls.append((int(words[1]), int(words[2])))
                elif kind == "ERR":
                    self.errors.append(line.strip())
                elif kind == "END":
                    self.end = int(words[1])
                else:
                    raise ValueError("%s:%d: unparsed line %r" % (path, number, line))
        self.events.sort(key=lambda e: (e[0], e[1]))


def describe_read(addr):
    kind, cell, index = cm.CeqModel.decode(addr)
    names = {cm.REG_ID: "ID", cm.REG_VERSION: "VERSION", cm.REG_CTRL: "CTRL",
             cm.REG_STATUS: "STATUS", cm.REG_IRQ_STATUS: "IRQ_STATUS",
             cm.REG_IRQ_ENABLE: "IRQ_ENABLE", cm.REG_COMMIT: "COMMIT",
             cm.REG_NOISE_FLOOR: "NOISE_FLOOR"}
    cell_names = {cm.CR_CELL_CFG: "CELL_CFG", cm.CR_LLR_SCALE: "LLR_SCALE",
                  cm.CR_NOISE_INIT: "NOISE_INIT", cm.CR_NOISE_EST: "NOISE_EST",
                  cm.CR_NOISE_SCALE: "NOISE_SCALE", cm.CR_DROPPED: "DROPPED_RUNS",
                  cm.CR_FRAMING: "FRAMING", cm.CR_OVERLAP: "OVERLAP",
                  cm.CR_SATURATED: "SATURATED_LLRS"}
    if kind == "global":
        return names.get(index, "0x%03x" % addr)
    if kind == "cell":
        return "cell %d %s" % (cell, cell_names[index])
    if kind == "desc":
        return "cell %d descriptor %d word %d" % (cell, index[0], index[1])
    return "unmapped 0x%03x" % addr


def fixed_register(addr):
    kind, _, index = cm.CeqModel.decode(addr)
    return (kind is None or kind == "desc" or (kind == "global" and index in FIXED_GLOBAL)
            or (kind == "cell" and index in FIXED_CELL))


def compare_beat(seen, expected):
    """First difference between two beats as text, None when equal."""
    cycle, tuser, tlast, tdata = seen
    if (tuser, tlast, tdata) == (expected.tuser, expected.tlast, expected.tdata):
        return None
    parts = []
    fs = cm.split_llr_tuser(tuser)
    fe = cm.split_llr_tuser(expected.tuser)
    for name in ("cell", "slot", "symbol", "reg", "re", "nre"):
        if fs[name] != fe[name]:
            parts.append("%s %d, expected %d" % (name, fs[name], fe[name]))
    if tlast != expected.tlast:
        parts.append("tlast %d, expected %d" % (tlast, expected.tlast))
    ls = cm.unpack_llrs(tdata)
    le = cm.unpack_llrs(expected.tdata)
    for i in range(16):
        if ls[i] != le[i]:
            parts.append("LLR %d is %d, expected %d" % (i, ls[i], le[i]))
            break
    return "; ".join(parts)


class Checker:
    def __init__(self, trace, meta):
        self.trace = trace
        self.meta = meta
        self.failures = []
        self.notes = []
        self.timing = True
        self.model = cm.CeqModel()
        self.copies = []
        self.tlasts = []
        self.in_cycles = []
        self.in_tusers = []
        self.apb_cycles = []
        self.unscaled = 0

    def fail(self, text):
        self.failures.append(text)

    def run_model(self):
        model = self.model
        segments = []
        start_out = 0
        start_cycle = 0
        original_copy = model._copy

        def logged_copy(cell):
            self.copies.append((self.current_cycle, cell))
            original_copy(cell)

        model._copy = logged_copy
        self.current_cycle = 0
        for event in self.trace.events:
            cycle = event[0]
            self.current_cycle = cycle
            kind = event[2]
            if kind == "RST":
                model.flush()
                segments.append((start_cycle, cycle, start_out, len(model.out), True))
                model.reset()
                start_out = len(model.out)
                start_cycle = event[3] + 1
            elif kind == "AW":
                _, _, _, addr, data, slverr = event
                self.apb_cycles.append(cycle)
                expected = model.apb_write(cycle, addr, data)
                if slverr != expected:
                    self.fail("APB write of %s (0x%03x = 0x%08x) in cycle %d: pslverr %d, "
                              "expected %d" % (describe_read(addr), addr, data, cycle, slverr,
                                               expected))
            elif kind == "AR":
                _, _, _, addr, data, slverr, quiet, irq = event
                self.apb_cycles.append(cycle)
                value, expected_err = model.apb_read(cycle, addr)
                if slverr != expected_err:
                    self.fail("APB read of %s (0x%03x) in cycle %d: pslverr %d, expected %d"
                              % (describe_read(addr), addr, cycle, slverr, expected_err))
                if (quiet or fixed_register(addr)) and model.read_is_defined(addr):
                    if data != value:
                        self.fail("APB read of %s (0x%03x) in cycle %d: 0x%08x, expected 0x%08x"
                                  % (describe_read(addr), addr, cycle, data, value))
                elif quiet:
                    self.unscaled += 1
                if quiet and irq != model.irq():
                    self.fail("irq %d in cycle %d, expected %d (IRQ_STATUS 0x%02x, IRQ_ENABLE "
                              "0x%02x)" % (irq, cycle, model.irq(), model.irq_status,
                                           model.irq_enable))
            else:
                _, _, _, tuser, tlast, tdata = event
                self.in_cycles.append(cycle)
                self.in_tusers.append(tuser)
                model.beat(cycle, tuser, tlast, tdata)
                if tlast:
                    self.tlasts.append((cycle, tuser & 3))
        segments.append((start_cycle, None, start_out, len(model.out), False))
        if self.unscaled:
            self.notes.append("%d NOISE_SCALE reads of cells whose sigma2 is 0 not compared"
                              % self.unscaled)
        total = sum(2 * cm.split_llr_tuser(b.tuser)["nre"] for b in model.out if b.kind == "data")
        if total:
            saturated = sum(sum(1 for v in cm.unpack_llrs(b.tdata) if abs(v) == 31)
                            for b in model.out if b.kind == "data")
            self.notes.append("model: %d LLRs, %d of them at +-31" % (total, saturated))
        for note in model.limit_notes:
            self.fail("scenario breaks a stated limit: " + note)
        return segments

    def check_outputs(self, segments):
        outputs = self.trace.outputs
        model_out = self.model.out
        for first_cycle, reset_cycle, lo, hi, cut in segments:
            seen = [o for o in outputs if o[0] >= first_cycle
                    and (reset_cycle is None or o[0] < reset_cycle)]
            expected = model_out[lo:hi]
            for i, beat in enumerate(seen):
                if i >= len(expected):
                    self.fail("output beat %d in cycle %d is extra (%d expected%s): %s"
                              % (i, beat[0], len(expected),
                                 " before the reset" if cut else "",
                                 cm.OutBeat(beat[1], beat[2], beat[3]).describe()))
                    return
                diff = compare_beat(beat, expected[i])
                if diff:
                    self.fail("output beat %d in cycle %d differs: %s\n    seen     %s\n"
                              "    expected %s"
                              % (i, beat[0], diff, cm.OutBeat(beat[1], beat[2],
                                                              beat[3]).describe(),
                                 expected[i].describe()))
                    return
            if not cut and len(seen) < len(expected):
                self.fail("only %d of %d output beats seen; the first missing is %s"
                          % (len(seen), len(expected), expected[len(seen)].describe()))
                return
            if not cut:
                self.latency(seen, expected)

    def latency(self, seen, expected):
        if self.trace.output_stalls or not self.timing:
            return
        worst = 0
        for beat, model_beat in zip(seen, expected):
            delay = beat[0] - model_beat.run_last_cycle
            worst = max(worst, delay)
            if delay > LATENCY_LIMIT:
                self.fail("latency: output beat in cycle %d is %d cycles after its run's last "
                          "beat (limit %d): %s" % (beat[0], delay, LATENCY_LIMIT,
                                                   model_beat.describe()))
                return
        self.notes.append("largest latency from a run's last beat: %d cycles" % worst)

    def throughput(self):
        """Without output backpressure, tready is low only for the noise-update wait."""
        if self.trace.output_stalls or self.meta.get("backpressure") or not self.timing:
            return
        waits = {}
        for start, end in self.trace.input_stalls:
            nxt = next((i for i, c in enumerate(self.in_cycles) if c > end), None)
            if nxt is None:
                self.fail("throughput: input stalled in cycles %d to %d and no beat followed"
                          % (start, end))
                continue
            fields = cm.split_re_tuser(self.in_tusers[nxt])
            cell = fields["cell"]
            taken = self.in_cycles[nxt]
            last_tlast = max((c for c, k in self.tlasts if k == cell and c < start), default=None)
            last_copy = max((c for c, k in self.copies if k == cell and c <= taken), default=None)
            limit = None
            if last_tlast is not None and taken - last_tlast <= UPDATE_WAIT + 1:
                limit = UPDATE_WAIT
            if last_copy is not None and taken - last_copy <= COPY_WAIT + 1:
                limit = COPY_WAIT
            if limit is None:
                self.fail("throughput: s_axis_re_tready low in cycles %d to %d without output "
                          "backpressure or a pending noise update of cell %d" % (start, end, cell))
                continue
            key = (cell, fields["slot"], fields["symbol"])
            waits[key] = waits.get(key, 0) + end - start + 1
            if waits[key] > limit:
                self.fail("throughput: cell %d slot %d symbol %d waited %d cycles for its noise "
                          "update (limit %d)" % (cell, key[1], key[2], waits[key], limit))
        if waits:
            self.notes.append("noise-update wait: %d cycles in all, at most %d for one symbol "
                              "of a cell" % (sum(waits.values()), max(waits.values())))

    def first_beat_wait(self):
        """A run's first beat taken while its cell's update is pending is held, so no later beat is taken.

        The update after a tlast beat that released a PRB needs that PRB's noise
        samples, which come after the DMRS latency. A first beat of the same cell
        taken that soon after the tlast beat is taken and held, and tready stays
        low until the update is done, so the next beat of the stream cannot be
        taken before the samples could have arrived.
        """
        if not self.meta.get("checks", {}).get("first_beat_wait") or not self.timing:
            return
        held = 0
        for cycle, cell, carried in self.model.closes:
            if not carried:
                continue
            early = [b for b, c in self.model.starts if c == cell and 0 < b - cycle <= DMRS_LATENCY]
            for first in early:
                later = [b for b in self.in_cycles if b > first]
                if later and later[0] - cycle <= DMRS_LATENCY:
                    self.fail("first beat of a run of cell %d taken in cycle %d, %d cycles after the "
                              "cell's tlast beat, and the next beat taken in cycle %d, before the "
                              "noise update could be done" % (cell, first, first - cycle, later[0]))
                    return
                held += 1
        if not held:
            self.fail("first_beat_wait: no run started while its cell's update was pending")

    def alignment(self):
        for item in self.meta.get("align", []):
            if item["apb"] >= len(self.apb_cycles) or item["beat"] >= len(self.in_cycles):
                self.fail("alignment: APB access %d or beat %d missing from the trace"
                          % (item["apb"], item["beat"]))
                continue
            t = self.apb_cycles[item["apb"]]
            b = self.in_cycles[item["beat"]]
            if t - b != item["offset"]:
                self.fail("alignment: COMMIT completed in cycle %d and the first beat was taken "
                          "in cycle %d (offset %d, the test needs %d)"
                          % (t, b, t - b, item["offset"]))

    def held_writes(self):
        """Writes of a held_write step complete where the scenario placed them.

        The held first beat must be taken in the cycle after its cell's tlast
        beat, and every write at its offset from that take. A write after the
        take must also complete while s_axis_re_tready is low for the beat
        behind the held one, which is the hold.
        """
        for item in self.meta.get("held_writes", []):
            first = item["beat"]
            if first < 1 or first + 1 >= len(self.in_cycles):
                self.fail("held write: beats %d and %d missing from the trace" % (first, first + 1))
                continue
            taken = self.in_cycles[first]
            cell = self.in_tusers[first] & 3
            if (taken - 1, cell) not in self.tlasts or self.in_cycles[first - 1] != taken - 1:
                self.fail("held write: the first beat taken in cycle %d does not follow a tlast "
                          "beat of cell %d in the cycle before" % (taken, cell))
                continue
            hold = next(((start, end) for start, end in self.trace.input_stalls
                         if start == taken + 1), None)
            if hold is not None and self.in_cycles[first + 1] != hold[1] + 1:
                hold = None
            for write in item["writes"]:
                if write["apb"] >= len(self.apb_cycles):
                    self.fail("held write: APB access %d missing from the trace" % write["apb"])
                    continue
                done = self.apb_cycles[write["apb"]]
                if done - taken != write["at"]:
                    self.fail("held write: APB access %d completed in cycle %d and the first beat "
                              "was taken in cycle %d (offset %d, the test needs %d)"
                              % (write["apb"], done, taken, done - taken, write["at"]))
                    continue
                if write["at"] < 1 or not self.timing:
                    continue
                if hold is None or done > hold[1]:
                    self.fail("held write: APB access %d completed in cycle %d, outside the hold "
                              "of the first beat of cell %d taken in cycle %d (s_axis_re_tready "
                              "low for the next beat: %s)"
                              % (write["apb"], done, cell, taken,
                                 "cycles %d to %d" % hold if hold else "never"))
                    continue
                self.notes.append("held write: APB access %d completed in cycle %d, inside the "
                                  "hold of cycles %d to %d after the take in cycle %d"
                                  % (write["apb"], done, hold[0], hold[1], taken))

    def full_scale(self):
        """Noise-free cases: every LLR at +-31 with the sign of the transmitted bit."""
        if not self.meta.get("full_scale"):
            return
        from py3gpp import nrSymbolDemodulate, nrSymbolModulate
        import numpy as np
        cells = set(c for group in self.meta["full_scale"] for c in group)
        for cell in sorted(cells):
            pairs = self.meta.get("dmrs_pairs", {}).get(str(cell), [0, 0, 0, 0])
            if min(pairs) == 0:
                self.fail("full scale: cell %d was not sent every DMRS sign pair (counts of "
                          "b0 b1 = 00, 01, 10, 11: %s)" % (cell, pairs))
        sent = self.meta["sent"]
        checked = 0
        for cycle, tuser, tlast, tdata in self.trace.outputs:
            f = cm.split_llr_tuser(tuser)
            if f["cell"] not in cells:
                continue
            llrs = cm.unpack_llrs(tdata)
            prb, re = f["reg"], f["re"]
            for k in range(f["nre"]):
                bits = sent.get("%d,%d,%d,%d" % (f["cell"], f["slot"], f["symbol"], prb))
                if bits is None:
                    self.fail("full scale: no transmitted PRB for %s" % cm.OutBeat(
                        tuser, tlast, tdata).describe())
                    return
                pair = bits[2 * re:2 * re + 2]
                symbol = np.asarray(nrSymbolModulate(np.array(pair), "qpsk"))
                hard = nrSymbolDemodulate(symbol, "QPSK", DecisionType="hard")
                want = [31 if b == 0 else -31 for b in hard]
                if want != [31 if b == 0 else -31 for b in pair]:
                    self.fail("full scale: nrSymbolDemodulate does not return the sent bits")
                    return
                got = llrs[2 * k:2 * k + 2]
                if got != want:
                    self.fail("full scale: cell %d slot %d symbol %d PRB %d payload RE %d: LLRs "
                              "%s, sent bits %s" % (f["cell"], f["slot"], f["symbol"], prb, re,
                                                     got, pair))
                    return
                checked += 1
                re += 1
                if re == 9:
                    re = 0
                    prb += 1
        if checked == 0:
            self.fail("full scale: no LLR of the checked cells was seen")
        self.notes.append("full scale: %d REs at +-31 with the transmitted sign" % checked)

    def run(self):
        if self.trace.end is None:
            self.fail("the trace has no END line (the run stopped early)")
        for error in self.trace.errors:
            self.fail("testbench: " + error)
        segments = self.run_model()
        self.check_outputs(segments)
        self.throughput()
        self.alignment()
        self.held_writes()
        self.first_beat_wait()
        self.full_scale()
        return not self.failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--meta", required=True)
    parser.add_argument("--name", default=None)
    parser.add_argument("--no-timing", action="store_true",
                        help="skip the latency and throughput checks (traces of the model)")
    args = parser.parse_args()
    name = args.name or os.path.basename(args.trace).split(".")[0]
    try:
        with open(args.meta) as f:
            meta = json.load(f)
        checker = Checker(Trace(args.trace), meta)
        checker.timing = not args.no_timing
        ok = checker.run()
    except (OSError, ValueError) as error:
        print("FAIL %s: %s" % (name, error))
        return 1
    for note in checker.notes:
        print("  %s: %s" % (name, note))
    for failure in checker.failures[:5]:
        print("  %s: %s" % (name, failure))
    if len(checker.failures) > 5:
        print("  %s: %d more failures" % (name, len(checker.failures) - 5))
    print("%s %s (%d LLR beats, %d RE beats)" % ("PASS" if ok else "FAIL", name,
                                                 len(checker.trace.outputs),
                                                 len(checker.in_cycles)))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
