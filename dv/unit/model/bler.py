#!/usr/bin/env python3
"""BLER of the bit-true Fast-SSCL chain against floating-point CRC-aided list-8 SC decoders."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np
import py3gpp
from py3gpp import helper

import float_scl
import test_model as chain

# K, E and the Es/N0 grid in dB around each 1 % point
CONFIGS = {
    36: (216, [-4.5, -4.0, -3.75, -3.5, -3.25, -3.0]),
    76: (432, [-4.5, -4.25, -4.0, -3.75, -3.5, -3.25]),
    164: (864, [-4.0, -3.75, -3.5, -3.25, -3.0, -2.75]),
}
N_ID = 1  # PDCCH scrambling ID
REFERENCES = ("sionna", "float")
NAMES = {"sionna": "Sionna list-8", "float": "float list-8", "fsscl": "Fast-SSCL model", "scl": "plain SCL model"}

worker_model = None
worker_references = set()
worker_sionna = {}


def start_worker(cli, references):
    global worker_model, worker_references
    worker_model = chain.Model(cli)
    worker_references = set(references)
    if "sionna" in worker_references:
        import torch
        torch.set_num_threads(1)


def sionna_decoder(k):
    """One decoder a worker and K, because building the decoder's schedule takes a while."""
    if k not in worker_sionna:
        import sionna_reference
        worker_sionna[k] = sionna_reference.Reference(k, CONFIGS[k][0], float_rate_recover)
    return worker_sionna[k]


def encode(payload, rnti, k, e, scrambling):
    """Scrambled rate-matched bits of one DCI."""
    c = chain.attach_crc(payload, rnti)
    code_length = 1 << chain.code_log_length(k, e)
    if e >= code_length and code_length == 512:
        # py3gpp's encoder always builds N = 2^nmax without the rate-matching frozen set
        bits = py3gpp.nrRateMatchPolar(py3gpp.nrPolarEncode(c, e, nmax=9, iil=True), k, e)
    else:
        bits = chain.rate_match(chain.polar_encode(c, e), k, e)
    return c, (np.asarray(bits) + scrambling) % 2


def float_rate_recover(llrs, k):
    e = len(llrs)
    code_length = 1 << chain.code_log_length(k, e)
    y = np.zeros(code_length)
    if e >= code_length:
        for start in range(0, e, code_length):
            part = llrs[start:start + code_length]
            y[:len(part)] += part
    elif 16 * k <= 7 * e:
        y[code_length - e:] = llrs
    else:
        y[:e] = llrs
        y[e:] = 1e3
    out = np.zeros(code_length)
    out[[chain.subblock_index(n, code_length) for n in range(code_length)]] = y
    return out


def crc_passes(c, rnti):
    a = c[:-24]
    expected = chain.attach_crc(a, rnti)
    return np.array_equal(expected, c)


def reference_decode(llrs, k, rnti, frozen, information, deinterleave):
    """First CRC-passing path of the float list decoder, best metric first."""
    for _, u in float_scl.list_decode(float_rate_recover(llrs, k), frozen):
        c = np.empty(k, int)
        c[deinterleave] = u[information]
        if crc_passes(c, rnti):
            return c
    return None


def run_chunk(job):
    k, es_n0, seed, frames = job
    e = CONFIGS[k][0]
    rng = np.random.default_rng(seed)
    code_length = 1 << chain.code_log_length(k, e)
    information = chain.information_set(k, e, code_length)
    frozen = np.ones(code_length, int)
    frozen[information] = 0
    deinterleave = helper.polar_precode_interleave(k)
    n0 = 10 ** (-es_n0 / 10)
    a = k - 24
    errors = {name: 0 for name in list(worker_references) + ["fsscl", "scl"]}
    sent = []
    exact_llrs = []

    # one RNTI a chunk, because the scrambling sequence is slow to generate
    rnti = int(rng.integers(1, 0xFFF0))
    scrambling = py3gpp.nrPRBS((rnti << 16) + N_ID, e)
    for _ in range(frames):
        payload = rng.integers(0, 2, a)
        c, bits = encode(payload, rnti, k, e, scrambling)

        # QPSK, AWGN, exact demapping and descrambling
        symbols = ((1 - 2 * bits[0::2]) + 1j * (1 - 2 * bits[1::2])) / np.sqrt(2)
        noise = rng.normal(0, np.sqrt(n0 / 2), (2, len(symbols)))
        received = symbols + noise[0] + 1j * noise[1]
        soft = np.empty(e)
        soft[0::2] = received.real
        soft[1::2] = received.imag
        llrs = 2 * np.sqrt(2) * soft / n0 * (1 - 2 * scrambling)

        sent.append(c)
        exact_llrs.append(llrs)
        if "float" in worker_references:
            decided = reference_decode(llrs, k, rnti, frozen, information, deinterleave)
            errors["float"] += decided is None or not np.array_equal(decided, c)

        # the model's 6-bit LLRs: a noiseless symbol gives +-8 whatever the noise
        quantized = np.clip(np.round(8 * np.sqrt(2) * soft * (1 - 2 * scrambling)), -31, 31).astype(int)
        expected = "".join(str(b) for b in payload)
        for name, command in (("fsscl", "fdci"), ("scl", "dci")):
            answer = worker_model.ask(command + chain.dci_command(k, a, rnti, e, quantized)[3:])
            if answer[0] not in ("hit", "miss"):
                raise RuntimeError(f"unparsed model answer {' '.join(answer)[:60]}")
            errors[name] += not (answer[0] == "hit" and answer[3] == expected)

    if "sionna" in worker_references:
        for c, decided in zip(sent, sionna_decoder(k).decode(np.array(exact_llrs), rnti)):
            errors["sionna"] += decided is None or not np.array_equal(decided, c)
    return k, es_n0, frames, errors


def check_sionna(ks, rng):
    """Noiseless frames of the test chain decode exactly, a wrong RNTI fails the CRC, and Sionna's own
    downlink encoder gives the chain's frames less the DCI offset. Returns (passed, failed)."""
    import torch
    import sionna_reference
    from sionna.phy.fec.polar import Polar5GEncoder
    results = []
    for k in ks:
        e = CONFIGS[k][0]
        reference = sionna_reference.Reference(k, e, float_rate_recover)
        rnti = int(rng.integers(1, 0xFFF0))
        sent = [chain.attach_crc(rng.integers(0, 2, k - 24), rnti) for _ in range(8)]
        frames = [chain.rate_match(chain.polar_encode(c, e), k, e) for c in sent]
        llrs = 20.0 * (1 - 2 * np.array(frames))
        decoded = sum(d is not None and np.array_equal(d, c) for d, c in zip(reference.decode(llrs, rnti), sent))
        rejected = sum(d is None for d in reference.decode(llrs, rnti ^ 0x0100))
        results.append(decoded == len(sent) and rejected == len(sent))
        print(f"{'PASS' if results[-1] else 'FAIL'} sionna_noiseless_K{k}: {decoded} of {len(sent)} decoded, "
              f"{rejected} of {len(sent)} rejected under another RNTI")

        # Sionna's downlink encoder refuses E above 576
        if e > 576:
            print(f"  sionna_encoder_K{k} not run: Sionna's downlink encoder takes E up to 576")
            continue
        encoder = Polar5GEncoder(k - 24, e, channel_type="downlink", precision="double", device="cpu")
        offset = sionna_reference.dci_offset(k, e, rnti)[1]
        with torch.no_grad():
            theirs = encoder(torch.tensor(np.array([c[:k - 24] for c in sent]), dtype=torch.float64))
        same = sum(np.array_equal(row, frame ^ offset) for row, frame in zip(theirs.numpy().astype(int), frames))
        results.append(same == len(sent))
        print(f"{'PASS' if results[-1] else 'FAIL'} sionna_encoder_K{k}: {same} of {len(sent)} frames "
              "equal to the chain's less the DCI offset")
    return sum(results), len(results) - sum(results)


def crossing(points, target):
    """Es/N0 where the BLER falls through the target, interpolated in log BLER, or None."""
    for (x0, b0), (x1, b1) in zip(points, points[1:]):
        if b0 >= target > b1:
            if b1 == 0:
                return None
            y0, y1 = np.log10(b0), np.log10(b1)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cli")
    parser.add_argument("--frames", type=int, default=4000, help="frames per Es/N0 point")
    parser.add_argument("--k", type=int, nargs="*", default=sorted(CONFIGS))
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=float, default=0.25, help="largest allowed gap in dB")
    parser.add_argument("--target", type=float, default=0.01, help="BLER at which the curves are compared")
    parser.add_argument("--grid", type=float, nargs="*", help="Es/N0 points in dB instead of the built-in grid")
    parser.add_argument("--references", nargs="+", choices=REFERENCES, default=list(REFERENCES))
    args = parser.parse_args()
    if args.frames < 1:
        parser.error("--frames must be at least 1")
    grids = {k: args.grid if args.grid else CONFIGS[k][1] for k in args.k}
    references = [name for name in REFERENCES if name in args.references]

    if "sionna" in references:
        import sionna
        print(f"Reference: Sionna {sionna.__version__} PolarSCLDecoder, list 8, CRC24C, double precision, "
              "on the chain's frozen set, with the DCI CRC offset removed from the frame.")
    if "float" in references:
        print("Reference: floating-point CRC-aided list-8 SC decoder (float_scl.py), exact f and metric.")
    print("py3gpp's nrPolarDecode is a plain SC decoder that ignores the list size, so it cannot be the "
          "list-8 reference.")
    failed = 0
    passed = 0
    if "sionna" in references:
        passed, failed = check_sionna(args.k, np.random.default_rng([args.seed, 99]))
    jobs = []
    for k in args.k:
        for point, es_n0 in enumerate(grids[k]):
            for index, start in enumerate(range(0, args.frames, args.chunk)):
                seed = [args.seed, k, point, index]
                jobs.append((k, es_n0, seed, min(args.chunk, args.frames - start)))

    began = time.time()
    totals = {}
    curve_names = references + ["fsscl", "scl"]
    with multiprocessing.Pool(args.workers, initializer=start_worker, initargs=(args.cli, references)) as pool:
        for k, es_n0, frames, errors in pool.imap_unordered(run_chunk, jobs):
            entry = totals.setdefault((k, es_n0), dict.fromkeys(["frames"] + curve_names, 0))
            entry["frames"] += frames
            for name, count in errors.items():
                entry[name] += count

    for k in args.k:
        e = CONFIGS[k][0]
        print(f"K {k}, E {e}, N {1 << chain.code_log_length(k, e)} ({chain.mode(k, e)})")
        print("  Es/N0 dB   frames" + "".join(f"   {NAMES[name]:>15s}" for name in curve_names))
        curves = {name: [] for name in curve_names}
        for es_n0 in grids[k]:
            entry = totals[(k, es_n0)]
            row = f"  {es_n0:8.2f} {entry['frames']:8d}"
            for name in curves:
                bler = entry[name] / entry["frames"]
                curves[name].append((es_n0, bler))
                row += f"   {entry[name]:6d} {bler:8.4f}"
            print(row)
        points = {name: crossing(curve, args.target) for name, curve in curves.items()}
        for name, value in points.items():
            print(f"  BLER {args.target:g} point {NAMES[name]}: "
                  + ("not bracketed by the grid" if value is None else f"{value:.3f} dB"))
        for reference in references:
            name = f"bler_gap_K{k}_{reference}"
            if points[reference] is None or points["fsscl"] is None:
                failed += 1
                print(f"FAIL {name}: BLER {args.target:g} point not bracketed")
                continue
            gap = points["fsscl"] - points[reference]
            print(f"  gap Fast-SSCL model to {NAMES[reference]}: {gap:.3f} dB"
                  + (f", plain SCL model {points['scl'] - points[reference]:.3f} dB"
                     if points["scl"] is not None else ""))
            if gap <= args.limit:
                passed += 1
                print(f"PASS {name}")
            else:
                failed += 1
                print(f"FAIL {name}: gap {gap:.3f} dB over {args.limit} dB")
    print(f"run time {time.time() - began:.0f} s with {args.workers} workers")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    sys.exit(main())
