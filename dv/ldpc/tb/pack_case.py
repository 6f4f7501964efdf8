#!/usr/bin/env python3
"""Pack a kpd_ldpc case (.stim and .exp) into the record file that tb_ldpc_top reads."""

import argparse
import sys

JOB_DESC0 = 0x020
JOB_PUSH = 0x040
SETTINGS = ("seed", "rd_lat_min", "rd_lat_max", "wr_lat_min", "wr_lat_max", "ar_ready_pct",
            "aw_ready_pct", "w_ready_pct", "tb_ready_pct", "sts_ready_pct", "llr_valid_pct",
            "watchdog")

# operation codes and flags of the packed file
APB_ACCESS, APB_WAITSTS, APB_RESET, APB_END = 0, 2, 3, 4
LLR_BEAT, LLR_WAITSTS, LLR_END, LLR_RESET = 0, 1, 2, 3
FLAG_CHECK_DATA, FLAG_ERROR, FLAG_READ = 1, 2, 4

TB_BEAT_BYTES = 16
WORD_BYTES = 32
STATUS_DECODED = 1 << 15


class CaseError(Exception):
    pass


def records(path):
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.split("#", 1)[0].split()
            if line:
                yield number, line


def hex_value(text, digits=None, what="value"):
    if digits is not None and len(text) != digits:
        raise CaseError("%s %s is not %d hex digits" % (what, text, digits))
    try:
        return int(text, 16)
    except ValueError:
        raise CaseError("%s %s is not hex" % (what, text))


def dec_value(text, what="value"):
    try:
        return int(text, 10)
    except ValueError:
        raise CaseError("%s %s is not decimal" % (what, text))


def pack_stim(path, out):
    apb = []
    llr = []
    resets = 0
    ended = False
    for number, words in records(path):
        try:
            if ended:
                raise CaseError("record after end")
            kind = words[0]
            if kind == "set":
                if len(words) != 3 or words[1] not in SETTINGS:
                    raise CaseError("unknown setting")
                out.append("S %s %d" % (words[1], dec_value(words[2])))
            elif kind == "mem":
                if len(words) != 3:
                    raise CaseError("mem takes an address and a word")
                addr = hex_value(words[1], what="address")
                if addr % WORD_BYTES:
                    raise CaseError("memory address %x not a multiple of 32" % addr)
                out.append("M %x %064x" % (addr // WORD_BYTES, hex_value(words[2], 64, "word")))
            elif kind in ("rderr", "wrerr"):
                if len(words) != 2:
                    raise CaseError("%s takes one address" % kind)
                out.append("E %d %x" % (kind == "wrerr", hex_value(words[1], what="address")))
            elif kind == "apb":
                gap = dec_value(words[1], "gap")
                access = words[2]
                addr = hex_value(words[3], what="address")
                if access == "W" and len(words) == 5:
                    apb.append((APB_ACCESS, gap, addr, hex_value(words[4]), 0))
                elif access == "R" and len(words) == 5:
                    if words[4] == "x":
                        apb.append((APB_ACCESS, gap, addr, 0, FLAG_READ))
                    else:
                        apb.append((APB_ACCESS, gap, addr, hex_value(words[4]),
                                    FLAG_READ | FLAG_CHECK_DATA))
                elif access == "E" and len(words) == 4:
                    apb.append((APB_ACCESS, gap, addr, 0, FLAG_ERROR))
                else:
                    raise CaseError("apb record not understood")
            elif kind in ("push", "pushfull"):
                if len(words) != 11:
                    raise CaseError("%s takes a gap, a tag and eight words" % kind)
                gap = dec_value(words[1], "gap")
                tag = hex_value(words[2], what="tag")
                desc = [hex_value(w, what="descriptor word") for w in words[3:]]
                if desc[0] & 0xFF != tag:
                    raise CaseError("tag %x differs from JOB_DESC0 %08x" % (tag, desc[0]))
                for index, word in enumerate(desc):
                    apb.append((APB_ACCESS, gap if index == 0 else 0, JOB_DESC0 + 4 * index, word, 0))
                apb.append((APB_ACCESS, 0, JOB_PUSH, 1, FLAG_ERROR if kind == "pushfull" else 0))
            elif kind == "beat":
                if len(words) != 5 or words[3] not in ("0", "1"):
                    raise CaseError("beat takes a gap, a tag, last and data")
                llr.append("L %d %d %x %s %064x" % (LLR_BEAT, dec_value(words[1], "gap"),
                                                    hex_value(words[2], what="tag"), words[3],
                                                    hex_value(words[4], 64, "beat data")))
            elif kind == "waitsts":
                # waitsts [apb|llr] n: without a thread, both threads wait at this point
                if len(words) == 2:
                    count = dec_value(words[1], "count")
                    apb.append((APB_WAITSTS, count, 0, 0, 0))
                    llr.append("L %d %d 0 0 0" % (LLR_WAITSTS, count))
                elif len(words) == 3 and words[1] in ("apb", "llr"):
                    count = dec_value(words[2], "count")
                    if words[1] == "apb":
                        apb.append((APB_WAITSTS, count, 0, 0, 0))
                    else:
                        llr.append("L %d %d 0 0 0" % (LLR_WAITSTS, count))
                else:
                    raise CaseError("waitsts not understood")
            elif kind == "reset":
                if len(words) != 2:
                    raise CaseError("reset takes a gap")
                apb.append((APB_RESET, dec_value(words[1], "gap"), 0, 0, 0))
                llr.append("L %d 0 0 0 0" % LLR_RESET)
                resets += 1
            elif kind == "end":
                ended = True
            else:
                raise CaseError("unknown record %s" % kind)
        except (CaseError, IndexError) as exc:
            raise CaseError("%s line %d: %s" % (path, number, exc or "missing field"))
    if not ended:
        raise CaseError("%s has no end record" % path)
    apb.append((APB_END, 0, 0, 0, 0))
    llr.append("L %d 0 0 0 0" % LLR_END)
    out.extend("A %d %d %x %x %d" % record for record in apb)
    out.extend(llr)
    return resets


def tb_beats(tag, data):
    beats = []
    for start in range(0, len(data), TB_BEAT_BYTES):
        chunk = data[start:start + TB_BEAT_BYTES]
        keep = (1 << len(chunk)) - 1
        value = int.from_bytes(chunk, "little")
        last = int(start + TB_BEAT_BYTES >= len(data))
        beats.append("T %02x %d %04x %032x" % (tag, last, keep, value))
    return beats


def pack_exp(path, out):
    segments = [dict(tb=[], sts=[], rd=[], wr=[])]
    memw = []
    regs = []
    for number, words in records(path):
        try:
            kind = words[0]
            segment = segments[-1]
            if kind == "tb":
                if len(words) != 4:
                    raise CaseError("tb takes a tag, a length and bytes")
                nbytes = dec_value(words[2], "length")
                data = bytes.fromhex(words[3])
                if len(data) != nbytes or nbytes == 0:
                    raise CaseError("tb of %d bytes has %d" % (nbytes, len(data)))
                segment["tb"].append((hex_value(words[1], what="tag"), data))
            elif kind == "sts":
                if len(words) != 2:
                    raise CaseError("sts takes one beat")
                segment["sts"].append(hex_value(words[1], 16, "status"))
            elif kind in ("rd", "wr"):
                if len(words) != 4:
                    raise CaseError("%s takes a job, an address and a length" % kind)
                beats = dec_value(words[3], "beats")
                segment[kind].append((dec_value(words[1], "job"), hex_value(words[2], what="address"),
                                      beats))
            elif kind == "memw":
                if len(words) != 3:
                    raise CaseError("memw takes an address and a word")
                addr = hex_value(words[1], what="address")
                if addr % WORD_BYTES:
                    raise CaseError("memw address %x not a multiple of 32" % addr)
                memw.append("N %x %064x" % (addr // WORD_BYTES, hex_value(words[2], 64, "word")))
            elif kind == "reg":
                if len(words) != 3:
                    raise CaseError("reg takes an address and a value")
                regs.append("G %x %x" % (hex_value(words[1], what="address"), hex_value(words[2])))
            elif kind == "reset":
                segments.append(dict(tb=[], sts=[], rd=[], wr=[]))
            elif kind == "perf":
                pass
            else:
                raise CaseError("unknown record %s" % kind)
        except (CaseError, IndexError, ValueError) as exc:
            raise CaseError("%s line %d: %s" % (path, number, exc or "missing field"))

    for index, segment in enumerate(segments):
        if index:
            out.append("X")

        # Data beats of a decoded job come before its status.
        tbs = list(segment["tb"])
        beats_before = 0
        for value in segment["sts"]:
            if value & STATUS_DECODED:
                if not tbs:
                    raise CaseError("%s: decoded status %016x has no TB" % (path, value))
                tag, data = tbs.pop(0)
                if tag != value & 0xFF:
                    raise CaseError("%s: TB of tag %02x where the status has tag %02x"
                                    % (path, tag, value & 0xFF))
                beats_before += -(-len(data) // TB_BEAT_BYTES)
            out.append("Q %016x %d" % (value, beats_before))
        if tbs and index == len(segments) - 1:
            raise CaseError("%s: %d TBs have no decoded status" % (path, len(tbs)))
        for tag, data in segment["tb"]:
            out.extend(tb_beats(tag, data))

        # bursts in job order, each job's in issue order
        for kind, code in (("rd", "R"), ("wr", "W")):
            for job, addr, beats in sorted(segment[kind], key=lambda burst: burst[0]):
                out.append("%s %d %x %d" % (code, job, addr, beats))
    out.extend(memw)
    out.extend(regs)
    return len(segments) - 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stim")
    parser.add_argument("exp")
    parser.add_argument("out")
    args = parser.parse_args()
    out = []
    try:
        stim_resets = pack_stim(args.stim, out)
        exp_resets = pack_exp(args.exp, out)
        if stim_resets != exp_resets:
            raise CaseError("%d resets in the stimulus and %d in the expected outputs"
                            % (stim_resets, exp_resets))
    except (CaseError, OSError) as exc:
        print("pack_case: %s" % exc, file=sys.stderr)
        return 1
    with open(args.out, "w") as f:
        f.write("\n".join(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
