#!/usr/bin/env python3
"""Self-tests of the kpd_ceq model: DMRS, signs, hand-computed arithmetic, registers, framing."""

import os
import sys
import traceback

import numpy as np
from py3gpp import nrPRBS, nrSymbolDemodulate, nrSymbolModulate

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))

import ceq_model as cm  # noqa: E402
import ceq_float as cf  # noqa: E402


# Gold sequence by the jump of the specification, independent of nrPRBS

def step_matrix(taps):
    """One LFSR step on the state x(n) .. x(n+30) (bit i is x(n+i)), as 31 column masks."""
    columns = []
    for i in range(31):
        state = 1 << i
        feedback = 0
        for t in taps:
            feedback ^= (state >> t) & 1
        columns.append((state >> 1) | feedback << 30)
    return columns


def apply(columns, state):
    out = 0
    for i in range(31):
        if (state >> i) & 1:
            out ^= columns[i]
    return out


def power(columns, d):
    result = [1 << i for i in range(31)]
    base = columns
    while d:
        if d & 1:
            result = [apply(base, c) for c in result]
        base = [apply(base, c) for c in base]
        d >>= 1
    return result


X1_STEP = step_matrix([0, 3])
X2_STEP = step_matrix([0, 1, 2, 3])
JUMPS1 = [power(X1_STEP, 1 << k) for k in range(15)]
JUMPS2 = [power(X2_STEP, 1 << k) for k in range(15)]
START1 = power(X1_STEP, 1600)
START2 = power(X2_STEP, 1600)


def jump_bits(cinit, n):
    x1 = apply(START1, 1)
    x2 = apply(START2, cinit)
    distance = 6 * n
    for k in range(15):
        if (distance >> k) & 1:
            x1 = apply(JUMPS1[k], x1)
            x2 = apply(JUMPS2[k], x2)
    return [((x1 ^ x2) >> i) & 1 for i in range(6)]


def test_c_init_hand():
    assert cm.c_init(0, 0, 0) == 1 << 17
    assert cm.c_init(3, 2, 5) == (131072 * 45 * 11 + 10)
    # 2^17 (14 * 79 + 13 + 1)(131071) + 131070, reduced mod 2^31
    assert cm.c_init(79, 13, 65535) == (131072 * 1120 * 131071 + 131070) % (1 << 31)


def test_dmrs_against_nrprbs():
    rng = np.random.default_rng(5)
    cases = [(0, 0, 0, 0), (79, 13, 65535, 4369), (1, 0, 1, 1), (127, 15, 65535, 4095 + 274)]
    for _ in range(40):
        cases.append((int(rng.integers(0, 128)), int(rng.integers(0, 14)),
                      int(rng.integers(0, 65536)), int(rng.integers(0, 4370))))
    for slot, symbol, nid, n in cases:
        cinit = cm.c_init(slot, symbol, nid)
        reference = [int(b) for b in nrPRBS(cinit, 6 * n + 6)[6 * n:]]
        assert cm.dmrs_bits(slot, symbol, nid, n) == reference, (slot, symbol, nid, n)
        assert jump_bits(cinit, n) == reference, ("jump", slot, symbol, nid, n)


def test_demapper_signs():
    """Noise-free, h = 1: the model's LLR signs against nrSymbolDemodulate's hard bits."""
    model = configured_model(antennas=1, width=3, llr_scale=0x400)
    rng = np.random.default_rng(3)
    sent = {}
    cycle = 100
    prbs = list(range(10, 30))
    for i, p in enumerate(prbs):
        bits = rng.integers(0, 2, size=18)
        symbols = np.asarray(nrSymbolModulate(bits, "qpsk"))
        hard = nrSymbolDemodulate(symbols, "QPSK", DecisionType="hard")
        assert list(hard) == list(bits)
        sent[p] = hard
        reference = cm.dmrs_symbols(2, 0, 77, 5 + p)
        x = np.zeros(12, dtype=complex)
        x[[0, 2, 3, 4, 6, 7, 8, 10, 11]] = symbols
        x[[1, 5, 9]] = reference
        y = np.round(x * 8000)
        for g in range(3):
            s = np.zeros((4, 4, 2), dtype=np.int64)
            s[0, :, 0] = y[4 * g:4 * g + 4].real
            s[0, :, 1] = y[4 * g:4 * g + 4].imag
            end = int(i == len(prbs) - 1 and g == 2)
            model.beat(cycle, cm.re_tuser(0, 2, 0, 1, p, g, end), end, cm.pack_re_tdata(s))
            cycle += 1
    seen = 0
    for beat in model.out:
        f = cm.split_llr_tuser(beat.tuser)
        llrs = cm.unpack_llrs(beat.tdata)
        p, r = f["reg"], f["re"]
        for k in range(f["nre"]):
            want = [31 if b == 0 else -31 for b in sent[p][2 * r:2 * r + 2]]
            assert llrs[2 * k:2 * k + 2] == want, (p, r, llrs[2 * k:2 * k + 2], want)
            seen += 1
            r += 1
            if r == 9:
                p, r = p + 1, 0
    assert seen == 9 * len(prbs)


def test_estimate_hand():
    groups = np.zeros((1, 3, 4, 2), dtype=np.int64)
    groups[0, 0, 1] = (100, 50)
    groups[0, 1, 1] = (103, -7)
    groups[0, 2, 1] = (-1, 1)
    bits = np.array([[0, 0], [1, 0], [0, 1]], dtype=np.int64)
    payload, est, ls, noise_sum, noise_count = cm.estimate_unit(groups, bits, 1, 3)
    assert ls[0].tolist() == [[75, -25], [-55, -48], [-1, 0]]
    assert est[0, 0].tolist() == [[10, -36], [9, -33], [8, -30]]
    assert est[0, 1].tolist() == [[7, -27], [-2, -24], [-11, -24]]
    assert est[0, 2].tolist() == [[-19, -24], [-28, -24], [-28, -24]]
    assert (noise_sum, noise_count) == (22649, 2)

    payload = np.zeros((1, 1, 1, 2), dtype=np.int64)
    payload[0, 0, 0] = (1000, -2000)
    channel = np.zeros((1, 1, 1, 2), dtype=np.int64)
    channel[0, 0, 0] = (10, -36)
    llrs, saturated = cm.equalize(payload, channel, 32768, 14)
    assert llrs[0, 0].tolist() == [5, 1] and saturated == 0
    llrs, saturated = cm.equalize(payload, channel, 65535, 0)
    assert llrs[0, 0].tolist() == [31, 31] and saturated == 2
    payload[0, 0, 0] = (-1000, 0)
    channel[0, 0, 0] = (1, 0)
    llrs, saturated = cm.equalize(payload, channel, 2048, 0)
    assert llrs[0, 0].tolist() == [-31, 0] and saturated == 1


def test_scale_hand():
    assert cm.llr_scale_of(1024, 65536) == (32768, 14)
    assert cm.llr_scale_of(1024, 3) == (43690, 0)
    assert cm.llr_scale_of(0xFFFF, 1) == (65535, 0)
    assert cm.llr_scale_of(1, (1 << 32) - 1) == (32768, 40)
    assert cm.llr_scale_of(0, 5) == (0, 0)


def test_tracker_hand():
    model = configured_model(alpha=0)
    model.noise_sum[0], model.noise_count[0] = 1000, 2
    model._update(0)
    assert model.sigma2[0] == 250 and not model.irq_status & 8
    model = configured_model(alpha=2)
    model.noise_sum[0], model.noise_count[0] = 1000, 2
    model._update(0)
    assert model.sigma2[0] == 49214
    model = configured_model(alpha=0)
    model.apb_write(50, cm.REG_NOISE_FLOOR, 300)
    model.noise_sum[0], model.noise_count[0] = 1000, 2
    model._update(0)
    assert model.sigma2[0] == 300 and model.irq_status & 8
    assert model.scale[0] == cm.llr_scale_of(0x400, 300)


def test_registers():
    model = cm.CeqModel()
    assert model.apb_read(1, cm.REG_ID) == (0x4B434551, 0)
    assert model.apb_read(1, cm.REG_VERSION) == (0x01000000, 0)
    assert model.apb_read(1, cm.REG_NOISE_FLOOR) == (1, 0)
    assert model.apb_read(1, 0x104) == (0x800, 0)
    assert model.apb_read(1, 0x108) == (0x10000, 0)
    assert model.apb_read(1, 0x020) == (0, 1)
    assert model.apb_read(1, 0x124) == (0, 1)
    assert model.apb_read(1, 0x700) == (0, 1)
    assert model.apb_write(2, 0x020, 5) == 1
    assert model.apb_write(2, cm.REG_ID, 5) == 1
    assert model.apb_write(2, 0x10C, 5) == 1
    assert model.apb_write(2, 0x400, 0xFFFFFFFF) == 0
    assert model.apb_read(3, 0x400) == (0xFFFF01FF, 0)
    assert model.apb_write(4, 0x407, 0xFFFFFFFF) == 0
    assert model.apb_read(5, 0x404) == (0x01FF0FFF, 0)
    model.apb_write(6, 0x100, 1)
    model.apb_write(8, cm.REG_COMMIT, 1)
    assert model.apb_read(8, cm.REG_COMMIT)[0] == 1
    assert model.apb_read(10, cm.REG_COMMIT)[0] == 0
    assert model.apb_read(10, 0x10C) == (0x10000, 0)
    assert model.apb_read(10, 0x110) == (32768 | 13 << 16, 0)
    assert model.apb_read(10, cm.REG_IRQ_STATUS)[0] == 0x10
    model.apb_write(12, cm.REG_IRQ_STATUS, 0x10)
    assert model.apb_read(14, cm.REG_IRQ_STATUS)[0] == 0


def configured_model(antennas=1, width=3, llr_scale=0x400, alpha=0):
    """Cell 0 enabled, CORESET 1 over PRBs 0..269 (N_ID 77, BWP start 5), copied at once."""
    model = cm.CeqModel()
    code = {1: 0, 2: 1, 4: 2}[antennas]
    model.apb_write(1, 0x100, 1 | code << 1 | alpha << 3)
    model.apb_write(3, 0x104, llr_scale)
    words = cm.descriptor_words(width=cm.WIDTH_CODES.index(width), nid=77, bwp_start=5)
    for w, value in enumerate(words):
        model.apb_write(5 + 2 * w, 0x400 + 0x10 + 4 * w, value)
    model.apb_write(20, cm.REG_CTRL, 1)
    model.apb_write(22, cm.REG_COMMIT, 1)
    model.apb_read(30, cm.REG_COMMIT)
    return model


def send_prb(model, cycle, prb, groups=(0, 1, 2), end_group=None, tlast_group=None,
             coreset=1, slot=2, symbol=0):
    data = cm.pack_re_tdata(np.full((4, 4, 2), 1000, dtype=np.int64))
    for g in groups:
        end = int(g == end_group)
        tlast = int(g == tlast_group)
        model.beat(cycle, cm.re_tuser(0, slot, symbol, coreset, prb, g, end), tlast, data)
        cycle += 1
    return cycle


def test_packing_hand():
    model = configured_model()
    cycle = send_prb(model, 100, 3)
    cycle = send_prb(model, cycle, 4)
    cycle = send_prb(model, cycle, 6, end_group=2, tlast_group=2)
    layout = [(cm.split_llr_tuser(b.tuser)["reg"], cm.split_llr_tuser(b.tuser)["re"],
               cm.split_llr_tuser(b.tuser)["nre"], b.tlast) for b in model.out]
    assert layout == [(3, 0, 8, 0), (3, 8, 8, 0), (4, 7, 2, 0), (6, 0, 8, 0), (6, 8, 1, 1)]


def test_framing_and_markers():
    model = configured_model()
    cycle = send_prb(model, 100, 3)
    cycle = send_prb(model, cycle, 4, groups=(0, 2))
    cycle = send_prb(model, cycle, 5, end_group=2)
    assert model.framing[0] == 1 and model.irq_status & 2
    assert [cm.split_llr_tuser(b.tuser)["reg"] for b in model.out] == [3, 3]
    cycle = send_prb(model, cycle, 3, end_group=2, tlast_group=2)
    assert model.overlap[0] == 1
    marker = model.out[-2:]
    assert [cm.split_llr_tuser(b.tuser)["reg"] for b in marker] == [0, 0]
    assert [b.tlast for b in marker] == [0, 1] and marker[0].kind == "marker"
    cycle = send_prb(model, cycle, 7, groups=(0,), end_group=0)
    assert model.framing[0] == 2
    model.beat(cycle, cm.re_tuser(0, 2, 0, 13, 0, 0, 1), 0, 0)
    assert model.dropped[0] == 1


def test_commit_slot_boundary():
    model = configured_model(llr_scale=0x400)
    cycle = send_prb(model, 100, 3, end_group=2, tlast_group=2, slot=2)
    model.apb_write(200, 0x104, 0x800)
    model.apb_write(202, cm.REG_COMMIT, 1)
    send_prb(model, 210, 3, end_group=2, tlast_group=2, slot=2, symbol=1)
    assert model.commit_at[0] == 202
    send_prb(model, 300, 3, end_group=2, tlast_group=2, slot=3, symbol=0)
    assert model.commit_at[0] is None and model.active[0].llr_scale == 0x800
    model.apb_write(400, cm.REG_COMMIT, 1)
    send_prb(model, 399, 3, end_group=2, slot=4)
    assert model.commit_at[0] == 400
    model.apb_write(500, cm.REG_COMMIT, 1)
    send_prb(model, 500, 3, end_group=2, slot=5)
    assert model.commit_at[0] is None


def test_enable_at_first_beat():
    """CTRL.ENABLE as the first beat is taken decides the run, however long the beat waits."""
    model = configured_model()
    send_prb(model, 100, 3, end_group=2, tlast_group=2, slot=2, symbol=0)
    before = len(model.out)
    send_prb(model, 103, 4, groups=(0,), slot=2, symbol=1)
    model.apb_write(106, cm.REG_CTRL, 0)
    send_prb(model, 150, 4, groups=(1, 2), end_group=2, tlast_group=2, slot=2, symbol=1)
    assert model.dropped[0] == 0 and len(model.out) > before
    assert [b.kind for b in model.out[before:]] == ["data"] * (len(model.out) - before)

    # the clear forgot the run, so a COMMIT is copied at once
    model.apb_write(200, cm.REG_COMMIT, 1)
    model.apb_read(202, cm.REG_COMMIT)
    assert model.commit_at[0] is None

    # taken while clear and set during the wait: dropped, and not the cell's previous run
    send_prb(model, 300, 5, groups=(0,), slot=2, symbol=2)
    model.apb_write(303, cm.REG_CTRL, 1)
    send_prb(model, 350, 5, groups=(1, 2), end_group=2, tlast_group=2, slot=2, symbol=2)
    assert model.dropped[0] == 1 and not model.has_prev[0]

    # a write completing in the cycle of the take comes first
    model.apb_write(400, cm.REG_CTRL, 0)
    send_prb(model, 400, 6, end_group=2, slot=2, symbol=3)
    assert model.dropped[0] == 2
    model.apb_write(500, cm.REG_CTRL, 1)
    send_prb(model, 500, 6, end_group=2, slot=2, symbol=4)
    assert model.dropped[0] == 2 and model.has_prev[0]


def test_float_model_agrees():
    """The float estimator gives the same hard decisions as the fixed model at high SNR."""
    rng = np.random.default_rng(9)
    prbs = 12
    y = np.zeros((2, prbs, 12), dtype=complex)
    dmrs = np.zeros((prbs, 3), dtype=complex)
    bits = rng.integers(0, 2, size=(prbs, 18))
    h = np.exp(1j * 0.4) * np.array([1.0, 0.5j])
    for p in range(prbs):
        x = np.zeros(12, dtype=complex)
        x[[0, 2, 3, 4, 6, 7, 8, 10, 11]] = np.asarray(nrSymbolModulate(bits[p], "qpsk"))
        dmrs[p] = cm.dmrs_symbols(1, 0, 3, p)
        x[[1, 5, 9]] = dmrs[p]
        y[:, p] = h[:, None] * x[None, :]
    llrs, samples = cf.unit_llrs(y, dmrs, width=5, sigma2=0.01)
    assert ((llrs < 0).astype(int) == bits).all()
    assert samples.size == 2 * (3 * prbs - 1)


def ideal_case(steps):
    import tempfile
    import gen_ceq_case
    import ideal_trace
    folder = tempfile.mkdtemp(prefix="ceq_model_")
    builder = gen_ceq_case.Builder({"seed": 2, "snr_db": 10.0, "steps": steps}, "probe")
    builder.build()
    stim = os.path.join(folder, "probe.stim")
    meta = os.path.join(folder, "probe.meta.json")
    builder.write(stim, meta)
    trace = []
    ideal_trace.Ideal(ideal_trace.load(stim), trace).run()
    return trace, builder.meta


def check_lines(lines, meta, timing=False):
    import tempfile
    import check_ceq_trace
    with tempfile.NamedTemporaryFile("w", suffix=".trace", delete=False) as f:
        f.write("\n".join(lines) + "\n")
    checker = check_ceq_trace.Checker(check_ceq_trace.Trace(f.name), meta)
    checker.timing = timing
    ok = checker.run()
    os.unlink(f.name)
    return ok, checker.failures


def test_checker_catches():
    """The trace check fails on each of a set of deliberate trace faults."""
    steps = [{"op": "cell", "cell": 0, "antennas": 2, "llr_scale": 96, "noise_init": 0xC0000},
             {"op": "desc", "cell": 0, "coreset": 1, "W": 3, "nid": 9, "groups": {"count": 4}},
             {"op": "commit", "cells": [0]}, {"op": "ctrl", "enable": 1}, {"op": "quiesce"},
             {"op": "symbol", "cell": 0, "slot": 1, "symbol": 0, "runs": [{"coreset": 1}]},
             {"op": "check", "cells": [0]}]
    trace, meta = ideal_case(steps)
    ok, failures = check_lines(trace, meta)
    assert ok, failures
    outs = [i for i, line in enumerate(trace) if line.startswith("OUT")]
    reads = [i for i, line in enumerate(trace) if line.startswith("AR")]

    def mutate(index, change):
        words = trace[index].split()
        change(words)
        return trace[:index] + [" ".join(words)] + trace[index + 1:]

    def flip_llr(words):
        words[4] = "%024x" % (int(words[4], 16) ^ 1)

    def flip_tlast(words):
        words[3] = str(1 - int(words[3]))

    def bump_reg(words):
        words[2] = "%08x" % (int(words[2], 16) ^ (1 << 13))

    def bump_read(words):
        words[3] = "%08x" % (int(words[3], 16) + 1)

    faults = {
        "flipped LLR": mutate(outs[5], flip_llr),
        "tlast": mutate(outs[-1], flip_tlast),
        "reg": mutate(outs[0], bump_reg),
        "dropped beat": trace[:outs[3]] + trace[outs[3] + 1:],
        "extra beat": trace[:outs[3]] + [trace[outs[3]]] + trace[outs[3]:],
        "register read": mutate(reads[-3], bump_read),
        "no END": trace[:-1],
        "testbench error": trace[:-1] + ["ERR 5 m_axis_llr payload changed"] + trace[-1:],
    }
    for name, lines in faults.items():
        ok, _ = check_lines(lines, meta)
        assert not ok, "the checker passed a trace with a %s" % name

    held_write_faults()

    ins = [i for i, line in enumerate(trace) if line.startswith("IN")]
    cycle = int(trace[ins[10]].split()[1])
    stalled = trace[:ins[10]] + ["SI %d %d" % (cycle - 3, cycle - 1)] + trace[ins[10]:]
    ok, failures = check_lines(stalled, meta, timing=True)
    assert not ok and any("throughput" in f for f in failures), failures


def held_write_faults():
    """The held-write check fails when a write is off its offset or outside the hold."""
    run = [{"coreset": 1, "prbs": {"count": 2}}]
    steps = [{"op": "cell", "cell": 0, "antennas": 2, "llr_scale": 96, "noise_init": 0xC0000},
             {"op": "desc", "cell": 0, "coreset": 1, "W": 3, "nid": 9, "groups": {"count": 4}},
             {"op": "commit", "cells": [0]}, {"op": "ctrl", "enable": 1}, {"op": "quiesce"},
             {"op": "held_write", "writes": [[cm.REG_IRQ_ENABLE, 1, 3]],
              "symbol": {"cell": 0, "slot": 1, "symbol": 0, "runs": run},
              "next": {"cell": 0, "slot": 1, "symbol": 1, "runs": run}}]
    trace, meta = ideal_case(steps)
    ok, failures = check_lines(trace, meta)
    assert ok, failures
    item = meta["held_writes"][0]
    ins = [i for i, line in enumerate(trace) if line.startswith("IN")]
    writes = [i for i, line in enumerate(trace) if line.startswith(("AW", "AR"))]
    taken = int(trace[ins[item["beat"]]].split()[1])
    behind = ins[item["beat"] + 1]

    # the ideal trace never holds a beat
    ok, failures = check_lines(trace, meta, timing=True)
    assert not ok and any("outside the hold" in f for f in failures), failures

    # a hold of one cycle, over before the write
    words = trace[behind].split()
    words[1] = str(taken + 2)
    short = (trace[:behind] + ["SI %d %d" % (taken + 1, taken + 1), " ".join(words)]
             + trace[behind + 1:])
    ok, failures = check_lines(short, meta, timing=True)
    assert not ok and any("outside the hold" in f for f in failures), failures

    # the write one cycle late
    index = writes[item["writes"][0]["apb"]]
    words = trace[index].split()
    words[1] = str(int(words[1]) + 1)
    late = trace[:index] + [" ".join(words)] + trace[index + 1:]
    ok, failures = check_lines(late, meta)
    assert not ok and any("the test needs 3" in f for f in failures), failures


TESTS = [test_c_init_hand, test_dmrs_against_nrprbs, test_demapper_signs, test_estimate_hand,
         test_scale_hand, test_tracker_hand, test_registers, test_packing_hand,
         test_framing_and_markers, test_commit_slot_boundary, test_enable_at_first_beat,
         test_float_model_agrees,
         test_checker_catches]


def main():
    passed = failed = 0
    for test in TESTS:
        try:
            test()
            print("PASS %s" % test.__name__)
            passed += 1
        except Exception:
            print("FAIL %s" % test.__name__)
            traceback.print_exc(limit=3)
            failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
