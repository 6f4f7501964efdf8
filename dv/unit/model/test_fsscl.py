"""Checks of the model's Fast-SSCL decoder against the Python decoder of fsscl_reference."""

import numpy as np

import fsscl_reference
from fsscl_reference import Reference, node_list
import test_model as chain

# (E, K range) per code length, covering puncturing, shortening and repetition. E = 300 is no
# aggregation level, but it is the only way to reach a shortened N = 512 mask.
CASES = {
    128: [(108, 36, 47), (108, 48, 108)],
    256: [(216, 36, 94), (216, 95, 164)],
    512: [(432, 36, 164), (864, 36, 164), (1728, 36, 164), (300, 132, 164)],
}


def recover(model, k, llrs):
    answer = model.ask(f"recover {k} {len(llrs)} " + " ".join(str(int(v)) for v in llrs))
    return int(answer[1]), answer[2], [int(v) for v in answer[3:]]


def model_fsscl(model, code_length, k, frozen_text, llrs):
    answer = model.ask(f"fscl {code_length} {k} {frozen_text} " + " ".join(str(int(v)) for v in llrs))
    if answer[0] != "fscl" or len(answer) != 17:
        raise RuntimeError(f"unexpected fscl answer {' '.join(answer)[:60]}")
    return [(int(answer[1 + 2 * r]), answer[2 + 2 * r]) for r in range(8)]


def test_nodes(model, tally, rng):
    bad = []
    kinds = [0] * 5
    masks = []
    for code_length, cases in CASES.items():
        for e, k_low, k_high in cases:
            for _ in range(4):
                k = int(rng.integers(k_low, k_high + 1))
                masks.append(recover(model, k, np.zeros(e, int))[1])
    for size in (32, 128, 512):
        for density in (0.2, 0.5, 0.8):
            masks.append("".join("1" if rng.random() < density else "0" for _ in range(size)))

    for mask in masks:
        frozen = [int(c) for c in mask]
        answer = model.ask(f"nodes {mask}")
        got = [int(v) for v in answer[1:]]
        expected = [v for node in node_list(frozen) for v in node]
        covered = sum(got[2::3]) == len(frozen)
        if got != expected or not covered:
            bad.append(f"N {len(frozen)} {mask[:16]}..")
        for kind, _, _ in node_list(frozen):
            kinds[kind] += 1
    tally.report("fsscl_node_tree_vs_python", not bad, f"{len(bad)} of {len(masks)} differ, first {bad[:2]}")
    tally.report("fsscl_node_tree_has_every_kind", min(kinds) > 0,
                 f"node counts rate-0, rate-1, repetition, SPC, leaf {kinds}")


def noisy_frame(rng, k, e, style):
    """Rate-matched 6-bit LLRs of a random codeword."""
    bits = chain.rate_match(chain.polar_encode(rng.integers(0, 2, k), e), k, e)
    if style == "garbage":
        return rng.integers(-31, 32, e)
    amplitude = 8.0
    sigma = float(rng.uniform(5.0, 14.0))
    llrs = np.clip(np.round(amplitude * (1 - 2 * bits) + rng.normal(0, sigma, e)), -31, 31)
    if style == "ties":
        # four levels only, so metrics and magnitudes tie often
        llrs = 6 * np.clip(np.round(llrs / 6), -2, 2)
    return llrs.astype(int)


def saturating_llrs(rng, frozen):
    """Full-range LLRs that break every frozen node, to drive the metrics to 4095."""
    u = [int(b) for b in rng.integers(0, 2, len(frozen))]
    for kind, start, size in node_list(frozen):
        if kind == fsscl_reference.RATE0:
            u[start:start + size] = [0] * (size - 1) + [1]
    x = chain.transform(u)
    return [127 * (1 - 2 * bit) for bit in x]


def test_against_python(model, tally, rng, frames):
    seen_modes = set()
    for code_length, cases in CASES.items():
        reference = Reference()
        bad = []
        saturated = 0
        runs = 0
        for frame in range(frames):
            e, k_low, k_high = cases[frame % len(cases)]
            if frame % 16 == 3:
                # few information bits leave many frozen nodes to break
                e, k_low, k_high = cases[0]
                k_high = k_low + 10
            k = int(rng.integers(k_low, k_high + 1))
            style = ["noise", "noise", "ties", "garbage"][frame % 4]
            n, frozen_text, llrs = recover(model, k, noisy_frame(rng, k, e, style))
            if frame % 16 == 3:
                style = "saturating"
                llrs = saturating_llrs(rng, [int(c) for c in frozen_text])
            if n != code_length:
                bad.append(f"K {k} E {e} gave N {n}")
                continue
            seen_modes.add(chain.mode(k, e))
            got = model_fsscl(model, n, k, frozen_text, llrs)
            expected = reference.decode(llrs, [int(c) for c in frozen_text])
            runs += 1
            saturated += got[-1][0] == fsscl_reference.METRIC_MAX
            if got != expected or len(expected) != 8:
                bad.append(f"K {k} E {e} {style}")
        print(f"  fsscl N {code_length}: {runs} frames, {reference.boundary_ties} sorts with a tie at rank 8, "
              f"{reference.order_ties} nodes with tied split positions, {saturated} frames with a saturated "
              f"metric, nodes rate-0/rate-1/rep/SPC/leaf {reference.kinds}")
        tally.report(f"fsscl_vs_python_N{code_length}", not bad and runs == frames,
                     f"{len(bad)} of {frames} differ, first {bad[:2]}")
        tally.report(f"fsscl_ties_exercised_N{code_length}",
                     reference.boundary_ties > 0 and reference.order_ties > 0 and saturated > 0,
                     f"boundary ties {reference.boundary_ties}, order ties {reference.order_ties}, "
                     f"saturated {saturated}")
    tally.report("fsscl_vs_python_all_three_modes", seen_modes == {"repetition", "puncturing", "shortening"},
                 f"modes seen {sorted(seen_modes)}")


def test_random_masks(model, tally, rng):
    """Masks no rate matching gives, so information leaves and odd node mixes are decoded too."""
    reference = Reference()
    bad = []
    frames = 48
    for frame in range(frames):
        code_length = [32, 64, 128, 256][frame % 4]
        frozen = (rng.random(code_length) < rng.uniform(0.3, 0.8)).astype(int)
        frozen[0] = 1
        k = int(code_length - frozen.sum())
        llrs = np.clip(np.round(6 * rng.choice([-1, 1], code_length) + rng.normal(0, 8, code_length)), -127, 127)
        if frame % 3 == 0:
            llrs = 6 * np.clip(np.round(llrs / 6), -2, 2)
        frozen_text = "".join(str(b) for b in frozen)
        got = model_fsscl(model, code_length, k, frozen_text, llrs.astype(int))
        expected = reference.decode(llrs.astype(int), frozen)
        if got != expected:
            bad.append(f"N {code_length} K {k}")
    print(f"  fsscl random masks: {frames} frames, nodes rate-0/rate-1/rep/SPC/leaf {reference.kinds}")
    tally.report("fsscl_vs_python_random_masks", not bad and min(reference.kinds) > 0,
                 f"{len(bad)} of {frames} differ, first {bad[:2]}, nodes {reference.kinds}")


def test_noiseless(model, tally, rng):
    cases = [(5, 1), (12, 1), (23, 1), (24, 1), (40, 1), (70, 2), (71, 2), (140, 2), (140, 4), (36, 4),
             (12, 8), (76, 8), (140, 16), (39, 16)]
    bad = []
    for a, al in cases:
        k = max(a, 12) + 24
        e = 108 * al
        for _ in range(4):
            payload = rng.integers(0, 2, a)
            rnti = int(rng.integers(1, 0xFFF0))
            bits = chain.rate_match(chain.polar_encode(chain.attach_crc(payload, rnti), e), k, e)
            llrs = 20 * (1 - 2 * bits)
            fast = model.ask("f" + chain.dci_command(k, a, rnti, e, llrs))
            plain = model.ask(chain.dci_command(k, a, rnti, e, llrs))
            expected = "".join(str(b) for b in payload)
            if fast[0] != "hit" or fast[1] != "0" or fast[3] != expected or fast[:4] != plain[:4]:
                bad.append(f"A {a} AL {al}: fast {' '.join(fast[:2])}, plain {' '.join(plain[:2])}")
            if model.ask("f" + chain.dci_command(k, a, rnti ^ 0x0100, e, llrs))[0] != "miss":
                bad.append(f"A {a} AL {al}: wrong RNTI hit")
    tally.report("fsscl_noiseless_dci_like_scl", not bad, "; ".join(bad[:2]))


def run_all(model, tally, rng, frames):
    test_nodes(model, tally, rng)
    test_noiseless(model, tally, rng)
    test_against_python(model, tally, rng, frames)
    test_random_masks(model, tally, rng)
