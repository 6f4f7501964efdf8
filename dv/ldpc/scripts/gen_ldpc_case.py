#!/usr/bin/env python3
"""Turns a kpd_ldpc scenario (JSON) into a .stim case for the top-level testbench.

Scenario keys (all optional except jobs):
  name, seed            case name, random seed (default 1)
  settings              {key: decimal} testbench settings written as `set` records
  enable                write CTRL.ENABLE = 1 first and after every reset (default true)
  jobs                  list of jobs, each with
    id                  name used by steps and references (default str(tag))
    tag, bg (1/2), tbs, g, qm, nl, rv, tbs_lbrm, base, max_iter, et, combine, write_back
    stored_len          number, "lc:<job id>" (that job's combined length, which may itself refer on),
                        "sts:<job id>" (the STORED_LEN that job's status returns: its combined length
                        with write_back, else its own stored_len) or "lc:prior"
    data                "random" (default) or {"same_as": <job id>}, the TB bits
    llr                 {"mode": "clean", "amplitude": 32, "negative": n} (default; "negative" is the
                        magnitude given to 1 bits, up to 128, default the amplitude),
                        {"mode": "awgn", "snr_db": 1.0, "scale": 4.0, "clamp": 127},
                        {"mode": "random"} or {"mode": "zero"}
    packet              {"omit": bool, "tag": t, "beats": n (send only n beats), "no_tlast": bool
                         (no TLAST on the last beat sent), "extra_beats": n (beats after the G-th
                         LLR's, TLAST on the last), "llrs": n (LLRs sent when the job has no code),
                         "gap": idle cycles before each beat, "pad": "random"|"zero"}
    desc                {"d0".."d7": value} raw descriptor words that replace the built ones
    expect_flags        the exact set of status flags the model must give this job, e.g. ["DECODED"]
    expect_status       {"stored_len", "cbs", "cb_crc_fails", "iterations": number} fields the model's
                        status must have
    expect_derived      {name: value} values of derive() the job must have, e.g. {"F": 0, "k0c": 324},
                        so that a scenario keeps the corner it was written for
  memory                list of {"job": id, "fill": "random"|"zero", "words": n} (CB regions of the job,
                        words 0 to n - 1, default the job's stored length) or
                        {"job": id, "prior": {job keys}} (the soft bits an earlier transmission of the
                        job's TB leaves, computed by the model)
  rderr, wrerr          list of {"job": id, "cb": r, "burst": b} or {"addr": hex}
  steps                 event order, default: every push, then every packet; entries
                        {"push": id}, {"pushfull": id}, {"packet": id}, {"waitsts": n, "thread": "apb"|"llr"},
                        {"orphan": {"tag": t, "beats": n, "tlast": bool}},
                        {"apb": "W"|"R"|"E", "addr": a, "data": d, "expect": v|"x"}, {"reset": gap},
                        {"comment": text}; any entry may carry "gap" (idle cycles)

Expectations are checked against the model's output for the generated case (the model is run here
for it) and matched to statuses by tag in push order, so a job cut by a reset carries none. A job
expected DECODED without TB_CRC_FAIL must also return its own source bytes.

Numbers may be given as integers or "0x" strings. In the .stim file gaps, waitsts counts and set
values are decimal, every other number is hex.

Ordering rule. The model plays the records in file order, so an event written earlier is taken to
happen earlier, and a record of one thread is held up only by its own thread (waitsts holds both unless it names one).
Pairing by tag does not depend on the order of a push and its packet, but a refused push, a register
read of a changing value, an IRQ_STATUS clear or a CTRL.ENABLE change does, so such a step must follow
a waitsts that makes its order certain. Without steps, more than eight jobs are written with a
waitsts before each further push.

Steps done here instead of py3gpp: rate matching with a limited buffer (py3gpp has none) and the
per-CB E values for NL layers (py3gpp takes one layer, so each CB is matched alone with its own E).
BG2 codes with Zc up to 64 are encoded with py3gpp's base graph and encoder core directly, because
nrLDPCEncode picks the wrong shift set for them.
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrDLSCHInfo import getZlist
from py3gpp.nrLDPCEncode import _check_cw, _encode_thangaraj, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
DEFAULT_MODEL = os.path.join(ROOT, "build", "ldpc_model", "ldpc_model")
ROW_ORDER_TABLE = os.path.join(ROOT, "rtl", "ldpc", "tables", "ldpc_row_order.txt")
DEFAULT_ROW_ORDER = ROW_ORDER_TABLE if os.path.exists(ROW_ORDER_TABLE) else "natural"
STATUS_FLAGS = ["TB_CRC_FAIL", "DESC_ERROR", "PACKET_MISSING", "PACKET_SHORT", "PACKET_LONG",
                "AXI_READ_ERROR", "AXI_WRITE_ERROR", "DECODED"]
STATUS_FIELDS = {"cbs": (16, 9), "cb_crc_fails": (25, 9), "stored_len": (34, 10), "iterations": (44, 16)}
MODULATION = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
LIFT_SETS = [2, 3, 5, 7, 9, 11, 13, 15]


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def lifting_index(zc):
    a = zc
    while a % 2 == 0 and a not in LIFT_SETS:
        a //= 2
    if a not in LIFT_SETS:
        a = 2
    return LIFT_SETS.index(a)


def derive(job):
    """TB and CB parameters of TS 38.212, sections 5.2.2, 5.3.2 and 5.4.2.1, or None when not codable."""
    tbs, bg, qm, nl, g = job["tbs"], job["bg"], job["qm"], job["nl"], job["g"]
    if tbs < 24 or tbs % 8 or qm not in MODULATION or not 1 <= nl <= 4:
        return None
    p = {"bg": bg, "tbs": tbs, "qm": qm, "nl": nl, "g": g, "rv": job["rv"]}
    p["L"] = 24 if tbs > 3824 else 16
    p["B"] = B = tbs + p["L"]
    kcb = 8448 if bg == 1 else 3840
    C = 1 if B <= kcb else -(-B // (kcb - 24))
    Bp = B + 24 * C if C > 1 else B
    if Bp % C:
        return None
    Kp = Bp // C
    if bg == 1:
        kb = 22
    else:
        kb = 10 if B > 640 else 9 if B > 560 else 8 if B > 192 else 6
    zc = int(min(z for z in getZlist() if kb * z >= Kp))
    K = (22 if bg == 1 else 10) * zc
    N = (66 if bg == 1 else 50) * zc
    if g % (nl * qm) or g // (nl * qm) < C:
        return None
    Q = g // (nl * qm)
    lbrm = job.get("tbs_lbrm", 0)
    Ncb = N if lbrm == 0 else min(N, (3 * lbrm) // (2 * C))
    if Ncb < K - 2 * zc:
        return None
    F = K - Kp
    Ncbc = Ncb - F
    E = [nl * qm * (Q // C) if r < C - Q % C else nl * qm * -(-Q // C) for r in range(C)]
    if max(E) > 16 * Ncbc:
        return None
    m = ([0, 17, 33, 56] if bg == 1 else [0, 13, 25, 43])[job["rv"]]
    k0 = (m * Ncb // N) * zc
    k0c = k0 - min(F, max(0, k0 - (Kp - 2 * zc)))
    W = -(-Ncbc // 32)
    if job.get("base", 0) % 512 or (job.get("combine", 0) and job.get("stored_len", 0) > W):
        return None
    old = job.get("stored_len", 0) if job.get("combine", 0) else 0
    Lc = min(W, max(old, -(-(k0c + max(E)) // 32)))
    p.update(C=C, Kp=Kp, Zc=zc, ils=lifting_index(zc), K=K, N=N, F=F, Ncb=Ncb, Ncbc=Ncbc, E=E,
             k0=k0, k0c=k0c, W=W, Lc=Lc, stride=-(-W // 16) * 512)
    return p


def encode_cbs(bits, p):
    """CRC, segmentation and LDPC encoding with py3gpp; returns the N-bit codewords (filler -1)."""
    crc = "24A" if p["tbs"] > 3824 else "16"
    tb = nrCRCEncode(np.array(bits, dtype=int), crc)[:, 0]
    cbs = nrCodeBlockSegmentLDPC(tb, p["bg"])
    assert cbs.shape == (p["K"], p["C"]), f"segmentation gives {cbs.shape}"
    assert int(np.sum(cbs[:, 0] == -1)) == p["F"], "filler count differs from the derivation"
    return encode_blocks(cbs, p)


def encode_blocks(cbs, p):
    """LDPC encoding of K-bit blocks (filler -1), one a column."""
    zc = p["Zc"]
    if p["bg"] == 2 and zc <= 64:
        graph = _load_basegraph(p["ils"], 2)
        words = []
        for r in range(cbs.shape[1]):
            message = cbs[:, r].copy()
            filler = message == -1
            message[filler] = 0
            word = _encode_thangaraj(graph, zc, message).astype(int)
            assert _check_cw(graph, zc, word), "BG2 codeword fails its parity check"
            word[: p["K"]][filler] = -1
            words.append(word[2 * zc:])
        return np.array(words).T
    return nrLDPCEncode(cbs, p["bg"]).astype(int)


def rate_match(codeword, p, r):
    """Bit selection and interleaving of CB r (TS 38.212, sections 5.4.2.1 and 5.4.2.2)."""
    E, qm = p["E"][r], p["qm"]
    if p["Ncb"] == p["N"]:
        return np.array(nrRateMatchLDPC(codeword.reshape(-1, 1), E, p["rv"], MODULATION[qm], 1), dtype=int)
    buffer = codeword[: p["Ncb"]]
    buffer = buffer[buffer != -1]
    assert len(buffer) == p["Ncbc"]
    e = buffer[(p["k0c"] + np.arange(E)) % p["Ncbc"]]
    return e.reshape(qm, E // qm).ravel(order="F")


def transmitted_bits(bits, p):
    words = encode_cbs(bits, p)
    return np.concatenate([rate_match(words[:, r], p, r) for r in range(p["C"])])


def to_llrs(bits, mode, rng):
    kind = mode.get("mode", "clean")
    signs = 1 - 2 * np.asarray(bits, dtype=float)
    if kind == "clean":
        amplitude = number(mode.get("amplitude", 32))
        negative = number(mode.get("negative", amplitude))
        return np.where(signs > 0, amplitude, -negative).astype(int)
    if kind == "awgn":
        snr = 10 ** (float(mode["snr_db"]) / 10)
        sigma = np.sqrt(1 / (2 * snr))
        received = signs + sigma * rng.standard_normal(len(bits))
        llr = np.rint(float(mode.get("scale", 4.0)) * 2 * received / sigma ** 2)
        clamp = number(mode.get("clamp", 127))
        return np.clip(llr, -clamp, min(clamp, 127)).astype(int)
    if kind == "random":
        return rng.integers(-127, 128, len(bits))
    if kind == "zero":
        return np.zeros(len(bits), dtype=int)
    raise ValueError(f"unknown llr mode {kind}")


def word_hex(values):
    return "".join("%02x" % (int(v) & 0xFF) for v in reversed(list(values)))


class Case:
    def __init__(self, scenario, model):
        self.s = scenario
        self.model = model
        self.rng = np.random.default_rng(number(scenario.get("seed", 1)))
        self.jobs = {}
        self.order = []
        self.lines = []
        self.tb_bits = {}
        self.prior_lc = {}
        for raw in scenario["jobs"]:
            job = self.normalise(raw)
            if job["id"] in self.jobs:
                raise ValueError(f"job id {job['id']} used twice")
            self.jobs[job["id"]] = job
            self.order.append(job["id"])

    @staticmethod
    def normalise(raw):
        job = dict(raw)
        job["tag"] = number(job["tag"])
        job.setdefault("id", str(job["tag"]))
        for key, default in (("bg", 1), ("rv", 0), ("nl", 1), ("tbs_lbrm", 0), ("base", 0), ("max_iter", 0),
                             ("et", 0), ("combine", 0), ("write_back", 0)):
            job[key] = number(job.get(key, default))
        for key in ("tbs", "g", "qm"):
            job[key] = number(job[key])
        return job

    # references between jobs
    def stored_len(self, job, chain=()):
        value = job.get("stored_len", 0)
        if not isinstance(value, str) or value.startswith("0x") or value.isdigit():
            return number(value)
        kind, _, ref = value.partition(":")
        if kind not in ("lc", "sts") or not ref:
            raise ValueError(f"{job['id']}: stored_len {value} not understood")
        if kind == "lc" and ref == "prior":
            return self.prior_lc[job["id"]]
        if ref not in self.jobs:
            raise ValueError(f"{job['id']}: stored_len refers to unknown job {ref}")
        if ref in chain or ref == job["id"]:
            raise ValueError(f"{job['id']}: stored_len references loop through job {ref}")
        target = dict(self.jobs[ref])
        target["stored_len"] = self.stored_len(target, chain + (job["id"],))
        if kind == "sts" and not target["write_back"]:
            return target["stored_len"]
        p = derive(target)
        if p is None:
            raise ValueError(f"{job['id']}: stored_len refers to job {ref}, which has no valid code")
        return p["Lc"]

    def resolved(self, job):
        job = dict(job)
        job["stored_len"] = self.stored_len(job)
        return job

    def data_bits(self, job):
        if job["id"] in self.tb_bits:
            return self.tb_bits[job["id"]]
        source = job.get("data", "random")
        if isinstance(source, dict) and "same_as" in source:
            bits = self.data_bits(self.jobs[source["same_as"]])
            if len(bits) != job["tbs"]:
                raise ValueError(f"{job['id']}: same_as a TB of another size")
        elif isinstance(source, list):
            bits = np.array(source, dtype=int)
        else:
            bits = self.rng.integers(0, 2, job["tbs"])
        self.tb_bits[job["id"]] = bits
        return bits

    def descriptor(self, job):
        d = [0] * 8
        d[0] = (job["tag"] & 0xFF) | ((job["bg"] - 1) & 1) << 8 | (job["rv"] & 3) << 9 | (job["qm"] & 0xF) << 11
        d[0] |= (job["nl"] & 7) << 15 | (job["max_iter"] & 0x3F) << 18 | (job["et"] & 1) << 24
        d[0] |= (job["combine"] & 1) << 25 | (job["write_back"] & 1) << 26
        d[1] = job["tbs"] & 0x1FFFFF
        d[2] = job["g"] & 0xFFFFFF
        d[3] = job["tbs_lbrm"] & 0x1FFFFF
        d[4] = job["base"] & 0xFFFFFFFF
        d[5] = (job["base"] >> 32) & 0xFF
        d[6] = self.stored_len(job) & 0x3FF
        for key, value in job.get("desc", {}).items():
            d[int(key[1])] = number(value) & 0xFFFFFFFF
        return d

    # LLRs of a job's packet
    def packet_llrs(self, job):
        p = derive(self.resolved(job))
        mode = job.get("llr", {})
        packet = job.get("packet", {})
        if p is None or "desc" in job:
            count = number(packet.get("llrs", min(max(job["g"], 32), 4096)))
            return self.rng.integers(-127, 128, count), None
        bits = self.data_bits(job)
        sent = transmitted_bits(bits, p)
        assert len(sent) == job["g"]
        return to_llrs(sent, mode, self.rng), bits

    def emit(self, line):
        self.lines.append(line)

    def emit_packet(self, job, gap):
        packet = job.get("packet", {})
        if packet.get("omit"):
            self.emit(f"# packet of job {job['id']} omitted")
            return
        llrs, bits = self.packet_llrs(job)
        if bits is not None:
            tb_bytes = "".join("%02x" % int("".join(str(int(b)) for b in bits[k:k + 8]), 2)
                               for k in range(0, len(bits), 8))
            self.emit(f"# tb_source {job['id']} {job['tag']:02x} {tb_bytes}")
        tag = number(packet.get("tag", job["tag"]))
        beats = -(-len(llrs) // 32)
        pad = packet.get("pad", "random")
        padded = np.concatenate([llrs, self.rng.integers(-127, 128, beats * 32 - len(llrs))
                                 if pad == "random" else np.zeros(beats * 32 - len(llrs), dtype=int)])
        words = [padded[32 * k:32 * k + 32] for k in range(beats)]
        extra = number(packet.get("extra_beats", 0))
        words += [self.rng.integers(-127, 128, 32) for _ in range(extra)]
        sent = min(len(words), number(packet.get("beats", len(words))))
        beat_gap = number(packet.get("gap", 0))
        for k in range(sent):
            last = k == sent - 1 and not packet.get("no_tlast")
            self.emit(f"beat {gap if k == 0 else beat_gap} {tag:02x} {int(last)} {word_hex(words[k])}")

    def emit_push(self, job, gap, refused=False):
        words = " ".join("%08x" % w for w in self.descriptor(job))
        self.emit(f"{'pushfull' if refused else 'push'} {gap} {job['tag']:02x} {words}")

    # initial memory and error bursts
    def region_addr(self, entry):
        if "addr" in entry:
            return number(entry["addr"])
        job = self.resolved(self.jobs[entry["job"]])
        p = derive(job)
        return job["base"] + number(entry.get("cb", 0)) * p["stride"] + number(entry.get("burst", 0)) * 512

    def memory_records(self):
        for entry in self.s.get("memory", []):
            job = self.jobs[entry["job"]]
            if "prior" in entry:
                yield from self.prior_memory(job, entry["prior"])
                continue
            p = derive(self.resolved(job))
            words = number(entry.get("words", self.stored_len(job)))
            for r in range(p["C"]):
                for w in range(words):
                    values = self.rng.integers(-128, 128, 32) if entry.get("fill", "random") == "random" else [0] * 32
                    yield f"mem {job['base'] + r * p['stride'] + 32 * w:010x} {word_hex(values)}"

    def prior_memory(self, job, overrides):
        prior = {key: value for key, value in job.items() if key not in ("desc", "packet")}
        prior.update({"combine": 0, "write_back": 1, "stored_len": 0})
        prior.update(overrides)
        prior = self.normalise(prior)
        prior["data"] = [int(b) for b in self.data_bits(job)]
        p = derive(prior)
        if p is None:
            raise ValueError(f"{job['id']}: prior transmission has no valid code")
        self.prior_lc[job["id"]] = p["Lc"]
        sub = {"seed": number(self.s.get("seed", 1)) + 1000, "jobs": [prior]}
        case = Case(sub, self.model)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "prior.stim")
            with open(path, "w") as handle:
                handle.write(case.render())
            run = subprocess.run([self.model, "--row-order", "natural", path], capture_output=True, text=True)
            if run.returncode:
                raise RuntimeError(f"model failed on the prior transmission: {run.stderr}")
        yield f"# soft bits of an earlier transmission of job {job['id']} (rv {prior['rv']}), from the model"
        for line in run.stdout.splitlines():
            if line.startswith("memw "):
                yield "mem " + line[5:]

    # expectations, checked against the model's output
    def expected_jobs(self):
        return [i for i in self.order if "expect_flags" in self.jobs[i] or "expect_status" in self.jobs[i]]

    def check_expectations(self, exp_lines):
        pending = {}
        for step in self.steps():
            if "push" in step:
                job = self.jobs[step["push"]]
                pending.setdefault(job["tag"], []).append(job)
        tbs = [line.split() for line in exp_lines if line.startswith("tb ")]
        statuses = [int(line.split()[1], 16) for line in exp_lines if line.startswith("sts ")]
        problems = []
        checked = set()
        tb_index = 0
        for word in statuses:
            tag = word & 0xFF
            flags = sorted(STATUS_FLAGS[k] for k in range(8) if word >> (8 + k) & 1)
            data = None
            if "DECODED" in flags:
                if tb_index < len(tbs):
                    data = tbs[tb_index][3] if len(tbs[tb_index]) > 3 else ""
                tb_index += 1
            if not pending.get(tag):
                problems.append(f"status {word:016x} of tag {tag:02x} matches no push")
                continue
            job = pending[tag].pop(0)
            if job["id"] not in self.expected_jobs():
                continue
            checked.add(job["id"])
            what = f"job {job['id']} (tag {tag:02x})"
            want = job.get("expect_flags")
            if want is not None and flags != sorted(want):
                problems.append(f"{what}: model flags {flags}, expected {sorted(want)}")
            for field, value in job.get("expect_status", {}).items():
                low, width = STATUS_FIELDS[field]
                seen = word >> low & ((1 << width) - 1)
                if seen != number(value):
                    problems.append(f"{what}: model {field} {seen}, expected {number(value)}")
            if want is not None and "DECODED" in want and "TB_CRC_FAIL" not in want and data is not None:
                bits = self.data_bits(job)
                source = "".join("%02x" % int("".join(str(int(b)) for b in bits[k:k + 8]), 2)
                                 for k in range(0, len(bits), 8))
                if data != source:
                    problems.append(f"{what}: model bytes differ from the job's source")
        for i in self.expected_jobs():
            if i not in checked:
                problems.append(f"job {i}: no status in the model's output")
        return problems

    def steps(self):
        if "steps" in self.s:
            return self.s["steps"]
        steps = [{"push": i} for i in self.order[:8]]
        for k, i in enumerate(self.order):
            steps.append({"packet": i})
            if k + 8 < len(self.order):
                steps.append({"waitsts": k + 1})
                steps.append({"push": self.order[k + 8]})
        return steps

    def check_derived(self):
        for i in self.order:
            job = self.jobs[i]
            if "expect_derived" not in job:
                continue
            p = derive(self.resolved(job))
            if p is None:
                raise ValueError(f"job {i}: expect_derived on a descriptor in error")
            for key, value in job["expect_derived"].items():
                seen = [int(v) for v in p[key]] if isinstance(p[key], list) else int(p[key])
                want = [number(v) for v in value] if isinstance(value, list) else number(value)
                if seen != want:
                    raise ValueError(f"job {i}: {key} is {seen}, the scenario expects {want}")

    def render(self):
        s = self.s
        self.check_derived()
        memory = list(self.memory_records())
        self.emit(f"# kpd_ldpc case {s.get('name', 'unnamed')}, from gen_ldpc_case.py")
        self.emit("# records are played in file order, see the ordering rule of the generator")
        self.emit(f"set seed {number(s.get('seed', 1))}")
        for key, value in s.get("settings", {}).items():
            self.emit(f"set {key} {number(value)}")
        self.lines.extend(memory)
        for kind in ("rderr", "wrerr"):
            for entry in s.get(kind, []):
                self.emit(f"{kind} {self.region_addr(entry):010x}")
        enable = s.get("enable", True)
        if enable:
            self.emit("apb 0 W 008 00000001")
        for step in self.steps():
            gap = number(step.get("gap", 0))
            if "push" in step:
                self.emit_push(self.jobs[step["push"]], gap)
            elif "pushfull" in step:
                self.emit_push(self.jobs[step["pushfull"]], gap, refused=True)
            elif "packet" in step:
                self.emit_packet(self.jobs[step["packet"]], gap)
            elif "waitsts" in step:
                thread = step.get("thread", "")
                self.emit(f"waitsts {thread + ' ' if thread else ''}{number(step['waitsts'])}")
            elif "orphan" in step:
                orphan = step["orphan"]
                count = number(orphan.get("beats", 1))
                for k in range(count):
                    last = int(k == count - 1 and orphan.get("tlast", True))
                    self.emit(f"beat {gap if k == 0 else 0} {number(orphan['tag']):02x} {last} "
                              f"{word_hex(self.rng.integers(-127, 128, 32))}")
            elif "apb" in step:
                op = step["apb"]
                addr = number(step["addr"])
                if op == "W":
                    self.emit(f"apb {gap} W {addr:03x} {number(step['data']):08x}")
                elif op == "R":
                    expect = step.get("expect", "x")
                    expect = "x" if expect == "x" else "%08x" % number(expect)
                    self.emit(f"apb {gap} R {addr:03x} {expect}")
                else:
                    self.emit(f"apb {gap} E {addr:03x}")
            elif "reset" in step:
                self.emit(f"reset {number(step['reset'])}")
                if enable:
                    self.emit("apb 0 W 008 00000001")
            elif "comment" in step:
                self.emit(f"# {step['comment']}")
            else:
                raise ValueError(f"unknown step {step}")
        self.emit("end")
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("scenario")
    parser.add_argument("-o", "--output", help="the .stim file (default stdout)")
    parser.add_argument("--model", default=DEFAULT_MODEL, help="model binary, for earlier transmissions")
    parser.add_argument("--row-order", default=DEFAULT_ROW_ORDER, help="the decoder's row order for the model")
    args = parser.parse_args()
    with open(args.scenario) as handle:
        scenario = json.load(handle)
    scenario.setdefault("name", os.path.splitext(os.path.basename(args.scenario))[0])
    case = Case(scenario, args.model)
    text = case.render()
    if args.output:
        os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    if case.expected_jobs():
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "case.stim")
            with open(path, "w") as handle:
                handle.write(text)
            run = subprocess.run([args.model, "--row-order", args.row_order, path], capture_output=True, text=True)
        if run.returncode:
            sys.stderr.write(f"gen_ldpc_case: model failed on the case: {run.stderr}")
            return 1
        problems = case.check_expectations(run.stdout.splitlines())
        if problems:
            for problem in problems:
                sys.stderr.write(f"gen_ldpc_case: {scenario['name']}: {problem}\n")
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
