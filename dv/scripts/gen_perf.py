#!/usr/bin/env python3
"""Build a performance case: skewed slot ticks and LLR beats paced at the symbol rate."""

import argparse
import json
import os
import sys

import numpy as np

from gen_case import (ADDR_CELL_CFG, ADDR_COMMIT, ADDR_CTRL, ADDR_C_MAX, ADDR_IRQ_ENABLE, ADDR_M_MAX,
                      ADDR_N_CAP, ADDR_N_CELLS, ADDR_SHADOW, Cell, ScenarioError, as_int, make_beats, slot_grid)

ADDR_BUSY_CYCLES = 0x008C

# cycles that the harness spends on one line when nothing stalls
APB_CYCLES = 3
BEAT_CYCLES = 1
TICK_CYCLES = 1


def configure_lines(scenario, cells):
    lines = ["apb r 0000 4b504443", "apb r 0004 01000000"]
    registers = scenario.get("registers", {})
    for m, value in enumerate(registers.get("m_max", [])):
        lines.append(f"apb w {ADDR_M_MAX + 4 * m:04x} {as_int(value):08x}")
    for m, value in enumerate(registers.get("c_max", [])):
        lines.append(f"apb w {ADDR_C_MAX + 4 * m:04x} {as_int(value):08x}")
    if "n_cap" in registers:
        lines.append(f"apb w {ADDR_N_CAP:04x} {as_int(registers['n_cap']):08x}")
    for m, value in enumerate(registers.get("n_cells", [])):
        lines.append(f"apb w {ADDR_N_CELLS + 4 * m:04x} {as_int(value):08x}")
    lines.append(f"apb w {ADDR_IRQ_ENABLE:04x} {0x10FFF:08x}")
    commit = 0
    for c, cell in sorted(cells.items()):
        for w, value in enumerate(cell.words()):
            lines.append(f"apb w {ADDR_SHADOW + 4 * (256 * c + w):04x} {value:08x}")
        config = int(cell.enable) | (int(cell.primary) << 1) | (cell.band << 4)
        lines.append(f"apb w {ADDR_CELL_CFG + 4 * c:04x} {config:08x}")
        commit |= 1 << c
    lines.append(f"apb w {ADDR_COMMIT:04x} {commit:08x}")
    lines.append(f"apb w {ADDR_CTRL:04x} 00000001")
    return lines


def beat_symbol(line):
    return (int(line.split()[1], 16) >> 9) & 0xF


def slot_dcis(scenario, cell, index):
    """DCIs of one cell in slot number `index` of the run, taken in turn from the cell's list."""
    pattern = [d for d in scenario.get("dcis", []) if as_int(d.get("cell", 0)) == cell]
    per_slot = as_int(scenario.get("dcis_per_slot", 1))
    if not pattern:
        return []
    return [dict(pattern[(index * per_slot + j) % len(pattern)]) for j in range(per_slot)]


def build_perf_case(scenario, slot_count, name):
    seed = as_int(scenario.get("seed", 1))
    rng = np.random.default_rng(seed)
    cells = {}
    for spec in scenario["cells"]:
        cell = Cell(spec)
        cells[cell.cell] = cell
    timing = scenario.get("timing", {})
    slot_cycles = as_int(timing.get("slot_cycles", 56250))
    symbol_cycles = as_int(timing.get("symbol_cycles", 4018))
    latency = as_int(timing.get("symbol_latency", 1))
    offsets = [as_int(x) for x in timing.get("tick_offsets", [0, 0, 0, 0])]
    # symbols of a cell whose beats are offered from the tick on, not at the symbol's time
    from_tick = {as_int(c): set(as_int(s) for s in symbols) for c, symbols in timing.get("from_tick", {}).items()}
    start_frame = as_int(scenario.get("frame", 0))
    # a list gives each cell its own first slot and step, for cells of different mu that tick together
    start_slot = scenario.get("slot", 0)
    if not isinstance(start_slot, list):
        start_slot = [start_slot] * 4
    slot_step = scenario.get("slot_step", 1)
    if not isinstance(slot_step, list):
        slot_step = [slot_step] * 4
    commit_each_slot = bool(scenario.get("commit_each_slot", False))

    lines = [f"case {name}", f"seed {seed}"]
    for key, value in sorted(scenario.get("harness", {}).items()):
        lines.append(f"option {key} {value}")
    lines.append(f"option slots {slot_count}")
    lines += configure_lines(scenario, cells)
    lines.append(f"apb w {ADDR_BUSY_CYCLES:04x} 00000000")

    # Every line gets a start cycle relative to the first slot; ties keep APB, DCIs, ticks, then beats.
    timed = []
    checks = []
    for index in range(slot_count):
        slot_start = index * slot_cycles
        if commit_each_slot and index > 0:
            commit = sum(1 << c for c in cells)
            timed.append((slot_start - 400, 0, f"apb w {ADDR_COMMIT:04x} {commit:08x}"))
        for c, cell in sorted(cells.items()):
            # slot numbers follow the mu of the ticked BWP
            slots_per_frame = 10 << min(cell.bwps.get(0, 3), 3)
            absolute = start_frame * slots_per_frame + as_int(start_slot[c]) + index * as_int(slot_step[c])
            frame = (absolute // slots_per_frame) % 1024
            slot = absolute % slots_per_frame
            tick_time = slot_start + offsets[c]
            slot_spec = dict(scenario.get("slot_spec", {}))
            slot_spec["dcis"] = slot_dcis(scenario, c, index)
            grid, dcis = slot_grid(cell, 0, frame, slot, slot_spec, rng, checks)
            for line in dcis:
                timed.append((tick_time, 1, line))
            timed.append((tick_time, 2, ("tick", c, frame, slot)))
            beats = make_beats(c, slot, grid, slot_spec, rng)
            by_symbol = {}
            for line in beats:
                by_symbol.setdefault(beat_symbol(line), []).append(line)
            for symbol, symbol_beats in by_symbol.items():
                if symbol in from_tick.get(c, ()):
                    timed.extend((tick_time, 3, line) for line in symbol_beats)
                    continue
                first = tick_time + (symbol + latency) * symbol_cycles
                for j, line in enumerate(symbol_beats):
                    timed.append((first + (j * symbol_cycles) // len(symbol_beats), 3, line))
    bad = [label for label, ok in checks if not ok]
    if bad:
        raise ScenarioError("self-decode failed for " + "; ".join(bad))

    # ticks of one cycle share a line, so simultaneous ticks stay simultaneous
    timed.sort(key=lambda item: (item[0], item[1]))
    cursor = 0
    position = 0
    while position < len(timed):
        when, order, item = timed[position]
        if when > cursor:
            lines.append(f"gap {when - cursor}")
            cursor = when
        if order == 2:
            ticks = {}
            while position < len(timed) and timed[position][0] == when and timed[position][1] == 2:
                _, c, frame, slot = timed[position][2]
                ticks[c] = (frame, slot)
                position += 1
            mask = sum(1 << c for c in ticks)
            fields = " ".join(f"{c} {f} {s} 0" for c, (f, s) in sorted(ticks.items()))
            lines.append(f"tick {mask:x} {fields}")
            cursor += TICK_CYCLES
            continue
        lines.append(item)
        cursor += APB_CYCLES if order == 0 else BEAT_CYCLES if order == 3 else 0
        position += 1

    lines.append("drain 1")
    lines.append(f"apb r {ADDR_BUSY_CYCLES:04x} 00000000")
    lines.append("end")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario", nargs="+")
    parser.add_argument("-o", "--out", default=".")
    parser.add_argument("--slots", type=int, help="slot count instead of the scenario's own")
    parser.add_argument("--suffix", default="", help="appended to the case name")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    status = 0
    for path in args.scenario:
        with open(path) as handle:
            scenario = json.load(handle)
        name = scenario["name"] + args.suffix
        slots = args.slots if args.slots is not None else as_int(scenario.get("slots", 1))
        try:
            lines = build_perf_case(scenario, slots, name)
        except ScenarioError as error:
            print(f"FAIL gen {path}: {error}")
            status = 1
            continue
        with open(os.path.join(args.out, name + ".case"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
