#!/usr/bin/env python3
"""Self-tests of the kpd_ldpc model against py3gpp and the case generator."""

import argparse
import glob
import json
import os
import subprocess
import sys
import time
import traceback

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, nrDLSCHInfo
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "ldpc", "scripts"))
sys.path.insert(0, HERE)

import float_decoder  # noqa: E402
import gen_ldpc_case as gen  # noqa: E402

LIFTING = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384})
MODULATION = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
STATUS_FLAGS = ["TB_CRC_FAIL", "DESC_ERROR", "PACKET_MISSING", "PACKET_SHORT", "PACKET_LONG",
                "AXI_READ_ERROR", "AXI_WRITE_ERROR", "DECODED"]


class Model:
    def __init__(self, path, row_order):
        self.process = subprocess.Popen([path, "--row-order", row_order, "--query"], stdin=subprocess.PIPE,
                                        stdout=subprocess.PIPE, text=True, bufsize=1)

    def ask(self, line):
        self.process.stdin.write(line + "\n")
        self.process.stdin.flush()
        reply = self.process.stdout.readline()
        if not reply:
            raise RuntimeError("model query process ended")
        return reply.strip()

    def derive(self, words):
        reply = self.ask("derive " + " ".join("%x" % w for w in words))
        if reply.startswith("err"):
            return reply.split()[1]
        return {k: int(v) for k, v in (item.split("=") for item in reply.split()[1:])}


def desc(tag=1, bg=1, rv=0, qm=2, nl=1, max_iter=0, et=0, combine=0, write_back=0, tbs=24, g=96, lbrm=0,
         base=0, stored_len=0):
    d0 = tag | (bg - 1) << 8 | rv << 9 | qm << 11 | nl << 15 | max_iter << 18 | et << 24 | combine << 25
    d0 |= write_back << 26
    return [d0, tbs, g, lbrm, base & 0xFFFFFFFF, base >> 32, stored_len, 0]


def byte_hex(values):
    return "".join("%02x" % (int(v) & 0xFF) for v in values)


class Results:
    def __init__(self):
        self.failed = []
        self.known = []

    def check(self, name, ok, detail=""):
        print(("PASS " if ok else "FAIL ") + name + (f" ({detail})" if detail else ""))
        if not ok:
            self.failed.append(name)

    def info(self, name, text):
        print(f"INFO {name}: {text}")

    def known_issue(self, name, text):
        print(f"KNOWN-ISSUE {name}: {text}")
        self.known.append(name)


def job_dict(words):
    d0 = words[0]
    return {"tbs": words[1], "bg": 2 if d0 >> 8 & 1 else 1, "qm": d0 >> 11 & 15, "nl": d0 >> 15 & 7,
            "g": words[2], "rv": d0 >> 9 & 3, "tbs_lbrm": words[3], "combine": d0 >> 25 & 1,
            "stored_len": words[6]}


def test_graphs(res):
    run = subprocess.run([sys.executable, os.path.join(HERE, "gen_model_graphs.py"), "--check"],
                         capture_output=True, text=True)
    res.check("ldpc_model_graphs_check", run.returncode == 0 and "PASS ldpc_model_graphs" in run.stdout,
              run.stdout.strip().splitlines()[-1] if run.stdout.strip() else run.stderr.strip())


def test_derivation(res, model, rng):
    sizes = list(range(24, 4200, 8)) + [8424, 8432, 8448, 16848, 25272, 53288, 1277992]
    sizes += [int(v) * 8 for v in rng.integers(3, 1277992 // 8, 400)]
    mismatches, segments = [], 0
    for tbs in sizes:
        for bg in (1, 2):
            mine = model.derive(desc(bg=bg, tbs=tbs, g=400))
            if bg == 2:
                ref = nrDLSCHInfo(tbs, 0.2)
            elif tbs > 292:
                ref = nrDLSCHInfo(tbs, 0.9)
            else:
                ref = dict(getCBSInfo(tbs + 16, 1), L=16, BGN=1)
                ref["N"] = 66 * ref["Zc"]
            assert ref.get("BGN", bg) == bg
            L = 24 if tbs > 3824 else 16
            B = tbs + L
            C = int(ref["C"])
            if (B + (24 * C if C > 1 else 0)) % C:
                segments += 1
                if mine != "segments":
                    mismatches.append((tbs, bg, mine))
                continue
            if isinstance(mine, str):
                mismatches.append((tbs, bg, mine))
                continue
            want = {"L": ref.get("L", L), "C": C, "Kp": int(ref["K"] - ref["F"]), "Zc": int(ref["Zc"]),
                    "F": int(ref["F"]), "N": int(ref["N"])}
            got = {k: mine[k] for k in want}
            if got != want:
                mismatches.append((tbs, bg, got, want))
    res.check("ldpc_model_derivation_vs_nrdlschinfo", not mismatches,
              f"{2 * len(sizes)} TBS and BG pairs, {segments} with B' not a multiple of C"
              + (f", first mismatch {mismatches[0]}" if mismatches else ""))


def test_derivation_vs_generator(res, model, rng):
    problems = []
    count = tried = 0
    while count < 300 and tried < 5000:
        tried += 1
        bg = int(rng.integers(1, 3))
        tbs = int(rng.integers(3, 20000)) * 8 if rng.random() < 0.8 else int(rng.integers(3, 159749)) * 8
        qm = int(rng.choice([2, 4, 6, 8]))
        nl = int(rng.integers(1, 5))
        g = int(rng.integers(1, max(2, tbs // 2))) * qm * nl
        lbrm = 0 if rng.random() < 0.6 else int(rng.integers(1, 200000))
        combine = int(rng.integers(0, 2))
        stored = int(rng.integers(0, 800))
        words = desc(bg=bg, rv=int(rng.integers(0, 4)), qm=qm, nl=nl, tbs=tbs, g=g, lbrm=lbrm, combine=combine,
                     stored_len=stored)
        mine = model.derive(words)
        ref = gen.derive(job_dict(words))
        if ref is not None and combine and stored > ref["W"]:
            ref = None
        if ref is None or isinstance(mine, str):
            if (ref is None) != isinstance(mine, str):
                problems.append((words, mine))
            continue
        count += 1
        for key in ("C", "Kp", "Zc", "F", "N", "Ncb", "Ncbc", "k0", "k0c", "W", "Lc", "stride"):
            if mine[key] != ref[key]:
                problems.append((words, key, mine[key], ref[key]))
        if (mine["Elo"], mine["Ehi"]) != (min(ref["E"]), max(ref["E"])):
            problems.append((words, "E"))
    res.check("ldpc_model_derivation_vs_generator", not problems and count >= 300,
              f"{count} valid of {tried} random descriptors compared" + (f", first problem {problems[0]}" if problems else ""))


def test_descriptor_errors(res, model):
    good = dict(bg=1, tbs=8424, g=16896, qm=2, nl=1)
    cases = [
        ("tbs", dict(good, tbs=1001)), ("tbs", dict(good, tbs=16)), ("tbs", dict(good, tbs=1278000)),
        ("qm", dict(good, qm=3)), ("qm", dict(good, qm=0)), ("nl", dict(good, nl=0)), ("nl", dict(good, nl=5)),
        ("segments", dict(good, tbs=17000, g=40000)), ("g", dict(good, g=1001)),
        ("g", dict(good, tbs=53288, g=72, qm=6, nl=2)), ("ncb", dict(good, lbrm=100)),
        ("emax", dict(good, tbs=24, bg=2, g=6000)), ("base", dict(good, base=0x100)),
        ("stored_len", dict(good, combine=1, stored_len=793)),
    ]
    wrong = []
    for name, fields in cases:
        got = model.derive(desc(**fields))
        if got != name:
            wrong.append((name, fields, got))
    ok = model.derive(desc(**dict(good, combine=1, stored_len=792)))
    if isinstance(ok, str):
        wrong.append(("ok", "stored_len 792", ok))
    res.check("ldpc_model_descriptor_errors", not wrong, f"{len(cases)} error rows" +
              (f", first wrong {wrong[0]}" if wrong else ""))


def test_interface_example(res, model):
    first = model.derive(desc(bg=1, tbs=53288, g=104544, qm=6, nl=2, write_back=1))
    retx = model.derive(desc(bg=1, tbs=53288, g=104544, qm=6, nl=2, rv=2, combine=1, write_back=1,
                             stored_len=467))
    want = {"C": 7, "Zc": 352, "F": 104, "Ncbc": 23128, "W": 723, "Elo": 14928, "Ehi": 14940, "k0c": 0,
            "Lc": 467}
    want_retx = {"k0": 11616, "k0c": 11512, "Lc": 723, "R": 46}
    got = {k: first[k] for k in want}
    got_retx = {k: retx[k] for k in want_retx}
    res.check("ldpc_model_interface_example", got == want and got_retx == want_retx, f"{got} {got_retx}")
    res.check("ldpc_interface_example_stride", first["stride"] == 23552,
              f"the stride rule gives {first['stride']} bytes for W = 723, the example states 23,552")


def test_rate_recovery(res, model, rng):
    configs = [(1, 8424, 0.9, 2, 16896, rv) for rv in range(4)]
    configs += [(1, 8424, 0.9, 4, 40000, 2), (1, 20496, 0.9, 6, 30000, 1), (1, 20496, 0.9, 6, 30000, 3)]
    configs += [(2, 1000, 0.2, 2, 6000, rv) for rv in range(4)]
    configs += [(2, 200, 0.2, 8, 3000, 3)]
    problems = []
    compared = 0
    for bg, tbs, rate, qm, g, rv in configs:
        words = desc(bg=bg, tbs=tbs, g=g, qm=qm, rv=rv)
        p = model.derive(words)
        if isinstance(p, str):
            problems.append(("descriptor error", p, bg, tbs, g))
            continue
        if any(e % p["Ncbc"] == 0 for e in (p["Elo"], p["Ehi"])):
            problems.append(("E is a multiple of Ncb'", bg, tbs, g))
            continue
        llrs = rng.integers(-7, 8, g)
        ref = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, MODULATION[qm], 1)
        zc, kp, F = p["Zc"], p["Kp"], p["F"]
        q = np.arange(p["Ncbc"])
        positions = np.where(q < kp - 2 * zc, q, q + F)
        offset = 0
        for r in range(p["C"]):
            e = p["Elo"] if r < p["C"] - (g // qm) % p["C"] else p["Ehi"]
            reply = model.ask(f"recover {' '.join('%x' % w for w in words)} {r} {byte_hex(llrs[offset:offset + e])}")
            offset += e
            acc = np.array([int(v) for v in reply.split()[1:]])
            compared += 1
            if not np.array_equal(acc, ref[positions, r]):
                problems.append((bg, tbs, qm, g, rv, r))
    res.check("ldpc_model_rate_recovery_vs_nrraterecoverldpc", not problems,
              f"{compared} CBs" + (f", first problem {problems[0]}" if problems else ""))


def test_rate_match_round_trip(res, model, rng):
    configs = [
        dict(bg=1, tbs=53288, g=104544, qm=6, nl=2, rv=2, tbs_lbrm=0),
        dict(bg=1, tbs=53288, g=104544, qm=6, nl=2, rv=3, tbs_lbrm=60000),
        dict(bg=1, tbs=8424, g=61440, qm=8, nl=4, rv=1, tbs_lbrm=0),
        dict(bg=2, tbs=3000, g=9600, qm=4, nl=3, rv=2, tbs_lbrm=3000),
        dict(bg=2, tbs=256, g=4000, qm=2, nl=2, rv=0, tbs_lbrm=0),
        dict(bg=2, tbs=5000, g=12000, qm=6, nl=1, rv=3, tbs_lbrm=4000),
    ]
    problems = []
    for job in configs:
        p = gen.derive(job)
        bits = rng.integers(0, 2, job["tbs"])
        codewords = gen.encode_cbs(bits, p)
        sent = np.concatenate([gen.rate_match(codewords[:, r], p, r) for r in range(p["C"])])
        if len(sent) != job["g"]:
            problems.append((job, "length"))
            continue
        words = desc(bg=job["bg"], tbs=job["tbs"], g=job["g"], qm=job["qm"], nl=job["nl"], rv=job["rv"],
                     lbrm=job["tbs_lbrm"])
        offset = 0
        for r in range(p["C"]):
            e = p["E"][r]
            llrs = 1 - 2 * sent[offset:offset + e]
            offset += e
            reply = model.ask(f"recover {' '.join('%x' % w for w in words)} {r} {byte_hex(llrs)}")
            acc = np.array([int(v) for v in reply.split()[1:]])
            buffer = codewords[: p["Ncb"], r]
            buffer = buffer[buffer != -1]
            hits = np.bincount((p["k0c"] + np.arange(e)) % p["Ncbc"], minlength=p["Ncbc"])
            if not np.array_equal(acc, (1 - 2 * buffer) * hits):
                problems.append((job, r))
    res.check("ldpc_generator_rate_match_round_trip", not problems,
              f"{len(configs)} TBs with NL 1 to 4 and limited buffers" + (f", problem {problems[0]}" if problems else ""))


def test_noise_free_decode(res, model, rng):
    failures = []
    count = 0
    for bg in (1, 2):
        kb = 22 if bg == 1 else 10
        for zc in LIFTING:
            for trial in range(2 if zc in (2, 384, 64, 72) else 1):
                F = max(1, zc // 2) if trial == 0 else 0
                kp = kb * zc - F
                message = rng.integers(0, 2, kp)
                p = {"bg": bg, "Zc": zc, "ils": gen.lifting_index(zc), "K": kb * zc, "C": 1, "F": F}
                block = np.concatenate([message, -np.ones(F, dtype=int)]).reshape(-1, 1)
                word = encode_block(block, p)
                buffer = word[word != -1]
                llrs = np.where(buffer == 0, 40, -40)
                reply = model.ask(f"decode {bg} {zc} {kp} 8 1 {byte_hex(llrs)}").split()
                bits = np.array([int(c) for c in reply[3]])
                count += 1
                if not np.array_equal(bits, message):
                    failures.append((bg, zc, F, int(np.sum(bits != message))))
    res.check("ldpc_model_noise_free_every_lifting_size", not failures,
              f"{count} CBs over 51 sizes of both graphs" + (f", failures {failures[:4]}" if failures else ""))


def encode_block(block, p):
    return gen.encode_blocks(block, p)[:, 0]


def test_crc(res, model, rng):
    problems = []
    for poly, name in (("24A", "24a"), ("24B", "24b"), ("16", "16")):
        for length in list(rng.integers(1, 3000, 20)) + [1, 24, 8448]:
            data = rng.integers(0, 2, int(length))
            coded = nrCRCEncode(data, poly)[:, 0]
            width = len(coded) - len(data)
            want = int("".join(str(int(b)) for b in coded[len(data):]), 2)
            got = int(model.ask(f"crc {name} {''.join(str(int(b)) for b in data)}"), 16)
            whole = int(model.ask(f"crc {name} {''.join(str(int(b)) for b in coded)}"), 16)
            if got != want or whole != 0 or width != (16 if poly == "16" else 24):
                problems.append((poly, int(length)))
    res.check("ldpc_model_crc_vs_nrcrcencode", not problems, "69 blocks" + (f", {problems[:3]}" if problems else ""))


def noisy_codewords(rng, bg, zc, snr_db, count, scale=2.0):
    kb = 22 if bg == 1 else 10
    kp = kb * zc
    p = {"bg": bg, "Zc": zc, "ils": gen.lifting_index(zc), "K": kp, "C": 1, "F": 0}
    for _ in range(count):
        message = rng.integers(0, 2, kp)
        word = encode_block(message.reshape(-1, 1), p)
        snr = 10 ** (snr_db / 10)
        sigma = np.sqrt(1 / (2 * snr))
        received = (1 - 2 * word) + sigma * rng.standard_normal(len(word))
        exact = 2 * received / sigma ** 2
        quantised = np.clip(np.rint(scale * exact), -127, 127).astype(int)
        yield message, exact, quantised


def test_nrldpcdecode(res, model, rng, order):
    summary = []
    for snr_db in (-1.0, -3.0, -4.0):
        model_ok = ref_ok = agree = count = 0
        bit_agree = bits_total = 0
        for message, exact, quantised in noisy_codewords(rng, 1, 384, snr_db, 4):
            reply = model.ask(f"decode 1 384 {len(message)} 8 0 {byte_hex(quantised)}").split()
            bits = np.array([int(c) for c in reply[3]])
            ref, _ = nrLDPCDecode(exact.reshape(-1, 1).copy(), 1, 8, Algorithm="Normalized min-sum",
                                  ScalingFactor=0.75)
            ref = ref[:, 0]
            count += 1
            model_ok += int(np.array_equal(bits, message))
            ref_ok += int(np.array_equal(ref, message))
            agree += int(np.array_equal(bits, ref))
            bit_agree += int(np.sum(bits == ref))
            bits_total += len(bits)
        summary.append((snr_db, model_ok, ref_ok, agree, count))
        res.info("ldpc_model_vs_nrldpcdecode",
                 f"BG1 Zc 384 rate 1/3 at {snr_db} dB, 8 iterations: model decodes {model_ok}/{count}, "
                 f"nrLDPCDecode {ref_ok}/{count}, same CB decisions {agree}/{count}, "
                 f"same bits {100.0 * bit_agree / bits_total:.2f} %")
    high = summary[0]
    res.check("ldpc_model_vs_nrldpcdecode", high[1] == high[4] and high[2] == high[4],
              "both decode every CB at the high-SNR point")


def test_float_decoder(res, model, rng, order):
    agree = both = count = 0
    for snr_db in (0.0, -5.0):
        for message, exact, quantised in noisy_codewords(rng, 2, 64, snr_db, 4):
            kp = len(message)
            reply = model.ask(f"decode 2 64 {kp} 8 1 {byte_hex(quantised)}").split()
            bits = np.array([int(c) for c in reply[3]])
            ncbc = 50 * 64
            _, fbits = float_decoder.decode(2, 64, gen.lifting_index(64), kp, 0, ncbc, -(-ncbc // 32), 42,
                                            quantised, order[2], 8, True)
            count += 1
            agree += int(np.array_equal(bits, fbits))
            both += int(np.array_equal(bits, message) and np.array_equal(fbits, message))
    res.info("ldpc_float_decoder", f"BG2 Zc 64: same decisions {agree}/{count}, both correct {both}/{count}")
    res.check("ldpc_float_decoder_runs", both >= 4, "the float and bit-true decoders both decode at 0 dB")


def read_order(path):
    order = {1: list(range(46)), 2: list(range(42))}
    if path != "natural":
        for line in open(path):
            line = line.split("#")[0].split()
            if line and line[0] in ("bg1:", "bg2:"):
                order[int(line[0][2])] = [int(v) for v in line[1:]]
    return order


def test_cases(res, model_path, row_order, build):
    scenarios = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "ldpc", "*.json")))
    if not scenarios:
        res.check("ldpc_cases_present", False, "no scenario in dv/tests/cases/ldpc")
        return
    for scenario in scenarios:
        name = os.path.splitext(os.path.basename(scenario))[0]
        stim = os.path.join(build, "cases", name + ".stim")
        exp = os.path.join(build, "cases", name + ".exp")
        gen_run = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "ldpc", "scripts", "gen_ldpc_case.py"),
                                  scenario, "-o", stim, "--model", model_path], capture_output=True, text=True)
        if gen_run.returncode:
            res.check(f"ldpc_case_{name}", False, "generator: " + gen_run.stderr.strip().splitlines()[-1])
            continue
        start = time.time()
        with open(exp, "w") as out:
            run = subprocess.run([model_path, "--row-order", row_order, stim], stdout=out, stderr=subprocess.PIPE,
                                 text=True)
        seconds = time.time() - start
        if run.returncode:
            res.check(f"ldpc_case_{name}", False, "model: " + run.stderr.strip())
            continue
        res.check(f"ldpc_case_{name}", *check_case(scenario, stim, exp))
        if name == "multi_cb":
            res.check("ldpc_model_speed_multi_cb", seconds < 1.0, f"{seconds:.2f} s for C = 7 at up to 8 iterations")


def check_case(scenario, stim, exp):
    """Decoded TBs with a passing CRC equal their source, and expected flags are met."""
    spec = json.load(open(scenario))
    sources = {}
    for line in open(stim):
        if line.startswith("# tb_source"):
            _, _, job_id, tag, data = line.split()
            sources.setdefault(int(tag, 16), []).append(data)
    lines = [line.split() for line in open(exp)]
    tbs = [(int(f[1], 16), f[3] if len(f) > 3 else "") for f in lines if f and f[0] == "tb"]
    statuses = [int(f[1], 16) for f in lines if f and f[0] == "sts"]
    problems = []
    tb_index = 0
    expected = {}
    # LLRs of mode zero or random carry no information, and an all-zero TB
    # passes the zero-initialized CRCs, so such a TB need not equal its source
    blind = {gen.number(job["tag"]) for job in spec["jobs"]
             if job.get("llr", {}).get("mode") in ("zero", "random")}
    for job in spec["jobs"]:
        if "expect_flags" in job:
            expected.setdefault(gen.number(job["tag"]), []).append(job["expect_flags"])
    decoded = 0
    for word in statuses:
        tag = word & 0xFF
        flags = [STATUS_FLAGS[k] for k in range(8) if word >> (8 + k) & 1]
        if "DECODED" in flags:
            if tb_index >= len(tbs) or tbs[tb_index][0] != tag:
                problems.append(f"no tb record for tag {tag:02x}")
                continue
            data = tbs[tb_index][1]
            tb_index += 1
            source = sources.get(tag, [None]).pop(0) if sources.get(tag) else None
            if "TB_CRC_FAIL" not in flags:
                decoded += 1
                if source is not None and data != source and tag not in blind:
                    problems.append(f"tag {tag:02x} passes its CRC with bytes unlike its source")
        if expected.get(tag):
            want = sorted(expected[tag].pop(0))
            if sorted(flags) != want:
                problems.append(f"tag {tag:02x} flags {flags}, expected {want}")
    if tb_index != len(tbs):
        problems.append("tb records without a decoded status")
    left = [tag for tag, wants in expected.items() if wants]
    if left:
        problems.append(f"no status for expected tags {left}")
    detail = f"{len(statuses)} statuses, {decoded} TBs decoded with a passing CRC"
    return not problems, detail + (f", {problems[0]}" if problems else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--row-order", default="natural")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "ldpc_model"))
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    res = Results()
    if not os.path.exists(args.model):
        res.check("ldpc_model_binary", False, f"{args.model} missing")
        sys.exit(1)
    print(f"INFO row order: {args.row_order}")
    model = Model(args.model, args.row_order)
    order = read_order(args.row_order)
    tests = [
        lambda: test_graphs(res),
        lambda: test_derivation(res, model, rng),
        lambda: test_derivation_vs_generator(res, model, rng),
        lambda: test_descriptor_errors(res, model),
        lambda: test_interface_example(res, model),
        lambda: test_rate_recovery(res, model, rng),
        lambda: test_rate_match_round_trip(res, model, rng),
        lambda: test_noise_free_decode(res, model, rng),
        lambda: test_crc(res, model, rng),
        lambda: test_nrldpcdecode(res, model, rng, order),
        lambda: test_float_decoder(res, model, rng, order),
        lambda: test_cases(res, args.model, args.row_order, args.build),
    ]
    for test in tests:
        try:
            test()
        except Exception as error:  # a crash is a failure, never a skip
            traceback.print_exc()
            res.check("ldpc_model_test_crash", False, f"{type(error).__name__}: {error}")
    if res.known:
        print(f"INFO known issues, not failing: {', '.join(res.known)}")
    if res.failed:
        print(f"FAIL test-ldpc-model ({len(res.failed)} failed: {', '.join(res.failed)})")
        sys.exit(1)
    print("PASS test-ldpc-model")


if __name__ == "__main__":
    main()
