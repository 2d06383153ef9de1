#!/usr/bin/env python3
# ============================================================================
# mutants.py: draw and run one-line RTL mutants
# ============================================================================
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run them.

draw  picks logic lines with shuf from a seeded byte stream, half control and
      half datapath, and one fault per line from a fixed operator list.
run   applies each row to a copy of rtl/, dv/ and sw/ under build/mutants/<id>
      and builds and runs the row's unit test there.

Rows picked by hand are appended to the table with their own operator
names, and run treats them like drawn rows. A draw skips their lines.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import zlib

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

BUILD_ROOT = "build/mutants"
CCACHE_DIR = "build/mutants/ccache"
PROOFS = "dv/mutants/proofs"
COPIED = ("rtl", "dv", "sw")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "status"]
UNITS = ["kb", "re", "ss", "bv", "pr", "at", "ro", "sh", "ue", "rg", "sr", "ct", "common"]

# Test of each drawn file, first match wins. Files no unit test builds
# (the reset synchronizer, the macro models) are never drawn.
FILE_TESTS = [
    ("rtl/kb/", "kb"),
    ("rtl/re/", "kb"),
    ("rtl/ss/", "ss_proof"),
    ("rtl/bv/dw_bv_stage.v", "bv_stage_proof"),
    ("rtl/bv/dw_bv_row.v", "bv_row"),
    ("rtl/bv/dw_bv_valid.v", "bv_row"),
    ("rtl/bv/", "bv_proof"),
    ("rtl/pr/", "pr_proof"),
    ("rtl/at/", "at_proof"),
    ("rtl/ro/", "ro"),
    ("rtl/sh/", "ue_proof"),
    ("rtl/ue/", "ue_proof"),
    ("rtl/rg/", "rg"),
    ("rtl/sr/dw_sr_rbd", "sr_rbd"),
    ("rtl/sr/", "sr"),
    ("rtl/ct/", "ct"),
    ("rtl/common/dw_fifo_sync.v", "fifo"),
    ("rtl/common/dw_ram_col.v", "bv_stage_proof"),
    ("rtl/common/dw_ram_1", "ram"),
    ("rtl/common/asap7/dw_", "ram_macro"),
    ("rtl/common/dw_secded_", "ecc"),
]

OPERATORS = ["eq", "rel", "logic", "arith", "const", "index", "negate", "ternary",
             "stuck0", "stuck1"]

# ============================================================================
# Line scan
# ============================================================================

DECLARATION = re.compile(r"(input|output|inout|wire|reg|integer|real|localparam|parameter|"
                         r"genvar|module|macromodule|function|task|endfunction|endtask)\b")
STRUCTURE = re.compile(r"(end|begin|else|endcase|endmodule|generate|endgenerate|always|"
                       r"initial|for)\b")
CONDITION = re.compile(r"(end\s+)?(else\s+)?if\s*\(")
CASE_OPEN = re.compile(r"case[zx]?\s*\(")
ASSIGN = re.compile(r"(assign\s+)?(\{[^{}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*)\s*(<=|=)(?!=)")
LABEL = re.compile(r"([^=?]*?[^:=<>!]):(?![:=])\s*")
INSTANCE = re.compile(r"[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "credit", "cnt", "count", "state", "fsm", "busy",
    "pend", "pending", "full", "empty", "ptr", "grant", "gnt", "req", "ack", "run", "go",
    "due", "wait", "force", "gap", "start", "done", "last", "stall", "hold", "init", "push",
    "pop", "fire", "en", "enable", "we", "wen", "ren", "sel", "load", "clr", "clear", "lock",
    "accept", "phase", "step",
}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text,
                  flags=re.S)
    return [line.split("//", 1)[0].rstrip() for line in text.split("\n")]


def is_control_name(name):
    base = re.split(r"[\[\s]", name, 1)[0].lower()
    return any(word in CONTROL_WORDS for word in base.split("_"))


def logic_lines(text):
    """Yield (number, start, class, form) for every logic line of a file."""
    kind = None
    lhs = ""
    case_depth = 0
    balance = 0
    for number, line in enumerate(strip_comments(text), start=1):
        body = line.strip()
        if not body:
            continue
        offset = len(line) - len(line.lstrip())
        ends = body.endswith(";")
        if kind == "condition":
            yield number, offset, "control", "part"
            balance += body.count("(") - body.count(")")
            if balance <= 0:
                kind = None
            continue
        if kind is not None:
            if kind == "assign":
                yield number, offset, "control" if is_control_name(lhs) else "datapath", "part"
            if ends:
                kind = None
            continue
        if body.startswith("`") or DECLARATION.match(body):
            kind = None if ends else "declaration"
            continue
        if CASE_OPEN.match(body):
            case_depth += 1
            yield number, offset, "control", "part"
            continue
        if body.startswith("endcase"):
            case_depth -= 1
            continue
        if CONDITION.match(body):
            yield number, offset + body.index("("), "control", "condition"
            balance = body.count("(") - body.count(")")
            if balance > 0:
                kind = "condition"
            continue
        if STRUCTURE.match(body) and not ASSIGN.match(body):
            continue
        label = LABEL.match(body) if case_depth else None
        if label and "[" not in label.group(1):
            yield number, offset, "control", "label"
            continue
        match = ASSIGN.match(body)
        if match:
            lhs = match.group(2)
            if not ends:
                kind = "assign"
            yield (number, offset + match.end(),
                   "control" if is_control_name(lhs) else "datapath", "rhs")
            continue
        if INSTANCE.match(body) and not ends:
            kind = "instance"


# ============================================================================
# Fault operators
# ============================================================================

# Right-hand sides that already are all zeros or all ones
STUCK = {
    "0": re.compile(r"('0|\d*'[bdh]0+|0|\{[^{}]+\{1'b0\}\})$"),
    "1": re.compile(r"('1|1'b1|\{[^{}]+\{1'b1\}\})$"),
}
OPERAND_END = re.compile(r"[\w)\]}'\s]$")
NUMBER = re.compile(r"(?<![\w'$])(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_]+)|"
                    r"(?<![\w'$.])(\d+)(?![\w'.])")


def depth_map(text):
    depth = []
    level = 0
    for char in text:
        if char in "([{":
            level += 1
        depth.append(level)
        if char in ")]}":
            level -= 1
    return depth


def closing(region):
    """Index of the bracket that closes region[0], or None."""
    for index, level in enumerate(depth_map(region)):
        if level == 1 and region[index] in ")]}":
            return index
    return None


def in_select(text, index):
    return text[:index].rfind("[") > text[:index].rfind("]")


def binary_at(text, index):
    return bool(OPERAND_END.search(text[:index].rstrip() or "(")) and \
        not text[:index].rstrip().endswith(("(", ",", "?", ":"))


def regions(line, start, form):
    """Split a logic line into (offset, text, role) parts that faults may touch."""
    text = line[start:]
    if form == "condition" and closing(text) is not None:
        close_at = closing(text) + 1
        parts = [(start, text[:close_at], "condition")]
    elif form == "label":
        close_at = LABEL.match(text).end()
        parts = [(start, text[:close_at], "part")]
    else:
        return [(start, text, form if text.endswith(";") else "part")]
    start, text = start + close_at, text[close_at:]
    match = ASSIGN.search(text)
    if match:
        rest = text[match.end():]
        parts.append((start + match.end(), rest, "rhs" if rest.endswith(";") else "part"))
    return parts


def sites(line, start, form, operator):
    """Return every (begin, end, replacement) of one operator on a line."""
    found = []
    for offset, region, role in regions(line, start, form):
        found += [(offset + begin, offset + end, text)
                  for begin, end, text in region_sites(region, role, operator)]
    return found


def region_sites(region, role, operator):
    condition = role == "condition"
    found = []
    if operator == "eq":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", region):
            found.append((match.start(), match.end(), "!=" if match.group(1) == "==" else "=="))
    elif operator == "rel":
        swap = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}
        for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", region):
            found.append((match.start(), match.end(), swap[match.group(1)]))
    elif operator == "logic":
        for match in re.finditer(r"&&|\|\||(?<![&|~^])[&|^](?![&|~^=])", region):
            token = match.group(0)
            if len(token) == 1 and not binary_at(region, match.start()) or \
                    in_select(region, match.start()):
                continue
            swap = {"&&": "||", "||": "&&", "&": "|", "|": "&", "^": "|"}
            found.append((match.start(), match.end(), swap[token]))
    elif operator == "arith":
        for match in re.finditer(r"(?<![+\-'eE])[+\-](?![+\-:=])", region):
            if binary_at(region, match.start()) and not in_select(region, match.start()):
                found.append((match.start(), match.end(), "-" if match.group(0) == "+" else "+"))
    elif operator == "const":
        for match in NUMBER.finditer(region):
            if in_select(region, match.start()) or region[match.end():match.end() + 1] == "{":
                continue
            if match.group(5):
                value = int(match.group(5))
                found.append((match.start(), match.end(), str(value + 1 if value == 0 else
                                                              value - 1)))
                continue
            width, signed, base, digits = match.group(1), match.group(2), match.group(3), \
                match.group(4).replace("_", "")
            if re.search(r"[xXzZ?]", digits):
                continue
            radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
            value = int(digits, radix)
            limit = (1 << int(width)) - 1 if width else None
            value = value - 1 if value and (limit is None or value == limit) else value + 1
            text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
            found.append((match.start(), match.end(), f"{width or ''}'{signed}{base}{text}"))
    elif operator == "index":
        for match in re.finditer(r"(?<=[\w\]])\[([^\[\]:]+?)(\+:[^\[\]]+)?\]", region):
            index = match.group(1).strip()
            if index.isdigit():
                value = int(index)
                new = str(value - 1 if value else value + 1)
            else:
                new = f"{index} + 1"
            found.append((match.start(1), match.end(1), new))
    elif operator == "negate":
        if condition:
            found.append((0, len(region), f"(!{region})"))
        for match in re.finditer(r"(?<![\w)\]}])[~!](?![=^&|])", region):
            found.append((match.start(), match.end(), ""))
    elif operator == "ternary":
        depth = depth_map(region)
        question = [index for index, char in enumerate(region) if char == "?" and
                    depth[index] == 0]
        colon = [index for index, char in enumerate(region) if char == ":" and
                 depth[index] == 0]
        end = region.rfind(";")
        if len(question) == 1 and len(colon) == 1 and end > colon[0] > question[0]:
            high = region[question[0] + 1:colon[0]].strip()
            low = region[colon[0] + 1:end].strip()
            found.append((question[0], end, f"? {low} : {high}"))
    elif operator in ("stuck0", "stuck1"):
        bit = "0" if operator == "stuck0" else "1"
        if condition:
            found.append((0, len(region), f"(1'b{bit})"))
        elif role == "rhs" and not STUCK[bit].match(region[:-1].strip()):
            found.append((0, len(region) - 1, f" '{bit}"))
    return found


# ============================================================================
# Draw
# ============================================================================

def git(*arguments):
    return subprocess.run(["git", *arguments], check=True, capture_output=True,
                          text=True).stdout


def byte_stream(seed, path, size=1 << 16):
    with open(path, "wb") as handle:
        for block in range(size // 32):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(items, count, seed, name):
    source = byte_stream(seed, os.path.join(BUILD_ROOT, "draw", name + ".bin"))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def test_of(path):
    return next((test for prefix, test in FILE_TESTS if path.startswith(prefix)), None)


def unit_of(path):
    return path.split("/")[1]


def changed_lines(since, revision, path):
    """Line numbers of path at revision that are new or changed since a commit."""
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", git(
            "diff", "-U0", "--no-renames", since, revision, "--", path), re.M):
        first = int(match.group(1))
        numbers.update(range(first, first + int(match.group(2) or 1)))
    return numbers


def candidates(revision, units, since=None):
    pools = {"control": [], "datapath": []}
    texts = {}
    for path in git("ls-tree", "-r", "--name-only", revision, "rtl").split():
        if not path.endswith(".v") or unit_of(path) not in units or not test_of(path):
            continue
        text = git("show", f"{revision}:{path}")
        texts[path] = text.split("\n")
        fresh = changed_lines(since, revision, path) if since else None
        for number, start, kind, form in logic_lines(text):
            if fresh is not None and number not in fresh:
                continue
            line = texts[path][number - 1]
            if any(sites(line, start, form, operator) for operator in OPERATORS):
                pools[kind].append(f"{path}:{number}:{start}:{form}")
    return pools, texts


def mutate(line, start, form, seed, name):
    operators = [operator for operator in OPERATORS if sites(line, start, form, operator)]
    operator = shuf(operators, 1, seed, name + "_op")[0]
    choices = sites(line, start, form, operator)
    index = int(shuf([str(index) for index in range(len(choices))], 1, seed, name + "_site")[0])
    begin, end, text = choices[index]
    return operator, line[:begin] + text + line[end:]


def read_table(table):
    header, rows = [], []
    with open(table) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
            elif line and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def write_table(table, header, rows):
    with open(table, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def current_line(row, texts):
    """Line of a row in the drawn revision, found as run() finds it, or None."""
    lines = texts.get(row["file"], [])
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def removed_ids(header):
    return [int(number) for line in header for number in re.findall(r"^# removed: row (\d+)", line)]


def draw(options):
    if os.path.exists(options.table) and not options.add:
        print(f"{options.table} exists; lines are drawn once, so use --add to append rows")
        return 1
    header, rows = read_table(options.table) if os.path.exists(options.table) else ([], [])
    revision = git("rev-parse", options.revision).strip()
    since = git("rev-parse", options.since).strip() if options.since else None
    pools, texts = candidates(revision, options.unit or UNITS, since)

    # Rows of every table in the folder, the hand-picked one included, hold
    # their lines and IDs. A row is found where run() would apply it.
    others, gone = [], []
    folder = os.path.dirname(os.path.abspath(options.table))
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name)
        if name.endswith(".tsv") and path != os.path.abspath(options.table):
            other_header, other_rows = read_table(path)
            others += other_rows
            gone += removed_ids(other_header)
    taken = set()
    for row in rows + others:
        number = current_line(row, texts)
        taken.add((row["file"], str(number or row["line"])))
    counts = {"control": options.count // 2, "datapath": options.count - options.count // 2}
    if options.add:
        counts = {options.kind: options.add}
    # IDs of rows that left a table are never reused
    gone += removed_ids(header)
    next_id = max([int(row["id"]) for row in rows + others] + gone + [0]) + 1
    for kind, count in counts.items():
        pool = [item for item in pools[kind] if tuple(item.split(":")[:2]) not in taken]
        for item in shuf(pool, count, options.seed, kind):
            path, number, start, form = item.split(":")
            line = texts[path][int(number) - 1]
            operator, new = mutate(line, int(start), form, options.seed,
                                   f"{kind}_{number}_{path}".replace("/", "_"))
            rows.append({"id": next_id, "unit": unit_of(path), "file": path, "line": number,
                         "old": line.strip(), "new": new.strip(), "operator": operator,
                         "class": kind, "test": test_of(path), "status": "new"})
            next_id += 1
    if not header:
        header.append("# operators: " + " ".join(OPERATORS))
    units = f", units {' '.join(options.unit)}" if options.unit else ""
    if since:
        units += f", lines new since {since}"
    header.append(f"# draw: seed {options.seed}, commit {revision}{units}, "
                  f"{sum(counts.values())} rows, pools control {len(pools['control'])} "
                  f"datapath {len(pools['datapath'])}")
    write_table(options.table, header, rows)
    print(f"wrote {options.table}: {len(rows)} rows")
    return 0


# ============================================================================
# Run
# ============================================================================

def apply(row, root):
    """Apply one row to the copy under root and return the line it changed."""
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it. Only a single exact match is taken.
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            raise ValueError(f"line {number} of {row['file']} is not '{row['old']}'")
        number = matches[0]
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number


def call(command, cwd, log, timeout):
    """Run a command into an open log; return its exit code, or None on time-out."""
    # A session of its own lets a time-out end make and the compilers too
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        # sby runs its solvers in sessions of their own and ends them on SIGTERM
        os.killpg(process.pid, signal.SIGTERM)
        try:
            process.wait(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        return None


def build_and_run(test, root, directory, options):
    """Return (outcome, seconds, log) for one test built from root."""
    start = time.time()
    os.makedirs(directory, exist_ok=True)
    log = os.path.join(directory, "run.log")
    command = run_tests.VERILATOR + ["--top-module", test.build.top, "-Mdir",
                                     os.path.abspath(directory), "-o", "sim"]
    # The model C++ is compiled unoptimised because every mutant changes most of
    # it and the tests run for seconds. Baselines are built the same way.
    command += ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0"]
    command += test.build.arguments
    binary = os.path.join(directory, "sim")
    with open(log, "w") as handle:
        status = call(command, root, handle, options.build_timeout)
        if status is None:
            handle.write(f"\nbuild timed out after {options.build_timeout} s\n")
            return "timeout", time.time() - start, log
        if status != 0 or not os.path.isfile(binary):
            return "build-error", time.time() - start, log

        seed = zlib.crc32(test.name.encode()) % 1000000 + 1
        command = [os.path.abspath(binary), "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}"] + test.plusargs
        handle.write(" ".join(command) + "\n")
        handle.flush()
        begin = handle.tell()
        status = call(command, directory, handle, options.run_timeout)
        if status is None:
            handle.write(f"\nrun timed out after {options.run_timeout} s\n")
            return "timeout", time.time() - start, log
    with open(log, errors="replace") as handle:
        handle.seek(begin)
        text = handle.read()
    passed = status == 0 and not run_tests.FAILURE_TEXT.search(text) and "TEST PASSED" in text
    return "passed" if passed else "failed", time.time() - start, log


def prove(row, directory, options):
    """Run the row's equivalence proof on the copy; return (outcome, seconds, log)."""
    start = time.time()
    name = f"m{row['id']}"
    proofs = os.path.join(directory, PROOFS)
    log = os.path.join(directory, "proof.log")
    if not os.path.isfile(os.path.join(proofs, name + ".sby")):
        return "not-proved", 0.0, f"{PROOFS}/{name}.sby is missing"
    with open(log, "w") as handle:
        status = call(["sby", "-f", name + ".sby", "-d", os.path.abspath(
            os.path.join(directory, "proof"))], proofs, handle, options.proof_timeout)
    if status is None:
        return "timeout", time.time() - start, log
    with open(log, errors="replace") as handle:
        passed = status == 0 and "DONE (PASS" in handle.read()
    return "proved" if passed else "not-proved", time.time() - start, log


def error_text(error):
    """One line for an exception, the first file of a copy error only."""
    if isinstance(error, shutil.Error) and error.args and isinstance(error.args[0], list):
        first = error.args[0][0]
        more = len(error.args[0]) - 1
        return f"copy failed: {first[2]} ({first[0]})" + (f" and {more} more" if more else "")
    return f"{type(error).__name__}: {error}"


def prune(directory):
    """Delete a finished build's products and keep its logs."""
    # What cannot be deleted now is removed when its row runs again
    for folder, _, names in os.walk(directory, topdown=False):
        for name in names:
            if not name.endswith(".log"):
                try:
                    os.remove(os.path.join(folder, name))
                except OSError:
                    pass
        if folder != directory and not os.listdir(folder):
            try:
                os.rmdir(folder)
            except OSError:
                pass


def run_row(row, tests, source, options):
    directory = os.path.join(BUILD_ROOT, str(row["id"]))
    if not os.path.isfile(os.path.join(source, row["file"])):
        return row, "line-gone", 0.0, f"{row['file']} is gone"

    # A folder that cannot be cleared fails the row rather than mixing two runs
    shutil.rmtree(directory, ignore_errors=True)
    if os.path.exists(directory):
        return row, "error", 0.0, f"{directory} could not be removed"
    for folder in COPIED:
        shutil.copytree(os.path.join(source, folder), os.path.join(directory, folder),
                        symlinks=True)

    # An equivalence proof reads the unchanged file from gold/
    os.makedirs(os.path.dirname(os.path.join(directory, "gold", row["file"])))
    shutil.copyfile(os.path.join(source, row["file"]),
                    os.path.join(directory, "gold", row["file"]))
    try:
        number = apply(row, directory)
    except ValueError as error:
        return row, "line-gone", 0.0, str(error)
    if row["status"] == "equivalent":
        outcome, seconds, log = prove(row, directory, options)
    else:
        outcome, seconds, log = build_and_run(tests[row["test"]], directory,
                                              os.path.join(directory, "obj"), options)
        outcome = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    if number != int(row["line"]):
        log = f"line moved to {number}; {log}"

    # Each row build takes about 200 MB, which the whole set cannot keep
    if outcome in ("killed", "proved"):
        prune(directory)
    return row, outcome, seconds, log


def run(options):
    header, rows = read_table(options.table)
    ci_list = os.path.join(os.path.dirname(options.table), "ci_units.txt")
    with open(ci_list) as handle:
        ci_units = {word for line in handle for word in line.split("#", 1)[0].split()}
    # A revision is run from an exported copy, so edits in progress stay out
    source = "."
    if options.revision:
        source = os.path.join(BUILD_ROOT, "source")
        shutil.rmtree(source, ignore_errors=True)
        os.makedirs(source)
        archive = subprocess.run(["git", "archive", options.revision, *COPIED],
                                 check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", source], input=archive, check=True)
    here = os.getcwd()
    os.chdir(source)
    # Rows run at the proof and small sizes, never the full-size unit builds
    tests = {test.name: test for test in run_tests.unit_tests(False) if test.build}
    os.chdir(here)
    chosen = [row for row in rows
              if (options.id is None or int(row["id"]) in options.id) and
              (options.unit is None or row["unit"] in options.unit) and
              (options.unit or options.id or row["unit"] in ci_units)]
    for row in rows:
        if row not in chosen and options.unit is None and options.id is None:
            print(f"not run     {row['id']:>3}  {row['unit']:<6} {row['file']}:{row['line']}"
                  f"  (unit not in {ci_list})")

    # A waived row is run only when asked for by its ID
    waived = [row for row in chosen if row["status"] == "waived" and options.id is None]
    for row in waived:
        print(f"waived      {row['id']:>3}  {row['unit']:<6} {row['file']}:{row['line']}  "
              f"(run it with --id {row['id']})")
    chosen = [row for row in chosen if row not in waived]

    # Rows share build/mutants/<id> between tables, so an ID held twice fails
    failures = 0
    held = {}
    folder = os.path.dirname(os.path.abspath(options.table))
    for name in sorted(os.listdir(folder)):
        if name.endswith(".tsv"):
            for other in read_table(os.path.join(folder, name))[1]:
                held.setdefault(other["id"], []).append(name)
    twice = sorted({row["id"] for row in chosen if len(held.get(row["id"], [])) > 1}, key=int)
    for number in twice:
        print(f"ERROR: row {number} is held {len(held[number])} times "
              f"({', '.join(held[number])})")
        failures += 1
    chosen = [row for row in chosen if row["id"] not in twice]

    missing = sorted({row["test"] for row in chosen if row["test"] not in tests})
    for name in missing:
        print(f"ERROR: no unit test named {name}")
        failures += 1
    chosen = [row for row in chosen if row["test"] in tests]

    # A kill counts only where the unmutated build of the same test passes
    names = sorted({row["test"] for row in chosen if row["status"] != "equivalent"})
    baseline = {}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        jobs = {pool.submit(build_and_run, tests[name], source,
                            os.path.join(BUILD_ROOT, "baseline", name), options): name
                for name in names}
        rows_of = {pool.submit(run_row, row, tests, source, options): row for row in chosen}
        jobs.update({future: None for future in rows_of})
        for future in concurrent.futures.as_completed(jobs):
            # An exception in a job is its outcome, so the other rows still run
            try:
                result = future.result()
            except Exception as error:  # pylint: disable=broad-except
                result = None
                message = error_text(error)
            if jobs[future]:
                outcome, seconds, log = result or ("error", 0.0, message)
                baseline[jobs[future]] = outcome
                if outcome == "passed":
                    prune(os.path.join(BUILD_ROOT, "baseline", jobs[future]))
                note = "" if outcome == "passed" else f" (log: {log})"
                print(f"baseline    {jobs[future]:<10} {outcome} ({seconds:.0f} s){note}")
                sys.stdout.flush()
                failures += outcome != "passed"
                continue
            row, outcome, seconds, log = result or (rows_of[future], "error", 0.0, message)
            results[row["id"]] = outcome
            note = f" ({log})" if outcome in ("killed", "proved") and \
                log.startswith("line moved") else ""
            if outcome not in ("killed", "proved"):
                note = f" (table: {row['status']}, log: {log})"
            print(f"{outcome:<11} {row['id']:>3}  {row['unit']:<6} {row['test']:<10} "
                  f"{row['file']}:{row['line']}  {row['operator']} ({seconds:.0f} s){note}")
            sys.stdout.flush()

    # A survivor that waits for its new test is listed as a known issue,
    # mutant_<id> with its reason, and fails no run. Only a survival is
    # excused, never a build error, time-out or missing baseline.
    issues = run_tests.known_issues()
    for row in chosen:
        if results[row["id"]] in ("killed", "survived") and baseline[row["test"]] != "passed":
            results[row["id"]] = "no-baseline"
        outcome = results[row["id"]]
        known = issues.get(f"mutant_{row['id']}")
        if known and outcome == "survived":
            print(f"KNOWN       {row['id']:>3}  survived: {known}")
            results[row["id"]] = "known"
            continue
        if known and outcome in ("killed", "proved"):
            print(f"UNEXPECTED  {row['id']:>3}  {outcome}, listed as known issue '{known}'; "
                  f"remove it from {run_tests.KNOWN_ISSUES}")
        accepted = outcome in ("killed", "proved") or (
            outcome == "survived" and row["status"] == "waived")
        failures += not accepted

    summary = {}
    for outcome in results.values():
        summary[outcome] = summary.get(outcome, 0) + 1
    if waived:
        summary["waived"] = len(waived)
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in
                                  sorted(summary.items())) +
          f", {len(rows) - len(results) - len(waived)} not run")
    if options.record:
        for row in rows:
            if row["id"] in results and row["status"] not in ("equivalent", "waived") and \
                    results[row["id"]] in ("killed", "survived"):
                row["status"] = results[row["id"]]
        write_table(options.table, header, rows)
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", default="dingwall-acl-mutants-1")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--revision", default="HEAD", help="commit whose lines are drawn")
    drawing.add_argument("--add", type=int, default=0, help="append rows to the table")
    drawing.add_argument("--kind", choices=["control", "datapath"], default="datapath")
    drawing.add_argument("--unit", action="append", help="draw from these units only")
    drawing.add_argument("--since", help="draw only lines new or changed since this commit")
    running = commands.add_parser("run")
    running.add_argument("--unit", action="append")
    running.add_argument("--id", type=int, action="append")
    running.add_argument("-j", "--jobs", type=int, default=2)
    running.add_argument("--build-timeout", type=int, default=1800)
    running.add_argument("--run-timeout", type=int, default=1200)
    running.add_argument("--proof-timeout", type=int, default=600)
    running.add_argument("--record", action="store_true", help="write outcomes to the table")
    running.add_argument("--revision", help="run a commit instead of the working tree")
    for command in (drawing, running):
        command.add_argument("--table", default="dv/mutants/mutants.tsv")
    options = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    os.makedirs(os.path.join(BUILD_ROOT, "draw"), exist_ok=True)

    # Rows of one test share the run-time library and unchanged model files
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ["CCACHE_DIR"] = os.path.abspath(CCACHE_DIR)
    return draw(options) if options.command == "draw" else run(options)


if __name__ == "__main__":
    sys.exit(main())
