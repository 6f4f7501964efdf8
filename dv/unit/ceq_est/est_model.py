#!/usr/bin/env python3
"""Reference model of kpd_ceq_est and random token streams for its testbench.

The model follows the channel estimate of the kpd_ceq specification (LS
estimate, smoothing, interpolation and noise samples) one unit at a time. It
knows nothing of the RTL's queue or pipeline, so the expected output is the
token sequence and the noise event sequence, not their cycles.
"""

import argparse
import os
import random

ANTENNAS = 4
GROUPS = 3
RECIPROCAL = [0, 32768, 16384, 10923, 8192, 6554, 5461, 4681]
ANTENNA_COUNT = {0: 1, 1: 2, 2: 4, 3: 4}


def rnd(value, shift):
    """round(v / 2^k) of the specification, half up."""
    return value if shift == 0 else (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def s16(word):
    word &= 0xFFFF
    return word - 0x10000 if word & 0x8000 else word


def lane(data, index):
    word = (data >> (32 * index)) & 0xFFFFFFFF
    return s16(word), s16(word >> 16)


def pack(real, imag):
    return (real & 0xFFFF) | ((imag & 0xFFFF) << 16)


def ls_estimate(y_real, y_imag, b0, b1):
    s0, s1 = 1 - 2 * b0, 1 - 2 * b1
    v_real = s0 * y_real + s1 * y_imag
    v_imag = s0 * y_imag - s1 * y_real
    return sat(rnd(v_real, 1), 16), sat(rnd(v_imag, 1), 16)


def smooth(ls, width_code):
    """H(j) of one unit and one part, from its LS values."""
    half = width_code
    count = len(ls)
    result = []
    for j in range(count):
        window = [ls[i] for i in range(count) if abs(i - j) <= half]
        total = sum(window)
        result.append(sat(rnd(total * RECIPROCAL[len(window)], 15), 16))
    return result


def interpolate(h, j):
    last = len(h) - 1
    re0 = h[0] if j == 0 else rnd(h[j - 1] + 3 * h[j], 2)
    re2 = h[j] if j == last else rnd(3 * h[j] + h[j + 1], 2)
    re3 = h[j] if j == last else rnd(h[j] + h[j + 1], 1)
    return re0, re2, re3


def unit_outputs(tokens):
    """Channel, payload and noise of every group token of one unit."""
    antennas = ANTENNA_COUNT[tokens[0]["antennas"]]
    width = tokens[0]["width"]
    count = len(tokens)
    ls = [[(0, 0)] * count for _ in range(ANTENNAS)]
    for j, tok in enumerate(tokens):
        group = tok["group"]
        b0 = (tok["ref"] >> (2 * group)) & 1
        b1 = (tok["ref"] >> (2 * group + 1)) & 1
        for ant in range(antennas):
            ls[ant][j] = ls_estimate(*lane(tok["data"], 4 * ant + 1), b0, b1)
    h = [None] * ANTENNAS
    for ant in range(antennas):
        h[ant] = (smooth([v[0] for v in ls[ant]], width), smooth([v[1] for v in ls[ant]], width))
    for j, tok in enumerate(tokens):
        payload = 0
        channel = 0
        for ant in range(antennas):
            real = interpolate(h[ant][0], j)
            imag = interpolate(h[ant][1], j)
            for r, re in enumerate((0, 2, 3)):
                index = 3 * ant + r
                payload |= ((tok["data"] >> (32 * (4 * ant + re))) & 0xFFFFFFFF) << (32 * index)
                channel |= pack(real[r], imag[r]) << (32 * index)
        tok["payload"] = payload
        tok["channel"] = channel
        tok["noise"] = None
        if j > 0:
            total = 0
            for ant in range(antennas):
                d_real = ls[ant][j][0] - ls[ant][j - 1][0]
                d_imag = ls[ant][j][1] - ls[ant][j - 1][1]
                total += d_real * d_real + d_imag * d_imag
            tok["noise"] = (total, antennas)


def expected(tokens):
    """Run the model over a whole token stream."""
    unit = []
    for tok in tokens:
        if tok["marker"]:
            if unit:
                raise ValueError("marker inside a unit")
            tok["payload"] = tok["channel"] = 0
            tok["noise"] = None
            continue
        if tok["unit_start"] and unit:
            raise ValueError("unit starts before the previous one ended")
        unit.append(tok)
        if tok["unit_end"]:
            unit_outputs(unit)
            unit = []
    if unit:
        raise ValueError("stream ends inside a unit")


# stimulus

TOKEN_FIELDS = ("marker", "zero_valid", "cell", "slot", "symbol", "prb", "group", "run_start",
                "unit_start", "unit_end", "run_end", "adjacent", "tlast", "antennas", "width",
                "credit", "scale_mant", "scale_shift")
OUT_FIELDS = ("marker", "zero_valid", "cell", "slot", "symbol", "prb", "group", "run_start",
              "run_end", "adjacent", "tlast", "antennas", "credit", "scale_mant", "scale_shift")


def random_sample(rng, style, sign):
    if style == "small":
        return rng.randint(-64, 63)
    if style == "extreme":
        return rng.choice((-32768, -32767, -1, 0, 32767, rng.randint(-32768, 32767)))
    if style == "saturate":
        return sign
    return rng.randint(-32768, 32767)


def random_data(rng, style, ref, group):
    """Four REs for four antennas; in style saturate the DMRS RE pushes LS to a rail."""
    words = []
    rail = rng.choice((32767, -32767)) if style == "saturate" else 0
    b0 = (ref >> (2 * group)) & 1
    b1 = (ref >> (2 * group + 1)) & 1
    for ant in range(ANTENNAS):
        for re in range(4):
            if style == "saturate" and re == 1:
                real = (1 - 2 * b0) * rail
                imag = (1 - 2 * b1) * rail
            else:
                real = random_sample(rng, style, rail)
                imag = random_sample(rng, style, rail)
            words.append(pack(real, imag))
    data = 0
    for index, word in enumerate(words):
        data |= word << (32 * index)
    return data


def make_run(rng, profile, state):
    """Tokens of one run: units of adjacent PRBs, split by holes or bundle edges."""
    cell = rng.randint(0, 3)
    slot = rng.randint(0, 127)
    symbol = rng.randint(0, 13)
    antennas = rng.randint(0, 3)
    width = rng.randint(0, 3)
    prb = rng.randint(0, 40)
    style = rng.choice(profile["styles"])
    units = []
    for _ in range(rng.randint(1, profile["units"])):
        if rng.random() < profile["long"]:
            length = rng.randint(10, 45)
        else:
            length = rng.choice((1, 1, 2, 2, 3, 4, 5, 6, 7, 8))
        if prb + length > 275:
            break
        units.append(list(range(prb, prb + length)))
        prb += length + (0 if rng.random() < 0.4 else rng.randint(1, 5))
    if not units:
        units.append([min(prb, 274)])
    tlast = rng.random() < profile["tlast"]
    prbs = [p for u in units for p in u]
    tokens = []
    # Every token gets a scale of its own, so that a scale passed out of
    # order shows in the output.
    for u_index, unit in enumerate(units):
        for p_index, p in enumerate(unit):
            ref = rng.randint(0, 63)
            position = prbs.index(p)
            for group in range(GROUPS):
                first_of_run = u_index == 0 and p_index == 0 and group == 0
                last_of_unit = p_index == len(unit) - 1 and group == 2
                last_of_run = last_of_unit and u_index == len(units) - 1
                tokens.append({
                    "marker": 0, "zero_valid": 0, "cell": cell, "slot": slot,
                    "symbol": symbol, "prb": p, "group": group,
                    "run_start": int(first_of_run),
                    "unit_start": int(p_index == 0 and group == 0),
                    "unit_end": int(last_of_unit), "run_end": int(last_of_run),
                    "adjacent": int(group == 2 and position + 1 < len(prbs)
                                    and prbs[position + 1] == p + 1),
                    "tlast": int(last_of_run and tlast), "antennas": antennas,
                    "width": width, "credit": rng.randint(1, 2) if group else 1,
                    "scale_mant": rng.getrandbits(16), "scale_shift": rng.getrandbits(6),
                    "ref": ref, "data": random_data(rng, style, ref, group),
                    "gap": 0,
                })
            tokens[-3]["gap"] = gap_before(rng, profile)
    state["runs"] += 1
    return tokens


def gap_before(rng, profile):
    draw = rng.random()
    if draw < profile["idle"]:
        return rng.randint(1, 3)
    if draw < profile["idle"] + profile["pause"]:
        return rng.randint(4, 40)
    return 0


def make_marker(rng, profile):
    return {
        "marker": 1, "zero_valid": rng.randint(0, 1), "cell": rng.randint(0, 3),
        "slot": rng.randint(0, 127), "symbol": rng.randint(0, 13), "prb": rng.randint(0, 274),
        "group": 0, "run_start": rng.randint(0, 1), "unit_start": 0, "unit_end": 0,
        "run_end": rng.randint(0, 1), "adjacent": 0, "tlast": 1, "antennas": rng.randint(0, 3),
        "width": rng.randint(0, 3), "credit": 2, "scale_mant": rng.getrandbits(16),
        "scale_shift": rng.getrandbits(6), "ref": 0,
        "data": rng.getrandbits(512), "gap": gap_before(rng, profile),
    }


PROFILES = [
    {"name": "mixed", "runs": 60, "units": 6, "long": 0.15, "tlast": 0.5, "marker": 0.2,
     "idle": 0.2, "pause": 0.1, "styles": ("random", "random", "extreme", "small")},
    {"name": "back-to-back", "runs": 60, "units": 8, "long": 0.0, "tlast": 0.3, "marker": 0.3,
     "idle": 0.0, "pause": 0.0, "styles": ("random", "extreme")},
    {"name": "long units", "runs": 15, "units": 3, "long": 0.9, "tlast": 0.5, "marker": 0.1,
     "idle": 0.1, "pause": 0.05, "styles": ("random", "saturate", "small")},
    {"name": "gapped", "runs": 40, "units": 4, "long": 0.1, "tlast": 0.6, "marker": 0.4,
     "idle": 0.3, "pause": 0.4, "styles": ("random", "extreme", "saturate")},
    {"name": "saturate", "runs": 30, "units": 4, "long": 0.3, "tlast": 0.5, "marker": 0.2,
     "idle": 0.1, "pause": 0.1, "styles": ("saturate", "extreme")},
]


def make_stream(seed):
    rng = random.Random(seed)
    tokens = []
    state = {"runs": 0}
    for profile in PROFILES:
        for _ in range(profile["runs"]):
            tokens.extend(make_run(rng, profile, state))
            while rng.random() < profile["marker"]:
                tokens.append(make_marker(rng, profile))
    return tokens


def out_line(tok):
    fields = " ".join(f"{tok[name]:x}" for name in OUT_FIELDS)
    return f"{fields} {tok['payload']:096x} {tok['channel']:096x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for stim.txt and expected files")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    tokens = make_stream(args.seed)
    expected(tokens)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w", encoding="ascii") as stim:
        for tok in tokens:
            fields = " ".join(f"{tok[name]:x}" for name in TOKEN_FIELDS)
            stim.write(f"{tok['gap']:x} {fields} {tok['ref']:02x} {tok['data']:0128x}\n")
    with open(os.path.join(args.out, "expected_tokens.txt"), "w", encoding="ascii") as out:
        for tok in tokens:
            out.write(out_line(tok) + "\n")
    with open(os.path.join(args.out, "expected_noise.txt"), "w", encoding="ascii") as out:
        for tok in tokens:
            if tok["noise"] is not None:
                total, count = tok["noise"]
                out.write(f"S {tok['cell']:x} {count:x} {total:09x}\n")
            if tok["tlast"]:
                out.write(f"C {tok['cell']:x}\n")
    units = sum(tok["unit_end"] for tok in tokens)
    markers = sum(tok["marker"] for tok in tokens)
    print(f"seed {args.seed}: {len(tokens)} tokens, {units} units, {markers} markers")


if __name__ == "__main__":
    main()
