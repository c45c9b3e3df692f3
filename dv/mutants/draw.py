#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# draw.py : draws mutant lines with shuf and picks their faults
# ---------------------------------------------------------------------------
"""Draw one-line RTL faults into dv/mutants/mutants.tsv.

Candidate lines are listed per unit and per class, shuffled by GNU shuf with a
random source made from a named seed, and the first lines of each list are
taken. Each drawn line gets one fault from the operator list below, chosen by
a hash of the seed name, the file and the line number among the operators
that apply to the line.

The first draw writes the table. A later draw needs --append and a new seed
name; it skips lines already in the table and only adds rows.
"""
import argparse
import glob
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# ---------------------------------------------------------------------------
# Units, their RTL and their share of the 30 rows (control, datapath)
# ---------------------------------------------------------------------------
UNITS = {
    "registers": (["rtl/sk_regs*.v"], 2, 2),
    "sequencer": (["rtl/sk_seq*.v"], 3, 2),
    "dma": (["rtl/sk_dma*.v", "rtl/sk_fifo.v"], 2, 3),
    "scratchpads": (["rtl/sk_spad*.v", "rtl/sk_secded_*.v", "rtl/sk_ram_*.v"], 2, 2),
    "transform": (["rtl/sk_xform*.v"], 2, 2),
    "cluster": (["rtl/sk_cluster.v", "rtl/sk_array.v", "rtl/sk_pe.v", "rtl/sk_acc_stage.v"], 2, 2),
    "output": (["rtl/sk_out*.v", "rtl/sk_requant.v"], 2, 2),
    "sparse": (["rtl/sk_sparse_dec*.v", "rtl/sk_sparse_walk.v", "rtl/sk_spad_sparse.v",
                "rtl/sk_spad.v@g_sparse", "rtl/sk_spad.v@g_own_addr", "rtl/sk_cluster.v@g_sparse"],
               3, 3),
}

# A pattern ending in @<label> takes only the lines inside the file's
# generate blocks of that label, so the sparse unit draws from the sparse
# branches of the shared scratchpad and cluster files.

# Macros defined in the simulated build; code under any other `ifdef is skipped
DEFINES = set()

# ---------------------------------------------------------------------------
# Classification
# ---------------------------------------------------------------------------
# A line is control when it only tests an if condition, or when a signal it
# assigns is declared one bit wide or has one of these words as a part of its
# name (parts split at underscores and digits). Every other line is datapath.
CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "done", "start", "stop", "go", "take",
    "fire", "en", "enable", "count", "cnt", "counter", "ptr", "last", "first",
    "full", "empty", "pending", "req", "ack", "abort", "halt", "run", "idle",
    "accept", "flush", "retry", "commit", "retire", "push", "pop", "credit",
    "grant", "drop", "trigger", "active", "load", "swap", "wen", "ren",
    "timeout", "expire",
}

# ---------------------------------------------------------------------------
# Operators, in their fixed order
# ---------------------------------------------------------------------------
OPERATORS = [
    ("invert_if", "invert an if condition: if (c) becomes if (!(c))"),
    ("swap_logical", "swap && and ||"),
    ("swap_bitwise", "swap binary & and |"),
    ("swap_arith", "swap binary + and -"),
    ("shift_compare", "move a comparison by one: < and <=, > and >= swap"),
    ("const_off_by_one", "add one to a literal (subtract one where it would overflow)"),
    ("drop_term", "drop the last term of the lowest-precedence &, |, ^, &&, ||, + or - chain"),
    ("swap_arms", "swap the two arms of a ?: select"),
    ("drop_not", "remove one ~ or ! from an operand"),
    ("neighbour_bit", "a constant bit select x[k] reads bit k xor 1 instead"),
    ("stuck_0", "the assigned value is stuck at 0 (only where no operator above applies)"),
    ("stuck_1", "the assigned value is stuck at all ones, ~0 (likewise)"),
]
OPERATOR_NAMES = [name for name, _ in OPERATORS]

SKIP_START = re.compile(
    r"^(input|output|inout|reg|integer|genvar|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|endtask|for|while|case|casez|endcase|generate|endgenerate|"
    r"begin|end|initial)\b|^[`.)$]")
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
NUMBER = re.compile(r"(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_xXzZ]+)|\b\d+\b")


# ---------------------------------------------------------------------------
# Line parsing
# ---------------------------------------------------------------------------
def strip_comments(lines):
    """Code part of every line, with comments and inactive `ifdef code blanked."""
    out = []
    in_block = False
    active = [True]
    for text in lines:
        code = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            elif text.startswith("//", i):
                break
            else:
                code += text[i]
                i += 1
        word = code.strip().split()
        if word and word[0] in ("`ifdef", "`ifndef"):
            defined = len(word) > 1 and word[1] in DEFINES
            active.append(active[-1] and (defined if word[0] == "`ifdef" else not defined))
            code = ""
        elif word and word[0] == "`else":
            parent = active[-2] if len(active) > 1 else True
            active[-1] = parent and not active[-1]
            code = ""
        elif word and word[0] == "`endif":
            if len(active) > 1:
                active.pop()
            code = ""
        if not active[-1]:
            code = ""
        out.append(code.rstrip())
    return out


def matching(code, start, open_char, close_char):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == open_char:
            depth += 1
        elif code[i] == close_char:
            depth -= 1
            if depth == 0:
                return i
    return -1


def protected_spans(code):
    """Character spans whose operators and literals are never mutated:
    bit and part selects, and replication counts."""
    spans = []
    i = 0
    while i < len(code):
        if code[i] == "[":
            end = matching(code, i, "[", "]")
            if end < 0:
                end = len(code) - 1
            spans.append((i, end + 1))
            i = end + 1
            continue
        if code[i] == "{":
            depth = 0
            for j in range(i + 1, len(code)):
                c = code[j]
                if c in "([":
                    depth += 1
                elif c in ")]":
                    depth -= 1
                elif depth == 0 and c in ",}":
                    break
                elif depth == 0 and c == "{":
                    spans.append((i + 1, j))
                    break
        i += 1
    return spans


def in_spans(pos, spans):
    return any(a <= pos < b for a, b in spans)


LHS = re.compile(r"^(\s*)((?:[A-Za-z_]\w*\s*:\s*)?)"
                 r"(\{[^}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)\s*(<=|=)(?!=)\s*")


def parse_line(code):
    """Regions of a logic line: condition and right-hand side, as spans, plus
    the assigned signal names. None when the line holds no logic."""
    stripped = code.strip()
    if not stripped or "_unused" in stripped:
        return None
    if SKIP_START.match(stripped) and not re.match(r"^end\s+else\b", stripped):
        return None
    prefix = re.match(r"^\s*(?:end\s+)?(?:else\b\s*)?", code)
    pos = prefix.end()
    has_else = "else" in code[:pos]
    cond = None
    m = re.match(r"if\s*\(", code[pos:])
    if m:
        open_at = pos + m.end() - 1
        close_at = matching(code, open_at, "(", ")")
        if close_at < 0:
            return None
        cond = (open_at + 1, close_at)
        pos = close_at + 1
    rest = code[pos:]
    lhs = None
    decl = re.match(r"^(\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?))"
                    r"([A-Za-z_]\w*(?:\s*\[[^\]]*\])*)\s*=(?!=)\s*", rest)
    if decl and cond is None and not has_else:
        lhs = decl.group(2)
        start = pos + decl.end()
    else:
        m2 = LHS.match(rest)
        if m2:
            lhs = m2.group(3)
            start = pos + m2.end()
    if cond is not None and re.fullmatch(r"\s*rst\s*", code[cond[0]:cond[1]]):
        # a reset branch is not mutated, only what it assigns
        if lhs is None:
            return None
        cond = None
    if lhs is not None:
        if not code.endswith(";") or lhs in ("assign", "wire"):
            return None
        rhs = (start, len(code) - 1)
        if not code[rhs[0]:rhs[1]].strip():
            return None
        targets = IDENT.findall(re.sub(r"\[[^\]]*\]", "", lhs))
        return {"cond": cond, "rhs": rhs, "targets": targets}
    if cond is not None and rest.strip() in ("", "begin"):
        return {"cond": cond, "rhs": None, "targets": []}
    return None


def name_parts(name):
    name = re.sub(r"_(reg|next)$", "", name.lower())
    return [p for p in re.split(r"[_0-9]+", name) if p]


def one_bit_signals(codes):
    """Names declared without a packed range (wire, reg, ports) in a file."""
    names = set()
    text = " ".join(codes)
    for m in re.finditer(r"\b(?:input|output|inout)?\s*\b(wire|reg)\b\s*(signed\s+)?"
                         r"(\[[^\]]*\])?\s*([^;=()]*)", text):
        if m.group(3):
            continue
        for item in m.group(4).split(","):
            item = item.strip()
            if re.fullmatch(r"[A-Za-z_]\w*", item):
                names.add(item)
    return names


def classify(parsed, one_bit):
    if parsed["rhs"] is None:
        return "control"
    for target in parsed["targets"]:
        if target in one_bit:
            return "control"
        if any(part in CONTROL_WORDS for part in name_parts(target)):
            return "control"
    return "datapath"


# ---------------------------------------------------------------------------
# Operator sites
# ---------------------------------------------------------------------------
def operand_end_before(code, pos):
    j = pos - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return j >= 0 and (code[j].isalnum() or code[j] in "_)]}'")


def region_list(parsed):
    return [r for r in (parsed["cond"], parsed["rhs"]) if r is not None]


def binary_sites(code, parsed, ops):
    """Positions of binary operators from ops inside the regions."""
    spans = protected_spans(code)
    sites = []
    for a, b in region_list(parsed):
        i = a
        while i < b:
            found = None
            for op in sorted(ops, key=len, reverse=True):
                if code.startswith(op, i):
                    found = op
                    break
            if found is None:
                i += 1
                continue
            before = code[i - 1] if i > 0 else ""
            after = code[i + len(found)] if i + len(found) < len(code) else ""
            ok = not in_spans(i, spans) and operand_end_before(code, i)
            if found in ("&", "|"):
                ok = ok and before not in "&|~^" and after not in "&|~^"
            if found in ("+", "-"):
                ok = ok and after not in ":" and before not in "+-"
            if found in ("<", ">"):
                ok = ok and after not in "<>=" and before not in "<>="
            if found in ("<=", ">="):
                ok = ok and before not in "<>=!"
            if ok:
                sites.append((i, found))
            i += len(found)
    return sites


def depth0_operators(code, a, b, spans):
    """Binary operators at parenthesis depth 0 of code[a:b], outside spans."""
    ops = []
    depth = 0
    i = a
    while i < b:
        c = code[i]
        if c in "([{":
            depth += 1
            i += 1
            continue
        if c in ")]}":
            depth -= 1
            i += 1
            continue
        if depth == 0 and not in_spans(i, spans):
            for op in ("&&", "||", "==", "!=", "<=", ">=", "&", "|", "^", "+", "-", "?", ":",
                       "<", ">"):
                if code.startswith(op, i):
                    nxt = code[i + len(op)] if i + len(op) < len(code) else ""
                    if op in ("&", "|", "^") and nxt in "&|~^":
                        break
                    if op in ("?", ":") or operand_end_before(code, i):
                        ops.append((i, op))
                    i += len(op) - 1
                    break
        i += 1
    return ops


PRECEDENCE = [("||",), ("&&",), ("|",), ("^",), ("&",), ("+", "-")]


def drop_term_sites(code, parsed):
    spans = protected_spans(code)
    sites = []
    for a, b in region_list(parsed):
        ops = depth0_operators(code, a, b, spans)
        if any(op in ("?", ":") for _, op in ops):
            continue
        for level in PRECEDENCE:
            chain = [(i, op) for i, op in ops if op in level]
            if chain:
                # drop the last term together with the operator before it
                last_at, last_op = chain[-1]
                sites.append(((last_at, b), last_op))
                break
            if any(op in ("==", "!=", "<", "<=", ">", ">=") for _, op in ops):
                break
    return sites


def arms_sites(code, parsed):
    if parsed["rhs"] is None:
        return []
    a, b = parsed["rhs"]
    spans = protected_spans(code)
    ops = depth0_operators(code, a, b, spans)
    q = [i for i, op in ops if op == "?"]
    c = [i for i, op in ops if op == ":"]
    if len(q) == 1 and len(c) == 1 and q[0] < c[0]:
        return [((q[0], c[0], b), "?:")]
    return []


def not_sites(code, parsed):
    sites = []
    spans = protected_spans(code)
    for a, b in region_list(parsed):
        for i in range(a, b):
            if code[i] in "~!" and not in_spans(i, spans):
                nxt = code[i + 1] if i + 1 < len(code) else ""
                if nxt in "=&|^":
                    continue
                sites.append((i, code[i]))
    return sites


def literal_sites(code, parsed):
    sites = []
    spans = protected_spans(code)
    for a, b in region_list(parsed):
        for m in NUMBER.finditer(code, a, b):
            if in_spans(m.start(), spans):
                continue
            if m.start() > 0 and (code[m.start() - 1].isalnum() or code[m.start() - 1] == "_"):
                continue
            text = m.group(0)
            new = bump_literal(text)
            if new and new != text:
                sites.append(((m.start(), m.end()), new))
    return sites


def bump_literal(text):
    m = re.fullmatch(r"(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", text)
    if m:
        width = int(m.group(1)) if m.group(1) else 32
        base = {"b": 2, "d": 10, "h": 16}[m.group(3).lower()]
        value = int(m.group(4).replace("_", ""), base)
        new = value + 1 if value + 1 < (1 << width) else value - 1
        if base == 2:
            digits = format(new, "b").zfill(len(m.group(4).replace("_", "")))
        elif base == 16:
            digits = format(new, "x")
        else:
            digits = str(new)
        return f"{m.group(1) or ''}'{m.group(2)}{m.group(3)}{digits}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def bit_sites(code, parsed):
    sites = []
    for a, b in region_list(parsed):
        for m in re.finditer(r"([A-Za-z_]\w*)\[(\d+)\]", code[a:b]):
            k = int(m.group(2))
            start = a + m.start(2)
            sites.append(((start, start + len(m.group(2))), str(k ^ 1)))
    return sites


def is_constant(text, ones):
    text = text.strip()
    m = re.fullmatch(r"(\d+)?'[bBdDhH]([0-9a-fA-F_]+)", text)
    if m:
        value = int(m.group(2).replace("_", ""), 16 if "h" in text.lower() else
                    2 if "b" in text.lower() else 10)
        width = int(m.group(1)) if m.group(1) else 32
        return value == ((1 << width) - 1 if ones else 0)
    m = re.fullmatch(r"\{[^{}]*\{1'b([01])\}\}", text)
    if m:
        return m.group(1) == ("1" if ones else "0")
    return text == ("~0" if ones else "0")


def sites_for(code, parsed):
    """Every (operator, site) that applies to the line, in operator order."""
    result = {}
    if parsed["cond"] is not None:
        result["invert_if"] = [(parsed["cond"], None)]
    result["swap_logical"] = binary_sites(code, parsed, ["&&", "||"])
    result["swap_bitwise"] = binary_sites(code, parsed, ["&", "|"])
    result["swap_arith"] = binary_sites(code, parsed, ["+", "-"])
    result["shift_compare"] = binary_sites(code, parsed, ["<=", ">=", "<", ">"])
    result["const_off_by_one"] = literal_sites(code, parsed)
    result["drop_term"] = drop_term_sites(code, parsed)
    result["swap_arms"] = arms_sites(code, parsed)
    result["drop_not"] = not_sites(code, parsed)
    result["neighbour_bit"] = bit_sites(code, parsed)
    if parsed["rhs"] is not None:
        rhs_text = code[parsed["rhs"][0]:parsed["rhs"][1]]
        if not is_constant(rhs_text, ones=False):
            result["stuck_0"] = [(parsed["rhs"], "0")]
        if not is_constant(rhs_text, ones=True):
            result["stuck_1"] = [(parsed["rhs"], "~0")]
    found = [(name, result[name]) for name in OPERATOR_NAMES if result.get(name)]
    others = [item for item in found if not item[0].startswith("stuck_")]
    return others or found


def apply(code, operator, site):
    where, what = site
    if operator == "invert_if":
        a, b = where
        return code[:a] + "!(" + code[a:b] + ")" + code[b:]
    if operator in ("swap_logical", "swap_bitwise", "swap_arith", "shift_compare"):
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&", "+": "-", "-": "+",
                "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return code[:where] + swap[what] + code[where + len(what):]
    if operator in ("const_off_by_one", "neighbour_bit"):
        a, b = where
        return code[:a] + what + code[b:]
    if operator == "drop_term":
        a, b = where
        return code[:a].rstrip() + code[b:]
    if operator == "swap_arms":
        q, c, b = where
        first = code[q + 1:c].strip()
        second = code[c + 1:b].strip()
        return code[:q + 1] + " " + second + " : " + first + code[b:]
    if operator == "drop_not":
        return code[:where] + code[where + 1:]
    if operator in ("stuck_0", "stuck_1"):
        a, b = where
        return code[:a] + what + code[b:]
    raise ValueError(operator)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
def default_test(unit, path):
    """The test that should catch a fault in the file, by the file's job."""
    name = os.path.basename(path)
    if unit == "sparse":
        return "top:sparse_random"
    if unit == "transform":
        return "unit:xform"
    if unit == "cluster":
        return "unit:cluster"
    if name.startswith("sk_secded_"):
        return "unit:secded"
    if name == "sk_regs_check.v":
        return "top:desc_errors"
    if name == "sk_regs_axil.v":
        return "top:regs_reset"
    return "top:dense_random"


# ---------------------------------------------------------------------------
# Candidates and the draw
# ---------------------------------------------------------------------------
def unit_files(unit):
    """(path, label) of the unit's files; label None takes the whole file."""
    files = []
    for pattern in UNITS[unit][0]:
        path, _, label = pattern.partition("@")
        files += [(os.path.relpath(f, ROOT), label or None)
                  for f in sorted(glob.glob(str(ROOT / path)))]
    return files


def block_lines(codes, label):
    """Line numbers inside every begin : <label> ... end block."""
    opening = re.compile(r"\bbegin\s*:\s*" + re.escape(label) + r"\b")
    lines = set()
    depth = 0
    for number, code in enumerate(codes, start=1):
        if depth == 0:
            match = opening.search(code)
            if not match:
                continue
            code = code[match.start():]
        lines.add(number)
        for word in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if word == "begin" else -1
            if depth == 0:
                break
    return lines


def candidates(unit):
    """(path, line number, line text, parsed, class) of every logic line."""
    out = []
    for path, label in unit_files(unit):
        lines = (ROOT / path).read_text().splitlines()
        codes = strip_comments(lines)
        one_bit = one_bit_signals(codes)
        constant = constant_function_lines(codes)
        inside = block_lines(codes, label) if label else None
        for number, (text, code) in enumerate(zip(lines, codes), start=1):
            if not code.strip() or number in constant:
                continue
            if inside is not None and number not in inside:
                continue
            parsed = parse_line(code)
            if parsed is None or not sites_for(code, parsed):
                continue
            out.append((path, number, text, parsed, classify(parsed, one_bit)))
    return out


def constant_function_lines(codes):
    """Line numbers inside functions that a parameter or localparam calls.
    Such a function is evaluated at elaboration, so its lines are widths and
    constants rather than logic."""
    in_params = " ".join(c for c in codes if re.match(r"^\s*(localparam|parameter)\b", c))
    lines = set()
    current = None
    for number, code in enumerate(codes, start=1):
        m = re.match(r"^\s*function\b.*?([A-Za-z_]\w*)\s*;", code)
        if m:
            current = m.group(1) if re.search(r"\b" + m.group(1) + r"\s*\(", in_params) else None
        if current:
            lines.add(number)
        if re.match(r"^\s*endfunction\b", code):
            current = None
    return lines


def random_source(seed_name, size=1 << 20):
    """Byte stream for shuf, expanded from the seed name by SHA-256."""
    handle = tempfile.NamedTemporaryFile(prefix="shuf-", suffix=".bin", delete=False)
    block = 0
    while block * 32 < size:
        handle.write(hashlib.sha256(f"{seed_name}:{block}".encode()).digest())
        block += 1
    handle.close()
    return handle.name


def shuf_pick(keys, count, source):
    if count <= 0 or not keys:
        return []
    proc = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                          input="\n".join(keys) + "\n", stdout=subprocess.PIPE, text=True,
                          check=True)
    return proc.stdout.split()


def digest(*parts):
    return int(hashlib.sha256(":".join(str(p) for p in parts).encode()).hexdigest(), 16)


def make_row(seed_name, unit, kind, path, number, text, parsed):
    code = strip_comments([text])[0]
    ops = sites_for(code, parsed)
    h = digest(seed_name, path, number)
    operator, sites = ops[h % len(ops)]
    site = sites[(h // len(ops)) % len(sites)]
    new_code = apply(code, operator, site)
    comment = text[len(code):] if text.startswith(code) else ""
    return {
        "unit": unit,
        "class": kind,
        "file": path,
        "line": str(number),
        "operator": operator,
        "test": default_test(unit, path),
        "old": text.strip(),
        "new": (new_code + comment).strip(),
        "note": "-",
    }


COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "old", "new", "note"]


def read_table(path):
    header, rows = [], []
    if not path.exists():
        return header, rows
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def rtl_state():
    """Commit of the RTL that was drawn from, as git sees the tree."""
    try:
        commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, text=True,
                                stdout=subprocess.PIPE, stderr=subprocess.DEVNULL,
                                check=True).stdout.strip()
        clean = subprocess.run(["git", "diff", "--quiet", "HEAD", "--", "rtl"], cwd=ROOT,
                               stderr=subprocess.DEVNULL).returncode == 0
    except (OSError, subprocess.CalledProcessError):
        return "an RTL tree outside git"
    return f"the RTL of commit {commit}" + ("" if clean else " with uncommitted changes")


def header_lines(seed_name):
    shuf_version = subprocess.run(["shuf", "--version"], stdout=subprocess.PIPE,
                                  text=True).stdout.splitlines()[0]
    lines = [
        "# Mutant table of Skoll-CNN. These are deliberate test bugs: every row is a",
        "# one-line fault that dv/mutants/run.py applies to a copy of the RTL, never to",
        "# rtl/ itself, to show that the named test catches it. A row leaves the table",
        "# only if its mutant does not build or its line is gone; later draws only add",
        "# rows.",
        "#",
        "# Units: seven (registers, sequencer, dma, scratchpads, transform, cluster,",
        "# output). The sparse weight decoder is not built yet and has no rows.",
        "# Classes and operators are those of dv/mutants/draw.py. Tests are",
        "# unit:<name> (dv/unit testbench) or top:<test> (top-level testbench, every",
        "# seed that dv/run_tests.py names for the test). The note is - or, for a",
        "# survivor, equivalent: with the proof that was run, or waived: with the",
        "# reason (at most two rows). draw.py proposes each test from the file's job;",
        "# a row whose line does another job names the test for that job.",
        f"# Draw: seed {seed_name} on {rtl_state()}, {shuf_version},",
        f"# python3 dv/mutants/draw.py --seed {seed_name}",
    ]
    return lines


def write_table(path, header, rows):
    with open(path, "w") as handle:
        for line in header:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True, help="seed name, a readable word")
    parser.add_argument("--append", action="store_true", help="add rows to the table")
    parser.add_argument("--quota", action="append", default=[],
                        help="unit:control:datapath rows for this draw (default: the units' shares)")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--list", action="store_true", help="print candidate counts and stop")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    header, rows = read_table(table)
    if rows and not args.append and not args.list:
        sys.exit(f"{table} has rows; a later draw needs --append and a new seed name")
    if args.append and not args.list and any(args.seed in line.split() for line in header):
        sys.exit(f"seed {args.seed} was drawn before; choose a new name")

    quotas = {unit: (spec[1], spec[2]) for unit, spec in UNITS.items()}
    if args.quota:
        quotas = {}
        for item in args.quota:
            unit, control, datapath = item.split(":")
            quotas[unit] = (int(control), int(datapath))

    taken = {(row["file"], row["old"]) for row in rows}
    source = random_source(args.seed)
    new_rows = []
    try:
        for unit, (n_control, n_datapath) in quotas.items():
            found = candidates(unit)
            if args.list:
                n_c = sum(1 for c in found if c[4] == "control")
                print(f"{unit:12s} control {n_c:4d} datapath {len(found) - n_c:4d}")
                continue
            for kind, count in (("control", n_control), ("datapath", n_datapath)):
                pool = {f"{path}:{number}": (path, number, text, parsed)
                        for path, number, text, parsed, k in found
                        if k == kind and (path, text.strip()) not in taken}
                for key in shuf_pick(sorted(pool), count, source):
                    path, number, text, parsed = pool[key]
                    new_rows.append(make_row(args.seed, unit, kind, path, number, text, parsed))
    finally:
        os.unlink(source)
    if args.list:
        return 0

    # Ids continue after the highest one, so a row that left is never reused
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for offset, row in enumerate(new_rows):
        row["id"] = f"m{first + offset:02d}"
    if not header:
        header = header_lines(args.seed)
    else:
        header.append(f"# Draw: seed {args.seed} on {rtl_state()},")
        header.append(f"# python3 dv/mutants/draw.py --seed {args.seed} --append " +
                      " ".join(f"--quota {q}" for q in args.quota))
    write_table(table, header, rows + new_rows)
    print(f"{len(new_rows)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
