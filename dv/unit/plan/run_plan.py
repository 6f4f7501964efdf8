#!/usr/bin/env python3
"""Planner unit tests: build each case, run the testbench and compare with the model."""
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import plan_model  # noqa: E402


class Config:
    """Configuration RAM image of four cells, in the interface's layout."""

    def __init__(self):
        self.mem = [0] * 1024

    def put(self, cell, word, value):
        self.mem[cell * 256 + word] = value & 0xFFFFFFFF

    def bwp(self, cell, b, mu, valid=1):
        self.put(cell, b, mu | valid << 31)

    def cell_id(self, cell, pci):
        self.put(cell, 4, pci)

    def size(self, cell, s, a, cls, mask):
        self.put(cell, 8 + s, a | cls << 8 | mask << 16)

    def rnti(self, cell, r, value, rtype, valid=1):
        self.put(cell, 0x10 + r, value | rtype << 16 | valid << 31)

    def coreset(self, cell, b, k, bitmap, dur, offset=0, ilv=0, bcode=2, rcode=0, shift=0,
                qcl=None, dmrs=None, mult=39827, seed=0x4321, modulus=65537, valid=1):
        base = 0x20 + 6 * (3 * b + k)
        self.put(cell, base, bitmap & 0xFFFFFFFF)
        self.put(cell, base + 1, (bitmap >> 32) | offset << 16 | dur << 26 | ilv << 28 | valid << 31)
        q = 0 if qcl is None else (qcl | 8)
        self.put(cell, base + 2, bcode | rcode << 2 | shift << 8 | q << 20)
        self.put(cell, base + 3, 0 if dmrs is None else (dmrs | 1 << 16))
        self.put(cell, base + 4, mult | seed << 16)
        self.put(cell, base + 5, modulus)

    def sset(self, cell, b, n, cs=0, css=0, symbols=1, sizes=1, cand=(0, 0, 0, 0, 0), rnti=1,
             period=1, offset=0, duration=1, enable=1):
        base = 0x68 + 3 * (10 * b + n)
        self.put(cell, base, period | offset << 12 | cs << 24 | css << 28 | enable << 31)
        self.put(cell, base + 1, duration | symbols << 12 | sizes << 26)
        c = 0
        for i, v in enumerate(cand):
            c |= v << (4 * i)
        self.put(cell, base + 2, c | rnti << 20)


def basic_cell(cfg, cell=0, b=0, mu=1):
    cfg.bwp(cell, b, mu)
    cfg.cell_id(cell, 101 + cell)
    cfg.size(cell, 0, 40, 0, 0x03)
    cfg.size(cell, 1, 24, 1, 0x70)
    cfg.rnti(cell, 0, 0x1234, 0)
    cfg.rnti(cell, 1, 0xFFFF, 4)


# directed cases: (name, builder) -> cfg, regs, requests, burst, release
def case_main():
    cfg = Config()
    basic_cell(cfg)
    cfg.coreset(0, 0, 0, 0xFF, 1)
    cfg.coreset(0, 0, 1, 0xFFF, 2, offset=48, dmrs=777)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=1, symbols=1, sizes=1, cand=(6, 6, 2, 2, 0), rnti=0x01)
    return cfg, plan_model.Regs(), [{0: (5, 3, 0)}], False, True


def case_nce_odd():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0x1F, 1)
    cfg.coreset(0, 0, 1, 0x7 << 10, 1)
    cfg.sset(0, 0, 0, cs=0, symbols=1, cand=(3, 2, 2, 1, 1), rnti=0x01)
    cfg.sset(0, 0, 1, cs=1, symbols=2, cand=(2, 1, 1, 1, 0), rnti=0x01)
    return cfg, plan_model.Regs(), [{0: (17, 7, 0)}], False, True


def case_al16():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.size(0, 2, 100, 0, 0x01)
    cfg.coreset(0, 0, 0, 0xFFFF, 1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 0, 0, 1), rnti=0x10)
    cfg.sset(0, 0, 1, cs=0, symbols=1, sizes=5, cand=(2, 0, 0, 0, 1), rnti=0x01)
    return cfg, plan_model.Regs(), [{0: (3, 9, 0)}], False, True


def case_css_limit(c_limit):
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFFFF, 1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 4, 2, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=0, symbols=1, sizes=1, cand=(2, 2, 0, 0, 0), rnti=0x01)
    regs = plan_model.Regs(c_max=(c_limit, 56, 48, 32))
    return cfg, regs, [{0: (0, 0, 0)}], False, True


def case_merge():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.size(0, 0, 10, 0, 0x01)
    cfg.size(0, 1, 12, 1, 0x10)
    cfg.coreset(0, 0, 0, 0xFF, 2)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=3, cand=(0, 0, 2, 1, 0), rnti=0x11)
    cfg.sset(0, 0, 1, cs=0, symbols=1, sizes=3, cand=(0, 4, 2, 1, 0), rnti=0x01)
    return cfg, plan_model.Regs(), [{0: (0, 1, 0)}], False, True


def case_uss120():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.size(0, 0, 20, 0, 0x01)
    cfg.size(0, 1, 30, 0, 0x01)
    cfg.size(0, 2, 50, 1, 0x11)
    cfg.coreset(0, 0, 0, 0xFFFF, 3)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=4, cand=(0, 0, 4, 2, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=0, symbols=1, sizes=7, cand=(8, 8, 8, 8, 8), rnti=0x11)
    cfg.sset(0, 0, 2, cs=0, symbols=1, sizes=1, cand=(1, 0, 0, 0, 0), rnti=0x01)
    return cfg, plan_model.Regs(), [{0: (0, 4, 0)}], False, True


def case_three_cs():
    cfg = Config()
    basic_cell(cfg, mu=1)
    for k in range(3):
        cfg.coreset(0, 0, k, 0xF << (4 * k), 1, dmrs=500 + k if k else None)
        cfg.sset(0, 0, k, cs=k, css=int(k == 0), symbols=1 << k, sizes=1 if k else 2,
                 cand=(2, 2, 1, 0, 0), rnti=0x01 if k else 0x10)
    return cfg, plan_model.Regs(), [{0: (9, 11, 0)}], False, True


def case_qcl():
    cfg = Config()
    basic_cell(cfg, mu=1)
    basic_cell(cfg, cell=1, mu=1)
    cfg.coreset(0, 0, 0, 0xF, 2, qcl=1)
    cfg.coreset(0, 0, 1, 0xF0, 1, qcl=2)
    cfg.coreset(0, 0, 2, 0xF00, 1, qcl=1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 1, 0, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=1, symbols=0b1010, cand=(2, 1, 0, 0, 0))
    cfg.sset(0, 0, 2, cs=2, symbols=0b10, cand=(2, 1, 0, 0, 0))
    cfg.coreset(1, 0, 0, 0xFF, 1, qcl=3)
    cfg.sset(1, 0, 0, cs=0, css=1, symbols=0b100, sizes=2, cand=(0, 0, 1, 1, 0), rnti=0x10)
    cfg.sset(1, 0, 1, cs=0, symbols=0b1000, cand=(2, 2, 0, 0, 0))
    regs = plan_model.Regs(primary=1, band=0)
    return cfg, regs, [{0: (1, 2, 0), 1: (1, 2, 0)}], False, True


def case_qcl_band_group():
    cfg = Config()
    for cell in range(3):
        basic_cell(cfg, cell=cell, mu=1)
    cfg.coreset(0, 0, 0, 0xFF, 1, qcl=1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 0, 0), rnti=0x10)
    for cell in (1, 2):
        cfg.coreset(cell, 0, 0, 0xFF, 2, qcl=2)
        cfg.sset(cell, 0, 0, cs=0, symbols=0b10001, cand=(2, 2, 0, 0, 0))
    regs = plan_model.Regs(primary=1, band=0b100000)
    return cfg, regs, [{c: (4, 8, 0) for c in range(3)}], False, True


def case_crossing():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 1)
    cfg.coreset(0, 0, 1, 0xFF00, 3)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 0, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=1, symbols=0b10, cand=(2, 2, 0, 0, 0))
    cfg.sset(0, 0, 2, cs=1, symbols=0b10000, cand=(2, 0, 0, 0, 0))
    return cfg, plan_model.Regs(), [{0: (2, 2, 0)}], False, True


def case_geometry():
    cfg = Config()
    basic_cell(cfg, mu=2)
    cfg.coreset(0, 0, 0, 0x3F, 2, ilv=1, bcode=2, rcode=1, shift=77)
    cfg.coreset(0, 0, 1, 0x1F, 3, ilv=1, bcode=0, rcode=0)
    cfg.coreset(0, 0, 2, 0x7 << 43, 1, offset=10)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=0b10000000001001, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=1, symbols=1)
    cfg.sset(0, 0, 2, cs=2, symbols=1)
    cfg.sset(0, 0, 3, cs=3, symbols=1)
    cfg.sset(0, 0, 4, cs=0, symbols=0b01001001001001, cand=(1, 1, 0, 0, 0))
    cfg.sset(0, 0, 5, cs=0, symbols=0b100, cand=(1, 0, 0, 0, 0))
    return cfg, plan_model.Regs(), [{0: (100, 30, 0)}], False, True


def case_interleaved():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 3, ilv=1, bcode=1, rcode=2, shift=300)
    cfg.coreset(0, 0, 1, 0x3F0, 1, ilv=1, bcode=0, rcode=1, shift=5, offset=3)
    cfg.coreset(0, 0, 2, 0x3, 2, ilv=1, bcode=2, rcode=2)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 2, 1), rnti=0x10)
    cfg.sset(0, 0, 1, cs=1, symbols=0b1000, cand=(4, 2, 1, 0, 0))
    cfg.sset(0, 0, 2, cs=2, symbols=0b100000, cand=(1, 1, 0, 0, 0))
    return cfg, plan_model.Regs(), [{0: (7, 5, 0)}], False, True


def case_ca():
    cfg = Config()
    for cell in range(4):
        basic_cell(cfg, cell=cell, b=cell % 2, mu=1)
        cfg.coreset(cell, cell % 2, 0, 0xFFF, 2, dmrs=900 + cell)
        cfg.sset(cell, cell % 2, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
        cfg.sset(cell, cell % 2, 1, cs=0, symbols=0b10000001, cand=(4, 4, 2, 1, 0))
    regs = plan_model.Regs(primary=1, band=0b01010000, n_cap=2, n_cells=(0, 4, 0, 0))
    req = {c: (50 + c, 10 + c, c % 2) for c in range(4)}
    return cfg, regs, [req], False, True


def case_burst():
    cfg, regs, _, _, _ = case_ca()
    reqs = [{0: (1, 1, 0), 2: (1, 1, 0)}, {1: (1, 1, 1)}, {3: (1, 2, 1)}]
    return cfg, regs, reqs, True, True


def case_exhaust():
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 1)
    cfg.sset(0, 0, 0, cs=0, symbols=0b1001001001, cand=(1, 0, 0, 0, 0))
    reqs = [{0: (0, s, 0)} for s in range(3)]
    return cfg, plan_model.Regs(), reqs, False, False


def case_context_release():
    # the second request is taken while the first one's contexts are held
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=0b10001, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
    return cfg, plan_model.Regs(), [{0: (3, 4, 0)}, {0: (3, 5, 0)}], 2, 2


def case_same_cell_pass2():
    # requests of cells 0 and 1 taken while the previous ones are in pass 2
    cfg = Config()
    for cell in range(2):
        basic_cell(cfg, cell=cell, mu=1)
        cfg.coreset(cell, 0, 0, 0xFFF, 2, dmrs=300 + cell)
        cfg.coreset(cell, 0, 1, 0xFF << 20, 1, mult=1000 + cell, seed=77 + cell)
        cfg.sset(cell, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
        cfg.sset(cell, 0, 1, cs=0, symbols=0b100000001, cand=(4, 4, 2, 1, 0))
        cfg.sset(cell, 0, 2, cs=1, symbols=0b10000, cand=(2, 2, 1, 0, 0))
    reqs = [{0: (8, 2, 0), 1: (8, 2, 0)}, {0: (8, 3, 0)}, {0: (8, 4, 0), 1: (8, 4, 0)}]
    return cfg, plan_model.Regs(), reqs, 2, 2


def case_same_cell_queued():
    # Three requests of one cell are taken together. The second runs pass 1
    # before the first one's pass 2, so it cannot take a context that pass 2
    # frees, and the third waits for that pass 2.
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 1)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=0b10001, sizes=2, cand=(0, 0, 2, 1, 0), rnti=0x10)
    return cfg, plan_model.Regs(), [{0: (3, 4, 0)}, {0: (3, 5, 0)}, {0: (3, 6, 0)}], 1, 2


def case_ca_limit(cells_at_mu):
    # CA limits with N_CELLS[mu] of 5 to 15 and a sum above N_CAP
    cfg, _, reqs, _, _ = case_ca()
    rng = random.Random(cells_at_mu)
    n_cells = [rng.randrange(16) for _ in range(4)]
    n_cells[1] = cells_at_mu
    regs = plan_model.Regs(primary=1, band=0b01010000, m_max=(44, rng.randrange(8, 64), 22, 20),
                           c_max=(56, rng.randrange(16, 256), 48, 32),
                           n_cap=rng.randrange(1, min(sum(n_cells), 32)), n_cells=n_cells)
    return cfg, regs, reqs, False, True


def case_merge_rollback():
    # the USS set widens both CSS decodes, then overflows M and is undone
    cfg = Config()
    basic_cell(cfg, mu=0)
    cfg.coreset(0, 0, 0, 0xFF, 2, modulus=0)
    cfg.sset(0, 0, 0, cs=0, css=1, symbols=1, sizes=2, cand=(0, 0, 2, 0, 0), rnti=0x10)
    cfg.sset(0, 0, 1, cs=0, symbols=1, sizes=2, cand=(0, 0, 2, 2, 1), rnti=0x10)
    regs = plan_model.Regs(m_max=(3, 36, 22, 20))
    return cfg, regs, [{0: (6, 1, 0)}], False, True


def random_case(seed):
    rng = random.Random(seed)
    cfg = Config()
    cfg.mem = [rng.getrandbits(32) & 0x0000FFFF for _ in range(1024)]
    reqs = []
    for cell in range(4):
        for b in range(4):
            mu = rng.randrange(4)
            cfg.bwp(cell, b, mu, valid=int(rng.random() < 0.9))
            for k in range(3):
                ilv = int(rng.random() < 0.4)
                groups = rng.choice([1, 2, 3, 4, 6, 8, 12, 16, 45])
                bitmap = sum(1 << g for g in rng.sample(range(45), groups))
                cfg.coreset(cell, b, k, bitmap, rng.choice([0, 1, 1, 2, 2, 3]),
                            offset=rng.choice([0, 0, 3, 20]), ilv=ilv, bcode=rng.randrange(4),
                            rcode=rng.randrange(4), shift=rng.randrange(512),
                            qcl=rng.choice([None, None, 0, 1, 2]),
                            dmrs=rng.choice([None, rng.randrange(65536)]),
                            mult=rng.randrange(65536), seed=rng.randrange(65536),
                            modulus=rng.choice([65537, 65537, rng.randrange(131072), 0]),
                            valid=int(rng.random() < 0.95))
            for n in range(10):
                period = rng.choice([1, 1, 2, 4, 5, 10, 16, 40, 0])
                cfg.sset(cell, b, n, cs=rng.choice([0, 1, 2, 0, 1, 2, 3]), css=int(rng.random() < 0.3),
                         symbols=sum(1 << s for s in rng.sample(range(14), rng.choice([1, 1, 2, 3]))),
                         sizes=rng.randrange(16),
                         cand=tuple(rng.choice([0, 0, 1, 2, 4, 8]) for _ in range(5)),
                         rnti=rng.randrange(256), period=period,
                         offset=rng.randrange(max(period, 1)) if rng.random() < 0.9 else rng.randrange(4096),
                         duration=rng.randrange(1, max(period, 1) + 1), enable=int(rng.random() < 0.6))
        cfg.cell_id(cell, rng.randrange(1008))
        for s in range(4):
            cfg.size(cell, s, rng.choice([0, rng.randrange(1, 141), rng.randrange(1, 60)]),
                     int(rng.random() < 0.3), rng.randrange(256))
        for r in range(16):
            cfg.rnti(cell, r, rng.randrange(65536), rng.randrange(8), valid=int(rng.random() < 0.5))
    regs = plan_model.Regs(primary=rng.randrange(16), band=rng.randrange(256),
                           m_max=[rng.randrange(10, 64) for _ in range(4)],
                           c_max=[rng.randrange(16, 256) for _ in range(4)],
                           n_cap=rng.randrange(1, 8), n_cells=[rng.randrange(4) for _ in range(4)])
    burst = rng.random() < 0.5
    for _ in range(rng.randrange(1, 4)):
        cells = rng.sample(range(4), rng.randrange(1, 5))
        reqs.append({c: (rng.randrange(1024), rng.randrange(80), rng.randrange(4)) for c in cells})
    return cfg, regs, reqs, burst, rng.random() < 0.7


def write_case(path, cfg, regs, reqs, burst, release, ready_pct, seed):
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "cfg.hex"), "w") as f:
        f.write("\n".join("%08x" % w for w in cfg.mem) + "\n")
    with open(os.path.join(path, "stim.txt"), "w") as f:
        head = [regs.primary, regs.band] + regs.m_max + regs.c_max + [regs.n_cap] + regs.n_cells
        head += [int(burst), int(release), ready_pct, seed, len(reqs)]
        f.write(" ".join(map(str, head)) + "\n")
        for req in reqs:
            mask = sum(1 << c for c in req)
            row = [mask]
            row += [req.get(c, (0, 0, 0))[0] for c in range(4)]
            row += [req.get(c, (0, 0, 0))[1] for c in range(4)]
            row += [req.get(c, (0, 0, 0))[2] for c in range(4)]
            f.write(" ".join(map(str, row)) + "\n")


def parse_log(path):
    snap, desc = {}, {}
    windows, commits, errors = [], [], [0] * 16
    cycles = None
    failures = []
    with open(path) as f:
        for line in f:
            part = line.split()
            if not part:
                continue
            if part[0] == "S":
                snap[int(part[1])] = int(part[2], 16)
            elif part[0] == "D":
                desc[int(part[1])] = int(part[2], 16)
            elif part[0] == "W":
                cell, ctx, slot, first, last = map(int, part[1:])
                base = (cell * 8 + ctx) * 64
                windows.append((cell, ctx, slot, first, last, [snap.get(base + w) for w in range(64)]))
            elif part[0] == "C":
                cell, ctx, c, s = map(int, part[1:])
                base = (cell * 8 + ctx) * 64
                commits.append((cell, ctx, c, s, [desc.get(base + e) for e in range(c)],
                                [desc.get(base + 63 - e) for e in range(s)]))
            elif part[0] == "E":
                errors[int(part[1])] += 1
            elif part[0] == "T":
                cycles = int(part[1])
            elif part[0] == "F":
                failures.append(line[2:].strip())
            else:
                raise ValueError("unparsed log line: " + line.strip())
    return windows, commits, errors, cycles, failures


def compare(model, log):
    windows, commits, errors, _, failures = log
    if failures:
        return failures[0]
    if len(windows) != len(model.windows):
        return "windows %d, expected %d" % (len(windows), len(model.windows))
    for got, exp in zip(windows, model.windows):
        if got[:5] != exp[:5]:
            return "window %s, expected %s" % (got[:5], exp[:5])
        for w in range(64):
            if got[5][w] != exp[5][w]:
                return "window %s snapshot word %d: %s, expected %08x" % (
                    got[:5], w, "unwritten" if got[5][w] is None else "%08x" % got[5][w], exp[5][w])
    if len(commits) != len(model.commits):
        return "commits %d, expected %d" % (len(commits), len(model.commits))
    for got, exp in zip(commits, model.commits):
        if got[:4] != exp[:4]:
            return "commit %s, expected %s" % (got[:4], exp[:4])
        for name, g, e in (("C", got[4], exp[4]), ("special", got[5], exp[5])):
            for i, (a, b) in enumerate(zip(g, e)):
                if a != b:
                    return "commit %s %s entry %d: %s, expected %016x" % (
                        got[:2], name, i, "unwritten" if a is None else "%016x" % a, b)
    if errors[:12] != model.errors[:12]:
        return "error counts %s, expected %s" % (errors[:12], model.errors[:12])
    return None


def main():
    build = sys.argv[1]
    sim = os.path.join(build, "obj", "Vtb_plan")
    cases = [
        ("main_path", case_main), ("nce_odd", case_nce_odd), ("al16_one_symbol", case_al16),
        ("css_at_limit", lambda: case_css_limit(16)), ("css_over_limit", lambda: case_css_limit(15)),
        ("merge_same_k", case_merge), ("uss_120_rollback", case_uss120),
        ("three_coresets", case_three_cs), ("qcl_typed", case_qcl), ("qcl_band_group", case_qcl_band_group),
        ("crossing_occasion", case_crossing), ("geometry", case_geometry),
        ("interleaved", case_interleaved), ("ca_four_cells", case_ca), ("burst_requests", case_burst),
        ("context_exhaustion", case_exhaust),
    ]
    for seed in range(1, 31):
        cases.append(("random_%d" % seed, lambda seed=seed: random_case(seed)))
    cases += [("context_released_after_request", case_context_release),
              ("same_cell_in_pass2", case_same_cell_pass2), ("merge_then_rollback", case_merge_rollback),
              ("same_cell_queued", case_same_cell_queued)]
    for cells_at_mu in range(5, 16):
        cases.append(("ca_limit_%d" % cells_at_mu, lambda n=cells_at_mu: case_ca_limit(n)))
    passed = failed = 0
    for index, (name, build_case) in enumerate(cases):
        cfg, regs, reqs, burst, release = build_case()
        path = os.path.join(build, "cases", name)
        ready = 100 if index % 3 == 0 else 60
        write_case(path, cfg, regs, reqs, burst, release, ready, index + 1)
        try:
            run = subprocess.run([sim, "+case=" + path], capture_output=True, text=True, timeout=600)
            text = run.stdout + run.stderr
            if run.returncode != 0 or "TIMEOUT" in text or "Assertion failed" in text or "%Error" in text:
                why = "simulation: " + " | ".join(text.strip().splitlines()[-3:])
            else:
                model = plan_model.run(cfg.mem, regs, reqs, burst, release)
                log = parse_log(os.path.join(path, "rtl.log"))
                why = compare(model, log)
                if why is None and name == "ca_four_cells" and log[3] > 4000:
                    why = "windows of four ticks took %d cycles, target 4000" % log[3]
                if why is None and sum(len(c[4]) + len(c[5]) for c in model.commits) == 0 \
                        and name.startswith(("main", "nce", "al16", "css_at", "merge", "uss", "three", "qcl", "cross", "inter", "ca_",
                                             "context_rel", "same_cell")):
                    why = "case plans no decode"
        except Exception as exc:  # a crash is a failure, never a skip
            why = "%s: %s" % (type(exc).__name__, exc)
        if why is None:
            passed += 1
            print("PASS plan_%s" % name)
        else:
            failed += 1
            print("FAIL plan_%s: %s" % (name, why))
    print("%d passed, %d failed" % (passed, failed))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
