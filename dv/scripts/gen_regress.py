#!/usr/bin/env python3
"""Random legal top-level scenarios for the regression, one per seed, built into case files."""

import argparse
import copy
import json
import os
import sys

import numpy as np

import gen_case
from gen_case import AL_LIST, Cell, as_int, candidate_cce

PERIODS = [1, 1, 1, 2, 2, 4, 5, 8, 10, 16, 20, 40, 80, 160, 320, 640, 1280, 2560]
C_TYPES = [0, 1, 2, 3]
SPECIAL_TYPES = [3, 4, 5, 6, 7]


def chance(rng, p):
    return rng.random() < p


def pick(rng, items):
    return items[int(rng.integers(0, len(items)))]


def type_mask(rng, types):
    mask = 0
    while mask == 0:
        for t in types:
            if chance(rng, 0.5):
                mask |= 1 << t
    return mask


# ---------------------------------------------------------------------------
# Configuration


def random_coreset(rng, index):
    duration = int(rng.integers(1, 4))
    count = int(rng.integers(1, 46)) if chance(rng, 0.1) else int(rng.integers(1, 13))
    offset = int(rng.integers(0, 275 - 6 * count + 1))
    top = min(44, (269 - offset) // 6)
    groups = sorted(int(g) for g in rng.choice(top + 1, min(count, top + 1), replace=False))
    bitmap = sum(1 << g for g in groups)
    spec = {"index": index, "bitmap": bitmap, "offset": offset, "duration": duration,
            "seed": int(rng.integers(1, 65536))}
    n_reg = 6 * len(groups) * duration
    if chance(rng, 0.5):
        bundles = (3, 6) if duration == 3 else (2, 6)
        options = [(b, r) for b in bundles for r in (2, 3, 6) if n_reg % (b * r) == 0]
        if options:
            bundle, rows = pick(rng, options)
            spec.update({"interleaved": True, "bundle": bundle, "ilv_size": rows,
                         "shift": int(rng.integers(0, 275))})
    if chance(rng, 0.5):
        spec["qcl"] = int(rng.integers(0, 3))
    if chance(rng, 0.4):
        spec["dmrs_id"] = int(rng.integers(0, 65536))
    if chance(rng, 0.2):
        spec["hash_d"] = int(rng.integers(1, 1 << 17))
        spec["hash_a"] = int(rng.integers(0, 1 << 16))
    if chance(rng, 0.03):
        spec["valid"] = False
    return spec


def random_set(rng, index, coresets, size_count, sizes):
    period = pick(rng, PERIODS)
    local = pick(rng, sorted(k % 3 for k in coresets))
    if chance(rng, 0.03):
        local = int(rng.integers(0, 4))
    css = chance(rng, 0.35)
    duration = int(rng.integers(1, period + 1)) if chance(rng, 0.5) else period
    count = int(rng.integers(1, 4))
    symbols = sorted(int(s) for s in rng.choice(14, count, replace=False))
    if chance(rng, 0.5):
        symbols = [s for s in symbols if s <= 11] or [0]
    candidates = [0] * 5
    for level in range(5):
        if chance(rng, 0.5):
            candidates[level] = int(rng.integers(1, 9)) if chance(rng, 0.15) else int(rng.integers(1, 3))
    if sum(candidates) == 0:
        candidates[int(rng.integers(0, 5))] = 1
    size_mask = 0
    while size_mask == 0:
        for z in range(size_count):
            wanted = sizes[z]["class"] == 1 if css else sizes[z]["class"] == 0
            if chance(rng, 0.6 if wanted else 0.2):
                size_mask |= 1 << z
    return {"index": index, "period": period, "offset": int(rng.integers(0, period)), "duration": duration,
            "coreset": local, "css": css, "symbols": symbols, "size_mask": size_mask, "candidates": candidates,
            "rnti_mask": type_mask(rng, SPECIAL_TYPES + [0] if css else C_TYPES)}


def random_sizes(rng):
    count = int(rng.integers(1, 5))
    keys = set()
    sizes = []
    while len(sizes) < count:
        a = int(rng.integers(1, 141))
        if max(a, 12) in keys:
            continue
        keys.add(max(a, 12))
        sizes.append(a)
    special = [False] * count
    if count < 4 or chance(rng, 0.8):
        special[int(rng.integers(0, count))] = True
    result = []
    for a, cls in zip(sizes, special):
        mask = type_mask(rng, SPECIAL_TYPES if cls else C_TYPES)
        result.append({"a": a, "class": int(cls), "rnti_mask": mask})
    return result


def random_rntis(rng):
    kinds = [0] + [t for t in range(8) if chance(rng, 0.6)] + [int(rng.integers(0, 8)) for _ in range(2)]
    values = set()
    rntis = []
    for kind in kinds[:16]:
        value = int(rng.integers(1, 0xFFFF))
        while value in values:
            value = int(rng.integers(1, 0xFFFF))
        values.add(value)
        rntis.append({"value": value, "type": kind, "valid": len(rntis) == 0 or not chance(rng, 0.1)})
    return rntis


def random_bwp_tables(rng, bwp, spec):
    """CORESETs and sets of one BWP added to a cell spec."""
    coresets = [random_coreset(rng, 3 * bwp + k) for k in range(int(rng.integers(1, 4)))]
    count = int(rng.integers(1, 11)) if chance(rng, 0.25) else int(rng.integers(1, 5))
    sets = [random_set(rng, 10 * bwp + n, [c["index"] for c in coresets], len(spec["sizes"]), spec["sizes"])
            for n in range(count)]
    spec["coresets"] = [c for c in spec["coresets"] if c["index"] // 3 != bwp] + coresets
    spec["sets"] = [s for s in spec["sets"] if s["index"] // 10 != bwp] + sets


def random_cell(rng, cell, primary, band):
    spec = {"cell": cell, "cell_id": int(rng.integers(0, 1008)), "primary": primary, "band": band,
            "bwps": [], "sizes": random_sizes(rng), "rntis": random_rntis(rng), "coresets": [], "sets": []}
    for bwp in sorted(int(b) for b in rng.choice(4, int(rng.integers(1, 3)), replace=False)):
        spec["bwps"].append({"bwp": bwp, "mu": int(rng.integers(0, 4))})
        random_bwp_tables(rng, bwp, spec)
    return spec


def random_registers(rng):
    registers = {}
    if chance(rng, 0.3):
        registers["m_max"] = [int(rng.integers(8, 64)) for _ in range(4)]
    if chance(rng, 0.3):
        registers["c_max"] = [int(rng.integers(16, 256)) for _ in range(4)]
    if chance(rng, 0.3):
        registers["n_cap"] = int(rng.integers(1, 9))
        registers["n_cells"] = [int(rng.integers(0, 4)) for _ in range(4)]
    return registers


# ---------------------------------------------------------------------------
# Plan of one request, written from the specification to predict which decodes exist


M_MAX_RESET = [44, 36, 22, 20]
C_MAX_RESET = [56, 56, 48, 32]


def limit(per_mu, registers, mu):
    cap = as_int(registers.get("n_cap", 4))
    cells = registers.get("n_cells", [0, 0, 0, 0])
    total = sum(cells)
    if total <= cap:
        return per_mu
    return min(per_mu, cap * per_mu * cells[mu] // total)


class CellPlan:
    def __init__(self, cell, frame, slot, bwp):
        self.cell = cell
        self.frame = frame
        self.slot = slot
        self.bwp = bwp
        self.active = bwp in cell.bwps
        self.mu = cell.bwps.get(bwp, 0)
        self.sizes = [(a, cls, mask) for a, cls, mask in cell.sizes] + [(0, 0, 0)] * (4 - len(cell.sizes))
        if all(a != 0 and cls == 0 for a, cls, _ in self.sizes):
            self.sizes[3] = (0, 0, 0)
        self.coresets = {}
        for k in range(3):
            coreset = cell.coresets.get(3 * bwp + k)
            if coreset is not None and coreset.usable():
                self.coresets[k] = coreset
        self.sets = []  # priority order: (local index, set)
        self.occasions = []  # [local set, first, last, kept]
        self.decodes = {}  # key -> list of (local set, type mask) in priority order
        self.kept_sets = set()
        if not self.active:
            return
        n_abs = frame * (10 << self.mu) + slot
        wrap = 10240 << self.mu
        monitored = []
        for local in range(10):
            search_set = cell.sets.get(10 * bwp + local)
            if search_set is None or not search_set.enable or search_set.period == 0:
                continue
            if ((n_abs - search_set.offset) % wrap) % search_set.period >= search_set.duration:
                continue
            if search_set.coreset not in self.coresets:
                continue
            monitored.append((local, search_set))
        self.sets = [x for x in monitored if x[1].css] + [x for x in monitored if not x[1].css]
        for local, search_set in self.sets:
            duration = self.coresets[search_set.coreset].duration
            for first in sorted(search_set.symbols):
                if first + duration - 1 <= 13:
                    self.occasions.append([local, first, first + duration - 1, True, -1])

    def set_of(self, local):
        return dict(self.sets)[local]

    def windows(self):
        covered = -1
        count = 0
        while True:
            starts = [o[1] for o in self.occasions if o[3] and o[4] < 0 and o[1] > covered]
            if not starts:
                break
            start = min(starts)
            end = start + 2
            covered = end
            window = count
            count += 1
            for occasion in self.occasions:
                if not occasion[3] or occasion[1] < start or occasion[1] > end:
                    continue
                if occasion[2] > end:
                    occasion[3] = False
                    continue
                occasion[4] = window
            if window >= 4:
                for occasion in self.occasions:
                    if occasion[4] == window:
                        occasion[3] = False

    def map(self, registers):
        mu = min(self.mu, 3)
        m_limit = limit(registers.get("m_max", M_MAX_RESET)[mu], registers, mu)
        c_limit = limit(registers.get("c_max", C_MAX_RESET)[mu], registers, mu)
        decodes = {}
        occupancy = {}
        dropping = False
        for local, search_set in self.sets:
            occasions = [o for o in self.occasions if o[0] == local and o[3]]
            if not occasions:
                continue
            if dropping:
                continue
            trial = copy.deepcopy(decodes)
            trial_occupancy = copy.deepcopy(occupancy)
            coreset = self.coresets[search_set.coreset]
            scrambled = not search_set.css and coreset.dmrs_id is not None
            over = False
            for occasion in occasions:
                for al, count in enumerate(search_set.candidates):
                    level = AL_LIST[al]
                    if over or count == 0 or level > coreset.n_cce:
                        continue
                    for m in range(count):
                        cce = candidate_cce(coreset, search_set, level, m, self.slot)
                        for z in range(4):
                            a, cls, mask = self.sizes[z]
                            types = search_set.rnti_mask & mask
                            if over or not (search_set.size_mask >> z) & 1 or a == 0 or types == 0:
                                continue
                            k = max(a, 12) + 24
                            if k > 108 * level:
                                continue
                            key = (search_set.coreset, occasion[1], cce, al, k, scrambled)
                            if key in trial:
                                trial[key].append((local, types, z))
                                continue
                            trial[key] = [(local, types, z)]
                            used = trial_occupancy.setdefault((occasion[4], search_set.coreset, occasion[1]), set())
                            used.update(range(cce, cce + level))
                            cces = sum(len(x) for x in trial_occupancy.values())
                            if len(trial) > m_limit or cces > c_limit:
                                over = True
            if over:
                dropping = True
                continue
            decodes, occupancy = trial, trial_occupancy
            self.kept_sets.add(local)
        self.decodes = decodes

    def report_set(self, key, kind, size_index):
        """Local set the result names, or None when no kept decode finds the DCI."""
        entries = self.decodes.get(key)
        if not entries:
            return None
        if not any((types >> kind) & 1 for _, types, _ in entries):
            return None
        if not any(z == size_index and (self.sizes[z][2] >> kind) & 1 for _, _, z in entries):
            return None
        for local, _ in self.sets:
            if any(entry[0] == local for entry in entries) and (self.set_of(local).rnti_mask >> kind) & 1:
                return local
        return None


def plan_request(plans, bands, registers):
    """QCL-TypeD rule per band group, then windows and candidates per cell."""
    for group in sorted(set(bands[c] for c in plans)):
        cells = [c for c in sorted(plans) if bands[c] == group and plans[c].active]
        marks = [None] * 14
        for css_pass in (True, False):
            for c in cells:
                plan = plans[c]
                for occasion in plan.occasions:
                    search_set = plan.set_of(occasion[0])
                    if search_set.css != css_pass:
                        continue
                    qcl = plan.coresets[search_set.coreset].qcl
                    if qcl is None:
                        continue
                    symbols = range(occasion[1], occasion[2] + 1)
                    if any(marks[s] is not None and marks[s] != as_int(qcl) for s in symbols):
                        occasion[3] = False
                        continue
                    for s in symbols:
                        if marks[s] is None:
                            marks[s] = as_int(qcl)
    for c in plans:
        if plans[c].active:
            plans[c].windows()
            plans[c].map(registers)


# ---------------------------------------------------------------------------
# Scenario


def choose_dcis(rng, plan, cell_spec, taken):
    """DCIs on random candidates of the monitored sets, each with the truth the plan predicts."""
    cell = plan.cell
    dcis = []
    valid = [(r["value"], r["type"]) for r in cell_spec["rntis"] if r["valid"]]
    others = [r["value"] for r in cell_spec["rntis"] if not r["valid"]]
    positions = set()
    for _ in range(int(rng.integers(1, 7))):
        occasions = [o for o in plan.occasions]
        if not occasions:
            break
        occasion = pick(rng, occasions)
        local = occasion[0]
        search_set = plan.set_of(local)
        coreset = plan.coresets[search_set.coreset]
        choices = []
        for al, count in enumerate(search_set.candidates):
            for z in range(4):
                a, cls, mask = plan.sizes[z]
                level = AL_LIST[al]
                held = any((search_set.rnti_mask & mask) >> kind & 1 for _, kind in valid)
                if count and level <= coreset.n_cce and (search_set.size_mask >> z) & 1 and a \
                        and max(a, 12) + 24 <= 108 * level and (held or chance(rng, 0.1)):
                    choices.append((al, z))
        if not choices:
            continue
        al, z = pick(rng, choices)
        level = AL_LIST[al]
        m = int(rng.integers(0, search_set.candidates[al]))
        cce = candidate_cce(coreset, search_set, level, m, plan.slot)
        regs = set((occasion[1] + s, prb) for j in range(cce, cce + level) for s, prb in coreset.cce_regs(j))
        overlap = bool(regs & taken)
        if overlap and not chance(rng, 0.3):
            continue
        # the truth check pairs results and DCIs by position, so one DCI a position
        if (occasion[1], al, cce) in positions:
            continue
        positions.add((occasion[1], al, cce))
        types = search_set.rnti_mask & plan.sizes[z][2]
        matching = [(value, kind) for value, kind in valid if (types >> kind) & 1]
        dci = {"cell": cell.cell, "set": local, "al": level, "cce": cce, "symbol": occasion[1], "size": z,
               "payload": "random"}
        if overlap:
            dci["overlap"] = True
        if chance(rng, 0.1) or not matching:
            # addressed to an RNTI the cell does not hold, or holds as invalid
            value = pick(rng, others) if others and chance(rng, 0.5) else int(rng.integers(1, 0xFFFF))
            if any(value == v for v, _ in valid):
                continue
            dci.update({"rnti": value, "truth": "none"})
        else:
            value, kind = pick(rng, matching)
            dci["rnti"] = value
            scrambled = not search_set.css and coreset.dmrs_id is not None
            key = (search_set.coreset, occasion[1], cce, al, max(plan.sizes[z][0], 12) + 24, scrambled)
            report = plan.report_set(key, kind, z) if occasion[3] else None
            if report is None:
                dci["truth"] = "optional"
            else:
                dci["report_set"] = report
        if chance(rng, 0.4):
            dci["snr_db"] = round(float(rng.uniform(-4.0, 6.0)), 2)
        taken |= regs
        dcis.append(dci)
    return dcis


def random_scenario(seed):
    rng = np.random.default_rng(seed)
    name = f"regress_{seed}"
    cell_count = int(rng.integers(1, 5))
    indices = sorted(int(c) for c in rng.choice(4, cell_count, replace=False))
    primary = pick(rng, indices) if chance(rng, 0.8) else None
    bands = {c: int(rng.integers(0, 2)) if chance(rng, 0.7) else int(rng.integers(0, 4)) for c in indices}
    cells = [random_cell(rng, c, c == primary, bands[c]) for c in indices]
    registers = random_registers(rng)
    harness = {"llr_gap": round(float(rng.choice([0.0, 0.05, 0.2, 0.5])), 2),
               "dci_stall": round(float(rng.choice([0.0, 0.1, 0.3, 0.6])), 2),
               "ready_low_work": 1}
    scenario = {"name": name, "generated": f"by dv/scripts/gen_regress.py from seed {seed}", "seed": seed,
                "cells": cells, "registers": registers, "harness": harness,
                "slots": []}

    initial = copy.deepcopy(cells)
    current = {c["cell"]: copy.deepcopy(c) for c in cells}
    clock = {c: [int(rng.integers(0, 1024)), -1] for c in indices}
    undrained = False
    for index in range(int(rng.integers(2, 5))):
        slot_spec = {"interleave_cells": chance(rng, 0.6), "random_split": chance(rng, 0.7),
                     "shuffle_regs": chance(rng, 0.3), "allow_drops": True,
                     "tick_gap": int(rng.choice([0, 20, 200, 600])), "llr_scale": int(rng.integers(4, 21))}
        before = []
        after = []

        # configuration change and BWP switch, possibly while the last slot still decodes
        if index > 0 and chance(rng, 0.6 if undrained else 0.25):
            spec = current[pick(rng, indices)]
            bwp = int(rng.integers(0, 4))
            spec["bwps"] = [b for b in spec["bwps"] if b["bwp"] != bwp] + [{"bwp": bwp, "mu": int(rng.integers(0, 4))}]
            random_bwp_tables(rng, bwp, spec)
            if chance(rng, 0.5):
                spec["rntis"] = random_rntis(rng)
            before.append({"kind": "config", "cells": [copy.deepcopy(spec)]})

        ticked = sorted(int(c) for c in rng.choice(indices, int(rng.integers(1, len(indices) + 1)), replace=False))
        ticks = []
        for c in ticked:
            spec = current[c]
            bwp = pick(rng, [b["bwp"] for b in spec["bwps"]])
            mu = [b["mu"] for b in spec["bwps"] if b["bwp"] == bwp][0]
            frame, previous = clock[c]
            slot = int(rng.integers(0, 10 << mu))
            if slot == previous:
                slot = (slot + 1) % (10 << mu)
            if chance(rng, 0.3):
                frame = (frame + 1) % 1024
            clock[c] = [frame, slot]
            ticks.append({"cell": c, "frame": frame, "slot": slot, "bwp": bwp})
        slot_spec["ticks"] = ticks
        skew = {}
        if len(ticked) > 1 and chance(rng, 0.3):
            skew = {str(c): int(rng.choice([0, 0, 3, 17, 60])) for c in ticked}
            slot_spec["tick_skew"] = skew

        # plan as the design should, request by request
        parsed = {c: Cell(current[c]) for c in ticked}
        plans = {}
        for delay in sorted(set(int(skew.get(str(c), 0)) for c in ticked)):
            group = {t["cell"]: CellPlan(parsed[t["cell"]], t["frame"], t["slot"], t["bwp"])
                     for t in ticks if int(skew.get(str(t["cell"]), 0)) == delay}
            plan_request(group, {c: current[c]["band"] for c in group}, registers)
            plans.update(group)

        dcis = []
        for c in ticked:
            dcis.extend(choose_dcis(rng, plans[c], current[c], set()))
        slot_spec["dcis"] = dcis

        # result port held for a while
        if chance(rng, 0.15):
            before.append({"kind": "dci_hold", "beats": int(rng.integers(0, 6))})
            after.append({"kind": "gap", "cycles": int(rng.integers(200, 2000))})
            after.append({"kind": "dci_release"})

        if chance(rng, 0.2):
            slot_spec["symbol_gaps"] = {str(int(rng.integers(0, 14))): int(rng.integers(10, 400))}
        if chance(rng, 0.2):
            slot_spec["symbol_pauses"] = {str(int(rng.integers(0, 14))): int(rng.integers(10, 400))}

        # a reset at a random point, with an APB access in its first cycle
        reset = None
        if chance(rng, 0.2):
            reset = "rst" if chance(rng, 0.4) else "dp_reset"
            slot_spec["interrupted"] = True
            slot_spec["async_beats"] = chance(rng, 0.6)
            # the last slot may still decode, so the reset can cut its DCIs short too
            if undrained:
                scenario["slots"][-1]["interrupted"] = True
            after.append({"kind": "gap", "cycles": int(rng.integers(1, 4000))})
            after.append({"kind": reset, "cycles": int(rng.integers(2, 12)), "check": True})
            if reset == "dp_reset":
                after.append({"kind": "read", "addr": "0x0000", "data": "0x4B504443"})

        drained = True
        if reset is None and not undrained and chance(rng, 0.3):
            drained = False
            slot_spec["drain"] = False
            after.append({"kind": "gap", "cycles": int(rng.integers(0, 3000))})
        if drained:
            # A cell that plans no window holds up no drain, so we wait out the plan
            # target before reading its pass-1 causes.
            after.append({"kind": "gap", "cycles": 4000})
            after.append({"kind": "plan_errors", "read": reset is None})
        undrained = not drained
        if reset == "rst":
            current = {c["cell"]: copy.deepcopy(c) for c in initial}
        slot_spec["before"] = before
        slot_spec["after"] = after
        scenario["slots"].append(slot_spec)

    # the last slot drains, so every result is checked
    final = scenario["slots"][-1]
    if final.get("drain", 1) is False:
        del final["drain"]
        final["after"] += [{"kind": "gap", "cycles": 4000}, {"kind": "plan_errors"}]
    return scenario


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("seeds", nargs="+", type=int)
    parser.add_argument("-o", "--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    status = 0
    for seed in args.seeds:
        scenario = random_scenario(seed)
        path = os.path.join(args.out, scenario["name"] + ".json")
        with open(path, "w") as handle:
            json.dump(scenario, handle, indent=1)
        try:
            lines, checks, _ = gen_case.build_case(scenario)
        except gen_case.ScenarioError as error:
            print(f"FAIL gen regress_{seed}: {error}")
            status = 1
            continue
        bad = [text for text, ok in checks if not ok]
        if bad:
            print(f"FAIL gen regress_{seed}: self-decode failed for " + "; ".join(bad))
            status = 1
            continue
        with open(os.path.join(args.out, scenario["name"] + ".case"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
