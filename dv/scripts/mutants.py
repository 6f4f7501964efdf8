#!/usr/bin/env python3
"""Draws one-line RTL mutants into the mutant table and runs them on copies."""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNITS = ["cfg", "plan", "llrbuf", "sched", "gather", "rr", "scl", "crc"]
# the channel estimator's units share rtl/ceq; a file belongs to the unit its name starts with
CEQ_UNITS = ["ceq_cfg", "ceq_in", "ceq_dmrs", "ceq_est", "ceq_noise", "ceq_eq", "ceq_pack"]
# the LDPC decoder's units share rtl/ldpc in the same way
LDPC_UNITS = ["ldpc_cfg", "ldpc_job", "ldpc_rx", "ldpc_harq", "ldpc_core", "ldpc_out"]
BLOCKS = {"engine": UNITS, "ceq": CEQ_UNITS, "ldpc": LDPC_UNITS}
SHARED_FOLDERS = {"ceq": CEQ_UNITS, "ldpc": LDPC_UNITS}
WAIVER_LIMIT = 2
# KEEP_MUTANT_COPIES=1 keeps each mutated copy and its build for a look afterwards
KEEP_COPIES = os.environ.get("KEEP_MUTANT_COPIES", "") == "1"

# fixed operator list, in the order the draw tries them
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<", "<="),
    ("<=", "<"),
    (">", ">="),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    ("&", "|"),
    ("|", "&"),
    ("+", "-"),
    ("-", "+"),
    ("~x", "x"),
    ("!x", "x"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("c ? a : b", "c ? b : a"),
]

CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "vld", "rdy", "en", "we", "re", "enable", "count", "cnt", "ptr",
    "pointer", "addr", "index", "idx", "busy", "done", "start", "started", "last", "first", "full", "empty",
    "push", "pop", "req", "ack", "grant", "gnt", "go", "stall", "flush", "phase", "level", "credit", "head",
    "tail", "wr", "rd", "sel", "select", "beat", "load", "take", "pending", "pend", "fire", "hold", "issue",
    "step", "stage", "run", "tick", "timer", "wait", "active", "mode", "drain", "access", "strobe", "tlast",
    "tvalid", "tready", "hit", "found", "error", "overflow", "retry", "kill", "clear", "reset", "rst",
}
DATA_WORDS = {
    "data", "word", "llr", "llrs", "metric", "sum", "psum", "mask", "bits", "crc", "value", "payload",
    "tdata", "result", "pm", "rank", "rnti", "dci", "out", "in", "mux", "bit", "frozen", "info", "sign",
}


def control_name(name):
    """Whether a signal name reads as control: its last word decides, then any word."""
    words = [w for w in re.split(r"[_\d]+", name.lower()) if w]
    while words and words[-1] in ("reg", "next", "q", "d", "nxt", "r"):
        words.pop()
    if not words:
        return False
    if words[-1] in CONTROL_WORDS:
        return True
    if words[-1] in DATA_WORDS:
        return False
    return any(word in CONTROL_WORDS for word in words)


DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|"
    r"endmodule|function|endfunction|task|endtask|generate|endgenerate|default_nettype)\b"
)
SKIPPED = re.compile(r"^(`|\$)|\bfor\s*\(|\$(display|error|fatal|finish|stop|write)\b|^initial\b")

TOKEN = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<string>\"(\\.|[^\"\\])*\")"
    r"|(?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|\d[\d_]*(\.\d+)?)"
    r"|(?P<name>[A-Za-z_][\w$]*|`[A-Za-z_]\w*|\$[A-Za-z_]\w*)"
    r"|(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|[-+*/%<>!~&|^?:=()\[\]{};,.#@])"
)

ROW_FIELDS = ["id", "file", "line", "unit", "kind", "old", "new", "test", "seed", "status"]
TABLE_HEADER = """
.. list-table::
   :header-rows: 1
   :widths: 6 18 5 6 7 24 24 8 5 10

   * - Id
     - File
     - Line
     - Unit
     - Kind
     - Old text
     - New text
     - Test
     - Seed
     - Status
"""


# tokens of one line of code

class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            tokens.append(Token("other", code[position], position))
            position += 1
            continue
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), position))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Code part of every line, with line and block comments removed."""
    result = []
    in_block = False
    for line in lines:
        code = []
        index = 0
        in_string = False
        while index < len(line):
            pair = line[index:index + 2]
            if in_block:
                if pair == "*/":
                    in_block = False
                    index += 2
                else:
                    index += 1
                continue
            char = line[index]
            if in_string:
                code.append(char)
                if char == "\\":
                    code.append(line[index + 1:index + 2])
                    index += 2
                    continue
                if char == '"':
                    in_string = False
                index += 1
                continue
            if pair == "//":
                break
            if pair == "/*":
                in_block = True
                index += 2
                continue
            if char == '"':
                in_string = True
            code.append(char)
            index += 1
        result.append("".join(code).rstrip())
    return result


def is_constant(token):
    if token is None:
        return False
    if token.kind == "number" or token.text.startswith("`"):
        return True
    return token.kind == "name" and token.text.upper() == token.text


def is_operand(token):
    return token is not None and (token.kind in ("name", "number") or token.text in (")", "]", "}"))


def assignment_target(tokens):
    """Index range of the assigned name and its operator, or None.

    A '<=' is taken as a non-blocking assignment when the text before it, back
    to the start of the statement, is a bare name with optional selects or a
    concatenation. Everything else is a comparison and may be mutated.
    """
    starts = {0}
    depth = 0
    for index, token in enumerate(tokens):
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in (")", "]", "}"):
            depth -= 1
            if depth == 0 and token.text == ")":
                starts.add(index + 1)
        elif depth == 0 and (token.text in (";", ":") or token.text in ("begin", "else", "assign")):
            starts.add(index + 1)
        elif token.text in ("=", "<=") and depth == 0 and index in starts:
            return None
        elif token.text in ("=", "<=") and depth == 0:
            start = max(s for s in starts if s <= index)
            target = tokens[start:index]
            if target and target[0].kind == "name" and not target[0].text.startswith(("`", "$")):
                inner = 0
                plain = True
                for part in target[1:]:
                    if part.text in ("[", "{"):
                        inner += 1
                    elif part.text in ("]", "}"):
                        inner -= 1
                    elif inner == 0 and part.text != ".":
                        if part.kind != "name":
                            plain = False
                if plain and inner == 0:
                    return start, index
            if target and target[0].text == "{":
                return start, index
    return None


def target_name(tokens, span):
    if span is None:
        return None
    for token in tokens[span[0]:span[1]]:
        if token.kind == "name":
            return token.text
    return None


def ternary_swap(code, tokens, index):
    """Swap the two branches of the ternary at tokens[index], or None."""
    depth = 0
    nested = 0
    colon = None
    for position in range(index + 1, len(tokens)):
        text = tokens[position].text
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if nested == 0:
                colon = position
                break
            nested -= 1
    if colon is None or colon == index + 1:
        return None
    depth = 0
    end = None
    for position in range(colon + 1, len(tokens)):
        text = tokens[position].text
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                end = position
                break
        elif depth == 0 and text in (";", ","):
            end = position
            break
    if end is None or end == colon + 1:
        return None
    first = code[tokens[index + 1].start:tokens[colon - 1].end]
    second = code[tokens[colon + 1].start:tokens[end - 1].end]
    if first.strip() == second.strip():
        return None
    return (code[:tokens[index + 1].start] + second + " : " + first + code[tokens[end - 1].end:])


def apply_operator(code, tokens, masked, operator):
    """Mutated code for the first place the operator applies, or None."""
    old, new = OPERATORS[operator]
    for index, token in enumerate(tokens):
        if index in masked:
            continue
        before = tokens[index - 1] if index > 0 else None
        after = tokens[index + 1] if index + 1 < len(tokens) else None
        text = token.text
        if token.kind == "op":
            binary = is_operand(before)

            # constant arithmetic such as W-1 only changes widths, so it is left alone
            if binary and is_constant(before) and is_constant(after):
                continue
            if old in ("==", "!=", "<", "<=", ">", ">=", "&&", "||") and text == old and binary:
                return code[:token.start] + new + code[token.end:]
            if old in ("&", "|", "+", "-") and text == old and binary:
                return code[:token.start] + new + code[token.end:]
            if old in ("~x", "!x") and text == old[0] and not binary and after is not None:
                return code[:token.start] + code[token.end:]
            if old == "c ? a : b" and text == "?":
                swapped = ternary_swap(code, tokens, index)
                if swapped is not None:
                    return swapped
        elif token.kind == "number" and text.replace(" ", "") == old:
            return code[:token.start] + new + code[token.end:]
    return None


# candidate lines

def scan_file(path):
    """Candidate lines of one RTL file as dictionaries."""
    lines = path.read_text().splitlines()
    codes = strip_comments(lines)
    candidates = []
    pending = None
    for number, code in enumerate(codes, start=1):
        stripped = code.strip()
        if not stripped:
            continue
        tokens = tokenize(stripped)
        span = assignment_target(tokens)
        declaration = DECLARATION.match(stripped)
        statement_start = pending is None
        name = target_name(tokens, span)
        if name is None and stripped.startswith("."):
            name = tokens[1].text if len(tokens) > 1 else None
        if name is not None:
            owner = name
        elif re.search(r"\b(if|case[zx]?)\s*\(", stripped):
            owner = "condition"
        else:
            owner = pending
        pending = None if stripped.endswith((";", "begin", "end", ")", ",")) else owner
        if SKIPPED.search(stripped):
            continue
        if declaration and not (span and declaration.group(1) in ("wire", "reg", "logic")):
            continue
        if not statement_start and stripped.startswith("<="):
            continue
        masked = set(range(span[0], span[1] + 1)) if span else set()
        if stripped.startswith("."):
            masked.update(range(0, 3))
        applicable = [op for op in range(len(OPERATORS))
                      if apply_operator(stripped, tokens, masked, op) is not None]
        if not applicable:
            continue
        control = owner == "condition" or bool(owner and control_name(owner))
        candidates.append({
            "file": str(path.relative_to(ROOT)),
            "line": number,
            "text": lines[number - 1].strip(),
            "code": stripped,
            "kind": "control" if control else "data",
        })
    return candidates


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if parts[1] not in SHARED_FOLDERS:
        return parts[1]
    stem = pathlib.PurePosixPath(path).stem
    for unit in SHARED_FOLDERS[parts[1]]:
        if stem == f"kpd_{unit}" or stem.startswith(f"kpd_{unit}_"):
            return unit
    return f"{parts[1]}_top"


def unit_files(unit):
    for folder_name, units in SHARED_FOLDERS.items():
        if unit in units:
            folder = ROOT / "rtl" / folder_name
            return sorted(p for p in folder.glob("*.v") if unit_of(str(p.relative_to(ROOT))) == unit)
    return sorted((ROOT / "rtl" / unit).glob("*.v"))


def block_of(unit):
    for block, units in SHARED_FOLDERS.items():
        if unit in units:
            return block
    return "engine"


def test_target(unit):
    return f"test-{unit}" if (ROOT / "dv" / "unit" / unit / "unit.mk").exists() else "test-top"


def mutate_line(text, operator):
    """New text of a table line under an operator, or None."""
    code = strip_comments([text])[0].strip()
    tokens = tokenize(code)
    span = assignment_target(tokens)
    masked = set(range(span[0], span[1] + 1)) if span else set()
    if code.startswith("."):
        masked.update(range(0, 3))
    new = apply_operator(code, tokens, masked, operator)
    if new is not None and text.startswith(code):
        new += text[len(code):]
    return new


# the table

def escape(text):
    return "``" + text + "``"


def unescape(text):
    text = text.strip()
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def table_lines(path):
    """Index of the first line after the mutant table's header row, or None."""
    lines = pathlib.Path(path).read_text().splitlines()
    for index, line in enumerate(lines):
        if line == "   * - Id" and lines[index + len(ROW_FIELDS) - 1:index + len(ROW_FIELDS)] == ["     - Status"]:
            return lines, index + len(ROW_FIELDS)
    return lines, None


def read_table(path):
    lines, first = table_lines(path)
    if first is None:
        return []
    rows = []
    for line in lines[first:]:
        start = re.match(r"^   \* - (.*)$", line)
        more = re.match(r"^     - (.*)$", line)
        if start:
            rows.append([start.group(1)])
        elif more and rows:
            rows[-1].append(more.group(1))
        elif line.strip():
            break
    table = []
    for cells in rows:
        if len(cells) != len(ROW_FIELDS):
            raise SystemExit(f"mutant table row {cells[0]} has {len(cells)} cells, expected {len(ROW_FIELDS)}")
        row = dict(zip(ROW_FIELDS, cells))
        row["file"] = unescape(row["file"])
        row["old"] = unescape(row["old"])
        row["new"] = unescape(row["new"])
        row["line"] = int(row["line"])
        table.append(row)
    return table


def format_row(row):
    cells = [row["id"], escape(row["file"]), str(row["line"]), row["unit"], row["kind"],
             escape(row["old"]), escape(row["new"]), row["test"], str(row["seed"]), row["status"]]
    lines = ["   * - " + cells[0]] + ["     - " + cell for cell in cells[1:]]
    return "\n".join(lines) + "\n"


# draw

def random_stream(path, seed, label, size=1 << 20):
    """Seeded byte stream for shuf --random-source."""
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"kpd-mutants/{seed}/{label}/{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def shuffle(keys, seed, label, folder):
    source = folder / f"random-{seed}-{label}.bin"
    random_stream(source, seed, label)
    listing = folder / f"candidates-{seed}-{label}.txt"
    listing.write_text("".join(key + "\n" for key in keys))
    command = ["shuf", f"--random-source={source}", str(listing)]
    print("draw: " + " ".join(command))
    run = subprocess.run(command, capture_output=True, text=True, check=True)
    order = run.stdout.split()
    if sorted(order) != sorted(keys):
        raise SystemExit("shuf returned a different set of lines")
    return order


def draw(args):
    table_path = pathlib.Path(args.table)
    folder = pathlib.Path(args.build) / "draw"
    folder.mkdir(parents=True, exist_ok=True)
    existing = read_table(table_path) if table_path.exists() else []
    taken = {(row["file"], row["line"]) for row in existing} | {(row["file"], row["old"]) for row in existing}

    candidates = {}
    units = BLOCKS[args.block]
    for unit in units:
        for path in unit_files(unit):
            for candidate in scan_file(path):
                key = f"{candidate['file']}:{candidate['line']}"
                if not {(candidate["file"], candidate["line"]), (candidate["file"], candidate["text"])} & taken:
                    candidates[key] = candidate
    by_kind = {kind: sorted(k for k, c in candidates.items() if c["kind"] == kind)
               for kind in ("control", "data")}
    for kind, keys in by_kind.items():
        per_unit = {unit: sum(1 for k in keys if unit_of(k) == unit) for unit in units}
        print(f"draw: {len(keys)} {kind} candidates " + " ".join(f"{u}={n}" for u, n in per_unit.items()))
    quota = {"control": (args.count + 1) // 2, "data": args.count // 2}
    order = {kind: shuffle(keys, args.seed, kind, folder) for kind, keys in by_kind.items() if keys}
    for kind in quota:
        if len(order.get(kind, [])) < quota[kind]:
            raise SystemExit(f"only {len(order.get(kind, []))} {kind} candidates for {quota[kind]} rows")

    # one line per unit first, then fill each kind in shuffled order
    picked = {"control": [], "data": []}
    for position, unit in enumerate(u for u in units if any(unit_of(k) == u for k in candidates)):
        preferred = ["control", "data"] if position % 2 == 0 else ["data", "control"]
        for kind in preferred:
            if len(picked[kind]) >= quota[kind]:
                continue
            first = next((k for k in order.get(kind, []) if unit_of(k) == unit), None)
            if first is not None:
                picked[kind].append(first)
                break
    for kind in quota:
        for key in order[kind]:
            if len(picked[kind]) >= quota[kind]:
                break
            if key not in picked[kind]:
                picked[kind].append(key)

    numbers = [int(re.sub(r"\D", "", row["id"]) or 0) for row in existing]
    next_number = max(numbers, default=0) + 1
    rows = []
    keys = sorted(picked["control"] + picked["data"],
                  key=lambda k: (units.index(unit_of(k)), k.split(":")[0], int(k.split(":")[1])))
    for key in keys:
        candidate = candidates[key]
        number = next_number + len(rows)
        start = (number - 1) % len(OPERATORS)
        new_code = None
        for step in range(len(OPERATORS)):
            new_code = mutate_line(candidate["text"], (start + step) % len(OPERATORS))
            if new_code is not None:
                break
        unit = unit_of(candidate["file"])
        rows.append({
            "id": f"M{number:02d}",
            "file": candidate["file"],
            "line": candidate["line"],
            "unit": unit,
            "kind": candidate["kind"],
            "old": candidate["text"],
            "new": new_code,
            "test": test_target(unit),
            "seed": args.seed,
            "status": "not yet run",
        })

    text = table_path.read_text() if table_path.exists() else ""
    with open(table_path, "a") as handle:
        if table_lines(table_path)[1] is None if table_path.exists() else True:
            handle.write(TABLE_HEADER)
        elif not text.endswith("\n"):
            handle.write("\n")
        for row in rows:
            handle.write(format_row(row))
            print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}: {row['old']}  ->  {row['new']}")
    print(f"draw: {len(rows)} rows appended to {table_path}")
    return 0


# run

def repository_files():
    listed = subprocess.run(["git", "-C", str(ROOT), "ls-files", "-z"], capture_output=True, check=True)
    untracked = subprocess.run(["git", "-C", str(ROOT), "ls-files", "-z", "--others", "--exclude-standard"],
                               capture_output=True, check=True)
    names = set()
    for blob in (listed.stdout, untracked.stdout):
        for name in blob.decode().split("\0"):
            if name and not name.startswith("build/") and (ROOT / name).is_file():
                names.add(name)
    return sorted(names)


def make_copy(files, folder):
    if folder.exists():
        shutil.rmtree(folder)
    for name in files:
        target = folder / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def run_command(command, log, timeout, cwd=None):
    """Return code and output, or None for the code on a wall-clock time-out."""
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    with open(log, "w") as handle:
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, pathlib.Path(log).read_text(errors="replace")


def lint_command(folder, file):
    folder_name = pathlib.PurePosixPath(file).parts[1]
    module = pathlib.PurePosixPath(file).stem
    return ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            f"-I{folder}/rtl/common", f"-I{folder}/rtl/tables", f"-I{folder}/rtl/ceq",
            f"-I{folder}/rtl/ldpc", f"-I{folder}/rtl/ldpc/tables",
            "-y", f"{folder}/rtl/{folder_name}", "-y", f"{folder}/rtl/common",
            "--top-module", module, f"{folder}/{file}"]


BUILD_ERROR = re.compile(r"^%Error(-\w+)?: \S+:\d+:\d+:|Exiting due to|^FAIL build\b|did not compile|"
                         r"No rule to make target|^\S+\.(cpp|h):\d+:\d+: error:", re.MULTILINE)
WALL_CLOCK = re.compile(r"timed out", re.IGNORECASE)
VERDICT = re.compile(r"^(PASS|FAIL) \S+", re.MULTILINE)
SUMMARY = re.compile(r"%Fatal: .*: Assertion failed in \S+: \S+ unit tests failed$")
KILL = re.compile(r"^FAIL \S+|Assertion failed|%Fatal|^TIMEOUT$|no progress for \d+ cycles")


def known_failures():
    """Tests listed as known failures; their FAIL lines neither fail a baseline nor kill a mutant."""
    sys.path.insert(0, str(ROOT / "dv" / "scripts"))
    from summarize import known_tests
    return known_tests(ROOT / "doc" / "known_issues.rst")


KNOWN = known_failures()


def known_line(line):
    match = re.match(r"^FAIL (\S+?):?(\s|$)", line)
    return bool(match) and match.group(1) in KNOWN


def classify(code, output):
    """Outcome of one test run and the line that decided it."""
    if code is None:
        return "timeout", "wall-clock limit reached"
    build = BUILD_ERROR.search(output)
    if build:
        line = output[build.start():].splitlines()[0]
        return "no build", line.strip()
    evidence = [line.strip() for line in output.splitlines() if KILL.search(line)]
    listed = [line for line in evidence if known_line(line)]
    evidence = [line for line in evidence if not known_line(line)]
    # A bench's closing "unit tests failed" only repeats its FAIL lines, so
    # when every FAIL line is a known failure it is no kill of its own.
    if listed and not any(line.startswith("FAIL ") for line in evidence):
        evidence = [line for line in evidence if not SUMMARY.search(line)]
    kills = [line for line in evidence if not WALL_CLOCK.search(line)]
    if kills:
        return "killed", kills[0]
    if evidence:
        return "timeout", evidence[0]
    verdicts = VERDICT.findall(output)
    if (code == 0 or listed) and "PASS" in verdicts:
        return "survived", "test passed" + (f" apart from {len(listed)} known failures" if listed else "")
    return "unclassified", f"exit {code} without a verdict, assertion or watchdog line"


def discard(folder):
    """A copy's build takes some hundred megabytes; its logs sit beside it and stay."""
    if not KEEP_COPIES:
        shutil.rmtree(folder, ignore_errors=True)


def run_baseline(test, folder, files, timeout):
    make_copy(files, folder)
    code, output = run_command(["make", "-C", str(folder), test], folder.parent / f"{folder.name}.log", timeout)
    discard(folder)
    outcome, reason = classify(code, output)
    if outcome == "survived":
        return True, "test passed"
    return False, f"{outcome.replace('killed', 'failed')}: {reason}"


def run_mutant(row, folder, files, timeout):
    try:
        return mutate_and_test(row, folder, files, timeout)
    finally:
        discard(folder)


def mutate_and_test(row, folder, files, timeout):
    make_copy(files, folder)
    path = folder / row["file"]
    if not path.exists():
        return "line gone", "file removed"
    lines = path.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        moved = [n for n, line in enumerate(lines, start=1) if line.strip() == row["old"]]
        return "line gone", f"now at line {moved[0]}" if moved else "text not found"
    line = lines[row["line"] - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[row["line"] - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))

    log = folder.parent / f"{row['id']}.log"
    lint_log = folder.parent / f"{row['id']}.lint.log"
    code, output = run_command(lint_command(folder, row["file"]), lint_log, timeout)
    if code != 0:
        first = next((l for l in output.splitlines() if l.startswith("%Error")), f"exit {code}")
        return "no build", first.strip()
    code, output = run_command(["make", "-C", str(folder), row["test"]], log, timeout)
    return classify(code, output)


def run(args):
    if not pathlib.Path(args.table).exists():
        raise SystemExit(f"no mutant table at {args.table}")
    table = read_table(args.table)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    units = None
    if args.units is not None:
        units = [u for u in re.split(r"[,\s]+", args.units) if u]
        if not units:
            print("FAIL mutants: no units selected")
            print("0 passed, 1 failed")
            return 1
        unknown = [u for u in units if u not in UNITS + CEQ_UNITS + LDPC_UNITS]
        if unknown:
            raise SystemExit(f"unknown units: {', '.join(unknown)}")
    rows = [row for row in table if units is None or row["unit"] in units]
    failed = []
    passed = []
    excused = []

    for block in BLOCKS:
        waivers = [row for row in table if row["status"].startswith("waived:") and block_of(row["unit"]) == block]
        if len(waivers) > WAIVER_LIMIT:
            failed.append(f"waivers_{block}")
            print(f"FAIL waivers_{block}: {len(waivers)} rows waived, at most {WAIVER_LIMIT} allowed")
    for row in table:
        status = row["status"]
        if status.startswith(("waived", "equivalent")) and not re.match(r"^(waived|equivalent): \S", status):
            failed.append(row["id"])
            print(f"FAIL {row['id']}: status '{status}' gives no reason or proof")
    for unit in units or []:
        if not any(row["unit"] == unit for row in table):
            failed.append(unit)
            print(f"FAIL {unit}: the mutant table has no rows for this unit")

    if not rows:
        failed.append("mutants")
        print("FAIL mutants: no table rows selected")

    files = repository_files()
    jobs = args.jobs or max(1, (os.cpu_count() or 2) // 2)

    # unmutated copies first, so that a broken test is not read as kills
    tests = sorted({row["test"] for row in rows})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_baseline, test, build / f"base-{test}", files, args.timeout): test
                   for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            baseline[test] = future.result()
            state = "passes" if baseline[test][0] else "FAILS"
            print(f"baseline {test} {state} on the unmutated copy ({baseline[test][1]})")

    results = {}
    runnable = [row for row in rows if baseline[row["test"]][0]]
    for row in rows:
        if not baseline[row["test"]][0]:
            results[row["id"]] = ("not run", f"{row['test']} fails on the unmutated copy")
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_mutant, row, build / row["id"], files, args.timeout): row
                   for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()

    for row in rows:
        outcome, reason = results[row["id"]]
        place = f"{row['file']}:{row['line']} ({row['unit']}, {row['kind']})"
        excuse = row["status"] if row["status"].startswith(("waived:", "equivalent:")) else None
        if outcome == "killed":
            passed.append(row["id"])
            print(f"PASS {row['id']}: killed by {row['test']}, {place}: {reason}")
        elif excuse and outcome == "survived":
            excused.append(row["id"])
            print(f"{row['id']}: survived {row['test']}, {place}, {excuse}")
        else:
            failed.append(row["id"])
            print(f"FAIL {row['id']}: {outcome} under {row['test']}, {place}: {reason}")
        if args.record and not excuse and outcome != "not run":
            row["status"] = outcome

    if args.record:
        record(args.table, table)
    if excused:
        print(f"{len(excused)} waived or equivalent survivors are not counted: {', '.join(excused)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not passed else 0


def record(path, table):
    """Rewrite only the status cells of the table rows."""
    status = {row["id"]: row["status"] for row in table}
    lines, first = table_lines(path)
    current = None
    cell = 0
    for index in range(first, len(lines)):
        start = re.match(r"^   \* - (\S+)", lines[index])
        if start:
            current = start.group(1)
            cell = 0
        elif current is not None and lines[index].startswith("     - "):
            cell += 1
            if cell == len(ROW_FIELDS) - 1 and current in status:
                lines[index] = "     - " + status[current]
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "doc" / "mutants.rst"))
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="append newly drawn rows to the table")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--block", choices=sorted(BLOCKS), default="engine",
                         help="draw from the engine's units or the channel estimator's")
    running = commands.add_parser("run", help="run the table's mutants on copies")
    running.add_argument("--units", help="comma-separated units, default every row")
    running.add_argument("--jobs", type=int, default=0)
    running.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per test in seconds")
    running.add_argument("--record", action="store_true", help="write the outcomes into the status cells")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
