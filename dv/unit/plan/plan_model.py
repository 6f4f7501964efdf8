"""Reference model of the planner, written from the specification's Planning section."""

E_OCC_OVERFLOW = 1
E_OCC_CROSSING = 2
E_CSS_OVER_LIMIT = 3
E_OVERBOOK_SCELL = 4
E_SIZE_BUDGET = 5
E_K_GT_E = 6
E_CFG_GEOMETRY = 7
E_OVERBOOK_PCELL = 11

BUNDLE = {0: 2, 1: 3, 2: 6}
ROWS = {0: 2, 1: 3, 2: 6}


def bits(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class Regs:
    def __init__(self, primary=1, band=0, m_max=(44, 36, 22, 20), c_max=(56, 56, 48, 32),
                 n_cap=4, n_cells=(0, 0, 0, 0)):
        self.primary = primary
        self.band = band
        self.m_max = list(m_max)
        self.c_max = list(c_max)
        self.n_cap = n_cap
        self.n_cells = list(n_cells)

    def band_of(self, cell):
        return (self.band >> (2 * cell)) & 3


class Coreset:
    pass


class CellPlan:
    """What pass 1 leaves for pass 2 of one cell."""
    pass


class Planner:
    def __init__(self, cfg, regs):
        self.cfg = cfg
        self.regs = regs
        self.free = [set(range(8)) for _ in range(4)]
        self.windows = []      # (cell, ctx, slot, first, last, snapshot words)
        self.commits = []      # (cell, ctx, c, s, c list, s list)
        self.errors = [0] * 16
        self.plans = {}

    def word(self, cell, w):
        return self.cfg[cell * 256 + w]

    def err(self, cause, count=1):
        self.errors[cause] += count

    # pass 1
    def coreset(self, cell, bwp, k, cell_id):
        base = 0x20 + 6 * (3 * bwp + k)
        w = [self.word(cell, base + i) for i in range(6)]
        cs = Coreset()
        cs.words = w
        cs.bitmap = w[0] | (bits(w[1], 0, 13) << 32)
        cs.offset = bits(w[1], 16, 9)
        cs.dur = bits(w[1], 26, 2)
        cs.ilv = bits(w[1], 28, 1)
        cs.valid = bits(w[1], 31, 1)
        cs.bcode = bits(w[2], 0, 2)
        cs.rcode = bits(w[2], 2, 2)
        cs.shift = bits(w[2], 8, 9)
        cs.qcl_id = bits(w[2], 20, 3)
        cs.qcl_valid = bits(w[2], 23, 1)
        cs.dmrs_id = bits(w[3], 0, 16)
        cs.dmrs_valid = bits(w[3], 16, 1)
        groups = bin(cs.bitmap).count("1")
        cs.nce = groups * cs.dur
        nreg = 6 * cs.nce
        usable = cs.valid and groups > 0 and cs.dur != 0
        if usable:
            high = cs.bitmap.bit_length() - 1
            usable = cs.offset + 6 * high + 5 <= 274
        cs.bundles, cs.columns, cs.shift_mod = cs.nce, 0, 0
        if usable and cs.ilv:
            allowed = (1, 2) if cs.dur == 3 else (0, 2)
            if cs.bcode not in allowed or cs.rcode == 3:
                usable = False
            else:
                b, r = BUNDLE[cs.bcode], ROWS[cs.rcode]
                cs.bundles = nreg // b
                if cs.bundles % r:
                    usable = False
                else:
                    cs.columns = cs.bundles // r
                    cs.shift_mod = cs.shift % cs.bundles
        cs.usable = bool(usable)
        cs.nid = cs.dmrs_id if cs.dmrs_valid else cell_id
        return cs

    def coreset_words(self, cs):
        if not cs.usable:
            return [0, 0, 0, 0]
        w1 = cs.words[1] & 0x1DFF1FFF
        if cs.ilv:
            w2 = cs.shift_mod | (cs.bundles << 9) | (cs.columns << 18) | (cs.bcode << 27) | (cs.rcode << 29)
        else:
            w2 = (cs.bundles << 9) | (2 << 27)
        return [cs.words[0], w1, w2, cs.nid | (cs.nce << 16)]

    def load_cell(self, cell, frame, slot, bwp):
        p = CellPlan()
        p.cell, p.frame, p.slot, p.bwp = cell, frame, slot, bwp
        bwp_word = self.word(cell, bwp)
        p.valid = bool(bwp_word >> 31)
        p.mu = bwp_word & 7
        p.sets = []
        p.windows = []
        if not p.valid:
            return p
        cell_id = self.word(cell, 4) & 0x3FF
        sizes = [self.word(cell, 8 + s) for s in range(4)]
        p.size_a = [s & 0xFF for s in sizes]
        p.size_class = [(s >> 8) & 1 for s in sizes]
        p.size_rnti = [(s >> 16) & 0xFF for s in sizes]
        p.size_drop = all(p.size_a[s] != 0 and p.size_class[s] == 0 for s in range(4))
        if p.size_drop:
            self.err(E_SIZE_BUDGET)
        rntis = [self.word(cell, 0x10 + r) for r in range(16)]
        crnti = 0
        for r in rntis:
            if r >> 31 and bits(r, 16, 3) == 0:
                crnti = r & 0xFFFF
                break
        p.coresets = [self.coreset(cell, bwp, k, cell_id) for k in range(3)]
        # snapshot image
        snap = [0] * 64
        snap[0] = frame | (slot << 10) | (bwp << 17) | (p.mu << 19)
        snap[1] = crnti
        for s in range(4):
            snap[4 + s] = sizes[s] & 0xFFFFFF
        if p.size_drop:
            snap[7] = 0
        for k in range(3):
            snap[20 + 4 * k:24 + 4 * k] = self.coreset_words(p.coresets[k])
        for r in range(16):
            snap[32 + r] = rntis[r]
        # sets
        n_abs = frame * 10 * (1 << p.mu) + slot
        modulus = 10240 * (1 << p.mu)
        for n in range(10):
            base = 0x68 + 3 * (10 * bwp + n)
            w0, w1, w2 = (self.word(cell, base + i) for i in range(3))
            st = {
                "n": n, "period": bits(w0, 0, 12), "offset": bits(w0, 12, 12),
                "cs": bits(w0, 24, 2), "css": bits(w0, 28, 1), "enable": bits(w0, 31, 1),
                "duration": bits(w1, 0, 12), "symbols": bits(w1, 12, 14),
                "size_mask": bits(w1, 26, 4), "cand": [bits(w2, 4 * i, 4) for i in range(5)],
                "rnti": bits(w2, 20, 8), "occ": [],
            }
            snap[8 + n] = st["rnti"] | (st["css"] << 8)
            p.sets.append(st)
            if not st["enable"] or st["period"] == 0:
                continue
            if (n_abs - st["offset"]) % modulus % st["period"] >= st["duration"]:
                continue
            if st["cs"] == 3 or not p.coresets[st["cs"]].usable:
                self.err(E_CFG_GEOMETRY)
                continue
            d = p.coresets[st["cs"]].dur
            for sym in range(14):
                if st["symbols"] >> sym & 1:
                    if sym + d - 1 > 13:
                        self.err(E_CFG_GEOMETRY)
                    else:
                        st["occ"].append(sym)
        p.snap = snap
        return p

    def qcl(self, plans):
        for group in range(4):
            cells = [p for p in plans if self.regs.band_of(p.cell) == group and p.valid]
            record = {}
            for css in (1, 0):
                for p in cells:
                    for st in p.sets:
                        if st["css"] != css or not st["occ"]:
                            continue
                        cs = p.coresets[st["cs"]]
                        kept = []
                        for f in st["occ"]:
                            span = range(f, f + cs.dur)
                            if cs.qcl_valid and any(s in record and record[s] != cs.qcl_id for s in span):
                                continue
                            kept.append(f)
                            if cs.qcl_valid:
                                for s in span:
                                    record.setdefault(s, cs.qcl_id)
                        st["occ"] = kept

    def form_windows(self, p, accepted_free):
        if not p.valid:
            return
        covered = -1
        count = 0
        while True:
            firsts = [f for st in p.sets for f in st["occ"] if f > covered]
            if not firsts:
                break
            w = min(firsts)
            covered = w + 2
            last = -1
            for st in p.sets:
                if not st["occ"]:
                    continue
                d = p.coresets[st["cs"]].dur
                keep = []
                for f in st["occ"]:
                    if w <= f <= w + 2 and f + d - 1 > w + 2:
                        self.err(E_OCC_CROSSING)
                        continue
                    keep.append(f)
                    if w <= f <= w + 2:
                        last = max(last, f + d - 1)
                st["occ"] = keep
            if last < 0:
                continue
            usable = self.free[p.cell] & accepted_free[p.cell]
            if count == 4 or not usable:
                self.err(E_OCC_OVERFLOW)
                for st in p.sets:
                    st["occ"] = [f for f in st["occ"] if not w <= f <= w + 2]
                continue
            ctx = min(usable)
            self.free[p.cell].discard(ctx)
            count += 1
            snap = list(p.snap)
            snap[2] = w | (last << 4)
            p.windows.append((w, ctx))
            self.windows.append((p.cell, ctx, p.slot, w, last, snap))

    def free_now(self):
        return [set(f) for f in self.free]

    def pass1(self, request, accepted_free):
        """accepted_free: the free contexts of every cell when the request was taken."""
        plans = [self.load_cell(c, *request[c]) for c in sorted(request)]
        self.qcl(plans)
        for p in plans:
            self.form_windows(p, accepted_free)
            self.plans.setdefault(p.cell, []).append(p)

    # pass 2
    def hash_y(self, p, cs_index):
        w = self.word(p.cell, 0x20 + 6 * (3 * p.bwp + cs_index) + 4)
        a, y = w & 0xFFFF, w >> 16
        d = self.word(p.cell, 0x20 + 6 * (3 * p.bwp + cs_index) + 5) & 0x1FFFF
        if d == 0:
            return 0
        return pow(a, p.slot + 1, d) * y % d

    def limits(self, mu):
        r = self.regs
        m = min(mu, 3)
        total = sum(r.n_cells)
        m_lim, c_lim = r.m_max[m], r.c_max[m]
        if total > r.n_cap:
            m_lim = min(m_lim, r.n_cap * r.m_max[m] * r.n_cells[m] // total)
            c_lim = min(c_lim, r.n_cap * r.c_max[m] * r.n_cells[m] // total)
        return m_lim, c_lim

    def pass2(self, cell):
        p = self.plans[cell].pop(0)
        if not p.valid:
            return
        m_lim, c_lim = self.limits(p.mu)
        decodes = []           # dicts, in creation order
        keys = {}
        occupancy = {}
        count_m = count_c = 0
        ys = {}
        order = [st for st in p.sets if st["css"] and st["occ"]] + \
                [st for st in p.sets if not st["css"] and st["occ"]]
        dropped = None
        for index, st in enumerate(order):
            cs = p.coresets[st["cs"]]
            if st["css"]:
                y = 0
            else:
                if st["cs"] not in ys:
                    ys[st["cs"]] = self.hash_y(p, st["cs"])
                y = ys[st["cs"]]
            scr = int(not st["css"] and cs.dmrs_valid)
            saved = (count_m, count_c, len(decodes), [dict(d) for d in decodes],
                     {k: set(v) for k, v in occupancy.items()})
            overflow = False
            for f in st["occ"]:
                window = [w for w, ctx in p.windows if w <= f <= w + 2]
                for code in range(5):
                    al = 1 << code
                    m_count = st["cand"][code]
                    if m_count == 0 or al > cs.nce:
                        continue
                    for m in range(m_count):
                        cce = al * ((y + (m * cs.nce) // (al * m_count)) % (cs.nce // al))
                        for s in range(4):
                            if not st["size_mask"] >> s & 1:
                                continue
                            if p.size_a[s] == 0 or (s == 3 and p.size_drop):
                                continue
                            rnti = st["rnti"] & p.size_rnti[s]
                            if rnti == 0:
                                continue
                            k = max(p.size_a[s], 12) + 24
                            if k > 108 * al:
                                self.err(E_K_GT_E)
                                continue
                            key = (st["cs"], f, cce, code, k, scr)
                            if key in keys:
                                d = decodes[keys[key]]
                                d["rnti"] |= rnti
                                d["sets"] |= 1 << st["n"]
                                d["sizes"] |= 1 << s
                                continue
                            occ = occupancy.setdefault((window[0], st["cs"], f), set())
                            new_cces = [c for c in range(cce, cce + al) if c not in occ]
                            if count_m + 1 > m_lim or count_c + len(new_cces) > c_lim:
                                overflow = True
                                break
                            count_m += 1
                            count_c += len(new_cces)
                            occ.update(new_cces)
                            keys[key] = len(decodes)
                            decodes.append({
                                "cs": st["cs"], "first": f, "last": f + cs.dur - 1, "cce": cce,
                                "al": code, "k": k, "sizes": 1 << s, "scr": scr,
                                "cls": p.size_class[s], "rnti": rnti, "sets": 1 << st["n"],
                                "window": window[0],
                            })
                        if overflow:
                            break
                    if overflow:
                        break
                if overflow:
                    break
            if overflow:
                count_m, count_c, length, old, occupancy = saved
                decodes = old[:length]
                dropped = index
                break
        if dropped is not None:
            for st in order[dropped:]:
                if st["css"]:
                    self.err(E_CSS_OVER_LIMIT)
                if not (self.regs.primary >> cell & 1):
                    self.err(E_OVERBOOK_SCELL)
                elif not st["css"]:
                    self.err(E_OVERBOOK_PCELL)
        for w, ctx in p.windows:
            c_list = [descriptor(d) for d in decodes if d["window"] == w and d["cls"] == 0]
            s_list = [descriptor(d) for d in decodes if d["window"] == w and d["cls"] == 1]
            self.commits.append((cell, ctx, len(c_list), len(s_list), c_list, s_list))

    def release_all(self, cell):
        self.free[cell] = set(range(8))


def descriptor(d):
    return (d["cs"] | d["first"] << 2 | d["last"] << 6 | d["cce"] << 10 | d["al"] << 18 |
            d["k"] << 21 | d["sizes"] << 29 | d["scr"] << 33 | d["cls"] << 34 | d["rnti"] << 35 |
            d["sets"] << 43)


def run(cfg, regs, requests, burst, release):
    """requests: list of {cell: (frame, slot, bwp)}. Mirrors the planner's order:
    a queued request runs pass 1 unless one of its cells already holds the
    results of two requests. A cell joins the pass-2 queue when its pass 1
    ends, or, when its earlier results still wait, once their pass 2 ends.
    burst 0 sends a request once the previous one is done, 1 sends them all
    at once and 2 sends one as soon as the previous one has finished pass 1."""
    model = Planner(cfg, regs)

    def pass2(cell):
        start = len(model.commits)
        model.pass2(cell)
        if release:
            for c in model.commits[start:]:
                model.free[c[0]].add(c[1])

    if burst:
        queue = list(requests)
        accepted = [model.free_now() for _ in queue] if burst == 1 else [model.free_now()]
        pending = []
        waiting = set()
        parked = set()

        def next_pass2():
            cell = pending.pop(0)
            pass2(cell)
            if cell in parked:
                parked.remove(cell)
                pending.append(cell)
            else:
                waiting.remove(cell)

        while queue or pending:
            if queue and not set(queue[0]) & parked:
                req = queue.pop(0)
                model.pass1(req, accepted.pop(0))
                for cell in sorted(req):
                    if cell in waiting:
                        parked.add(cell)
                    else:
                        waiting.add(cell)
                        pending.append(cell)
                if burst == 2 and queue:
                    # The next request arrives a few cycles after this pass 1,
                    # once a waiting pass 2 has started, and before it commits.
                    accepted.append(model.free_now())
                    if pending:
                        next_pass2()
            else:
                next_pass2()
    else:
        for req in requests:
            model.pass1(req, model.free_now())
            for cell in sorted(req):
                pass2(cell)
    return model
