#!/usr/bin/env python3
"""Draw mutant lines from the unit RTL with shuf and write the mutant table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
RTL = REPO / "rtl"
TABLE = HERE / "mutants.csv"
RANDOM_SOURCE = HERE / "random_source.bin"
RANDOM_SEED = b"cps_engine mutant draw"
RANDOM_BYTES = 65536

BANNER = ("# Deliberate test bugs. Each row is a one-line fault that run.py plants in a copy of rtl/ "
          "to show that the named test fails; none of them is ever applied to the design.")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "result", "note"]

PKT = "dv/unit/pkt/test_pkt.py::test_pkt"
INFRA = "dv/unit/pkt/test_pkt.py::test_pkt_infra"

# Unit groups, each with its files and the test that builds them. Generate
# blocks named in the last field are not built by that test and are skipped.
# In a file marked datapath only framing flags and conditions count as control.
UNITS = {
    "pkt": [
        ("txb/*.sv", PKT, ()),
        ("rxp/*.sv", PKT, ()),
        ("common/cps_fifo.sv", PKT, ()),
        ("common/cps_skid.sv", PKT, ()),
        ("common/cps_rr_arb.sv", PKT, ()),
        ("common/cps_crc32_512.sv", INFRA, ("datapath",)),
        ("common/cps_ram_sp.sv", INFRA, ("g_flops",)),
        ("common/cps_ram_1r1w.sv", INFRA, ("g_flops",)),
    ],
    "dbc": [("dbc/*.sv", "dv/unit/dbc/test_dbc.py::test_dbc", ())],
    "ctx": [
        ("ctx/*.sv", "dv/unit/ctx/test_ctx.py::test_ctx", ()),
        ("cqe/*.sv", "dv/unit/ctx/test_cqe.py::test_cqe", ()),
    ],
    "sch": [
        ("sch/*.sv", "dv/unit/sch/test_sch.py::test_sch", ()),
        ("rqc/*.sv", "dv/unit/sch/test_sch.py::test_rqc", ()),
    ],
    "rsp": [("rsp/*.sv", "dv/unit/rsp/test_rsp.py::test_rsp", ())],
    "dma": [
        ("dma/*.sv", "dv/unit/dma/test_dma.py::test_dma", ()),
        ("mtt/*.sv", "dv/unit/dma/test_dma.py::test_dma", ()),
    ],
}

# Five mutants a unit, three on control lines in every other unit, so the
# thirty split evenly between control and datapath.
SHARES = {
    "pkt": (3, 2),
    "dbc": (2, 3),
    "ctx": (3, 2),
    "sch": (2, 3),
    "rsp": (3, 2),
    "dma": (2, 3),
}

CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "st", "en", "enable", "we", "re", "ce", "busy",
    "full", "empty", "count", "cnt", "credit", "credits", "ptr", "fire", "done", "last",
    "first", "hold", "stall", "pending", "pend", "grant", "gnt", "sel", "pick", "allow", "ok",
    "bad", "err", "error", "hit", "miss", "match", "wait", "start", "stop", "claim", "kill",
    "drop", "retry", "timeout", "timer", "push", "pop", "advance", "alive", "lock", "locked",
    "free", "avail", "space", "phase", "active", "idle", "flush", "take", "taken", "need",
    "inflight", "outstanding", "head", "tail", "accept", "go", "stale", "dirty", "evict",
    "room", "throttle", "block", "blocked", "turn", "toggle", "armed", "fence", "flight", "issue",
}
FRAMING_WORDS = {"valid", "ready", "first", "last", "en"}

KEYWORDS = {
    "assign", "if", "else", "case", "casez", "casex", "unique", "unique0", "priority", "begin",
    "end", "endcase", "for", "foreach", "while", "return", "default", "always", "always_ff",
    "always_comb", "always_latch", "initial", "final", "function", "endfunction", "task",
    "endtask", "module", "endmodule", "generate", "endgenerate", "import", "export",
}
DECL_START = re.compile(
    r"^\s*(logic|bit|wire|reg|int|integer|shortint|longint|byte|genvar|localparam|parameter|"
    r"typedef|input|output|inout|var|const|automatic|static|struct|enum|type|string|real)\b")
USER_DECL = re.compile(
    r"^\s*(\w+)(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+(\s*\[[^\]]*\])*\s*)*;\s*$")
INSTANCE_START = re.compile(r"^\s*(\w+)\s*(#\s*\(|\w+\s*\()")
PROC_START = re.compile(r"^\s*(always_ff|always_comb|always_latch|always|initial|final)\b")
FUNC_START = re.compile(r"^\s*(function|task)\b")
FUNC_NAME = re.compile(r"^\s*function\s+(automatic\s+)?(.*?)\b(\w+)\s*\(")
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*rst_n\s*\)")
SKIP_TEXT = re.compile(r"\$(display|error|fatal|warning|info|write|finish|stop)|\bassert\b|\bcover\b")
NUMBER = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\b\d[\d_]*\b")

OPERATORS = [
    "invert_cond", "eq_neq", "rel_bound", "inc_dec", "logic_and_or", "bit_and_or", "drop_term",
    "const_flip", "drop_not", "add_sub", "xor_or", "shift_dir", "mux_swap",
]


# ---------------------------------------------------------------------------
# Source scanning
# ---------------------------------------------------------------------------

def strip_comments(lines):
    """Blank out comments, keeping every offset, so code and raw text align."""
    out = []
    in_block = False
    for raw in lines:
        code = list(raw)
        i = 0
        in_string = False
        while i < len(raw):
            if in_block:
                end = raw.find("*/", i)
                stop = len(raw) if end < 0 else end + 2
                for j in range(i, stop):
                    code[j] = " "
                in_block = end < 0
                i = stop
                continue
            two = raw[i:i + 2]
            if raw[i] == '"':
                in_string = not in_string
            elif not in_string and two == "//":
                for j in range(i, len(raw)):
                    code[j] = " "
                break
            elif not in_string and two == "/*":
                in_block = True
                continue
            i += 1
        out.append("".join(code))
    return out


def paren_delta(code):
    return code.count("(") - code.count(")")


def bracket_mask(code):
    """Per character, True where it sits inside square brackets."""
    depth = 0
    mask = []
    for ch in code:
        if ch == "[":
            depth += 1
        mask.append(depth > 0)
        if ch == "]":
            depth = max(0, depth - 1)
    return mask


def meaning_words(lhs):
    """The last two words of a name's meaning, past stage and direction suffixes."""
    name = re.sub(r"\[[^\]]*\]", "", lhs.lower()).split(".")[-1]
    words = [w for w in name.split("_") if w]
    while words and re.fullmatch(r"[ioqdn]|q\d+|s\d+|p\d+", words[-1]):
        words.pop()
    return set(words[-2:])


def runtime_functions(code_lines):
    """Functions called from logic, as opposed to only from parameter values."""
    names = {}
    for code in code_lines:
        match = FUNC_NAME.match(code)
        if match:
            names[match.group(3)] = False
    inside = False
    for code in code_lines:
        if FUNC_START.match(code):
            inside = True
            continue
        if re.match(r"^\s*(endfunction|endtask)\b", code):
            inside = False
            continue
        if inside or DECL_START.match(code):
            continue
        for name in names:
            if re.search(rf"\b{name}\s*\(", code):
                names[name] = True
    return {name for name, used in names.items() if used}


# A line is eligible when it belongs to a continuous assignment or to a
# statement in an always block or in a function that logic calls. We leave
# out comments, blank lines, declarations, module port lists, instance
# connections, generate and loop headers, preprocessor branches, reset tests,
# data reset values, assertions, and blocks the test does not build.
def scan(path, options):
    """Eligible lines of one file, each with its mutable span and class."""
    raw_lines = path.read_text().splitlines()
    words = FRAMING_WORDS if "datapath" in options else CONTROL_WORDS
    code_lines = strip_comments(raw_lines)
    live_functions = runtime_functions(code_lines)

    result = []
    preproc = 0
    mode = None          # header, instance
    depth = 0
    labels = []          # begin/end stack of generate and block labels
    proc_depth = None    # label depth at which the current always or function began
    func_live = False
    stmt = None          # statement still open from the line above

    for index, code in enumerate(code_lines):
        number = index + 1
        raw = raw_lines[index]
        text = code.strip()

        if re.match(r"^\s*`(ifdef|ifndef)\b", code):
            preproc += 1
            continue
        if re.match(r"^\s*`endif\b", code):
            preproc -= 1
            continue
        if preproc or text.startswith("`"):
            continue

        if mode in ("header", "instance"):
            depth += paren_delta(code)
            if depth <= 0 and re.search(r"\)\s*;\s*$", code):
                mode = None
            continue
        if re.match(r"^\s*module\b", code):
            mode = "header"
            depth = paren_delta(code)
            continue

        in_proc = proc_depth is not None
        first_word = re.match(r"^\s*(\w+)", code)
        first_word = first_word.group(1) if first_word else ""

        if not in_proc and first_word not in KEYWORDS and INSTANCE_START.match(code) \
                and not DECL_START.match(code) and not USER_DECL.match(code) \
                and "=" not in code:
            mode = "instance"
            depth = paren_delta(code)
            if depth <= 0 and re.search(r"\)\s*;\s*$", code):
                mode = None
            continue

        if not in_proc and (PROC_START.match(code) or FUNC_START.match(code)):
            proc_depth = len(labels)
            func_match = FUNC_NAME.match(code)
            func_live = bool(func_match and func_match.group(3) in live_functions) \
                or bool(PROC_START.match(code))
            if FUNC_START.match(code):
                continue

        skipped = any(label in options for label, _ in labels)
        in_reset = any(reset for _, reset in labels)
        in_function_body = in_proc and not func_live
        reset_test = bool(RESET_IF.match(code))

        # Statement recognition
        entry = None
        if stmt is not None:
            entry = dict(stmt, cont=True)
        elif skipped or in_function_body or SKIP_TEXT.search(code):
            entry = None
        elif DECL_START.match(code) or USER_DECL.match(code):
            entry = None
        elif not in_proc:
            if first_word == "assign":
                entry = assignment(code, "assign", words)
        else:
            entry = procedural(code, words)

        # Begin and end bookkeeping
        for token in re.finditer(r"\b(begin|end|endfunction|endtask)\b(\s*:\s*(\w+))?", code):
            word = token.group(1)
            if word == "begin":
                parent = labels[-1][1] if labels else False
                labels.append((token.group(3), parent or reset_test))
            elif word == "end":
                if labels:
                    labels.pop()
            if proc_depth is not None and (
                    (word in ("endfunction", "endtask"))
                    or (word == "end" and len(labels) == proc_depth)):
                proc_depth = None
                func_live = False

        if entry is None:
            continue
        # Reset tests and data reset values are left out: the first only
        # breaks everything, the second is masked by the valid bits.
        keep = not reset_test and not (in_reset and entry["class"] == "datapath")

        if entry.get("cont"):
            span = (len(code) - len(code.lstrip()), len(code.rstrip()))
        else:
            span = entry["span"]
        if keep and span[1] > span[0] and code[span[0]:span[1]].strip():
            result.append({
                "line": number, "raw": raw, "code": code, "span": span, "kind": entry["kind"],
                "lhs": entry.get("lhs", ""), "class": entry["class"], "cont": bool(entry.get("cont")),
            })

        # Statement continuation
        if entry["kind"] in ("if", "case"):
            open_parens = entry.get("open", 0) + (paren_delta(code) if entry.get("cont") else 0)
            if entry.get("cont"):
                stmt = None if open_parens <= 0 else dict(entry, open=open_parens)
            else:
                stmt = None if entry["open"] <= 0 else {k: v for k, v in entry.items() if k != "span"}
        else:
            stmt = None if code.rstrip().endswith(";") else {
                k: v for k, v in entry.items() if k not in ("span", "cont")}
        if stmt is not None:
            stmt.pop("cont", None)
    return result


def classify(lhs, rhs, words):
    """Comparisons, logical operators and one-bit constants make a control line."""
    if re.search(r"==|!=|(?<![<>=!])(<=|>=)|(?<![<>\-=])<(?![<=])|(?<![<>\-=])>(?![>=])", rhs):
        return "control"
    if re.search(r"&&|\|\||!(?!=)", rhs):
        return "control"
    if re.search(r"[\w)\]]\s*\^(?![~^])", rhs):
        return "datapath"
    if re.fullmatch(r"\s*1'b[01]\s*;?\s*", rhs):
        return "control"
    if meaning_words(lhs) & words:
        return "control"
    return "datapath"


def assignment(code, kind, words, offset=0):
    """An assignment that starts at offset: its left side and the right side's span."""
    body = code[offset:]
    if kind == "assign":
        match = re.match(r"(\s*assign\s+)(.+?)\s*(?<![<>=!])=(?!=)", body)
    else:
        match = re.match(r"(\s*)([\w.\[\]:+\-' ]+?)\s*(<=|(?<![<>=!])=(?!=))", body)
    if not match:
        return None
    lhs = match.group(2).strip()
    start = offset + match.end()
    end = len(code.rstrip())
    rhs = code[start:end]
    return {
        "kind": kind, "lhs": lhs, "span": (start, end), "class": classify(lhs, rhs, words),
    }


def condition_span(code, open_index):
    """Inside of the parenthesis group that opens at open_index, and what is still open."""
    level = 0
    for i in range(open_index, len(code)):
        if code[i] == "(":
            level += 1
        elif code[i] == ")":
            level -= 1
            if level == 0:
                return (open_index + 1, i), 0
    return (open_index + 1, len(code.rstrip())), level


def procedural(code, words):
    text = code.strip()
    if not text or re.match(r"^(end|begin|else|endcase|default\s*:\s*$|for\b|foreach\b|while\b)",
                            text) and not re.match(r"^end\s+else\s+if\b|^else\s+if\b", text):
        if not re.match(r"^default\s*:\s*\S", text):
            return None
    match = re.search(r"\b(if)\s*\(", code)
    if match and re.match(r"^\s*(end\s+)?(else\s+)?if\b", code):
        span, still_open = condition_span(code, code.index("(", match.start()))
        return {"kind": "if", "span": span, "class": "control", "open": still_open}
    match = re.match(r"^\s*(unique\s+|priority\s+|unique0\s+)?(case|casez|casex)\s*\(", code)
    if match:
        span, still_open = condition_span(code, code.index("(", match.start(2)))
        return {"kind": "case", "span": span, "class": "control", "open": still_open}
    match = re.match(r"^\s*return\b", code)
    if match:
        rhs = code[match.end():len(code.rstrip())]
        return {"kind": "return", "span": (match.end(), len(code.rstrip())),
                "class": classify("", rhs, words)}
    # Case item with a statement after the label
    match = re.match(r"^\s*([\w:,' ]+?)\s*:\s*(?=\w)", code)
    if match and not re.match(r"^\s*\w+\s*(<=|=)", code):
        return assignment(code, "item", words, match.end())
    return assignment(code, "proc", words)


# ---------------------------------------------------------------------------
# Operators. Each returns the new code line, or None where it does not apply.
# Only text inside the span and outside square brackets is changed.
# ---------------------------------------------------------------------------

def masked(code):
    """Code with number literals turned into identifier characters."""
    chars = list(code)
    for match in NUMBER.finditer(code):
        for i in range(match.start(), match.end()):
            chars[i] = "N"
    return "".join(chars)


def candidates(code, span, pattern, text=None):
    text = masked(code) if text is None else text
    brackets = bracket_mask(code)
    for match in re.finditer(pattern, text):
        if match.start() < span[0] or match.end() > span[1]:
            continue
        if any(brackets[match.start():match.end()]):
            continue
        yield match


def previous_char(code, index):
    before = code[:index].rstrip()
    return before[-1] if before else ""


def is_binary(code, index):
    return bool(re.match(r"[\w)\]'}]", previous_char(code, index)))


def op_invert_cond(code, span, row):
    if row["kind"] != "if" or row["cont"] or code[span[1]:span[1] + 1] != ")":
        return None
    return code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]


def op_eq_neq(code, span, row):
    for match in candidates(code, span, r"(?<![=!<>])(==|!=)(?!=)"):
        new = "!=" if match.group(1) == "==" else "=="
        return code[:match.start()] + new + code[match.end():]
    return None


def op_rel_bound(code, span, row):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for match in candidates(code, span, r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])"):
        return code[:match.start()] + swap[match.group(1)] + code[match.end():]
    return None


INC_DEC = r"(?<![+\-])([+\-])(\s*)(\d*'[bdhBDH]0*1|1)(?![\w'.])"


def op_inc_dec(code, span, row):
    for match in candidates(code, span, INC_DEC, text=code):
        if not is_binary(code, match.start()) or code[match.end():match.end() + 1] == ":":
            continue
        sign = "-" if match.group(1) == "+" else "+"
        return code[:match.start()] + sign + code[match.start() + 1:]
    return None


def op_logic_and_or(code, span, row):
    for match in candidates(code, span, r"&&|\|\|"):
        new = "||" if match.group(0) == "&&" else "&&"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_bit_and_or(code, span, row):
    for match in candidates(code, span, r"(?<![&|~^])(&|\|)(?![&|=])"):
        if not is_binary(code, match.start()):
            continue
        new = "|" if match.group(1) == "&" else "&"
        return code[:match.start()] + new + code[match.end():]
    return None


TERM = r"\s*[!~]?\s*(\(([^()]|\([^()]*\))*\)|[\w']+(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*)"


def op_drop_term(code, span, row):
    text = masked(code)
    for match in candidates(code, span, r"&&|(?<![&|~^])&(?![&=])", text):
        if match.group(0) == "&" and not is_binary(code, match.start()):
            continue
        term = re.match(TERM, code[match.end():])
        if not term:
            continue
        end = match.end() + term.end()
        after = code[end:].lstrip()[:1]
        if end > span[1] or (after and after not in ");&|?,"):
            continue
        start = match.start()
        while start > span[0] and code[start - 1] == " ":
            start -= 1
        return code[:start] + code[end:]
    return None


def op_const_flip(code, span, row):
    pattern = r"1'b[01](?![\w])|(?<![\w')])'[01](?![\w])"
    for match in candidates(code, span, pattern, text=code):
        old = match.group(0)
        new = old[:-1] + ("1" if old[-1] == "0" else "0")
        return code[:match.start()] + new + code[match.end():]
    return None


def op_drop_not(code, span, row):
    for match in candidates(code, span, r"!(?!=)|~(?![&|^])"):
        return code[:match.start()] + code[match.end():]
    return None


def op_add_sub(code, span, row):
    for match in candidates(code, span, r"(?<![+\-])([+\-])(?![+\-:=])"):
        if not is_binary(code, match.start()):
            continue
        if re.match(INC_DEC, code[match.start():]):
            continue
        new = "-" if match.group(1) == "+" else "+"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_xor_or(code, span, row):
    for match in candidates(code, span, r"(?<![~^])\^(?![~^])"):
        if not is_binary(code, match.start()):
            continue
        return code[:match.start()] + "|" + code[match.end():]
    return None


def op_shift_dir(code, span, row):
    for match in candidates(code, span, r"(?<![<>])(<<|>>)(?![<>=])"):
        new = ">>" if match.group(1) == "<<" else "<<"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_mux_swap(code, span, row):
    if row["cont"] or not code.rstrip().endswith(";"):
        return None
    part = code[span[0]:span[1]]
    if part.count("?") != 1 or "[" in part:
        return None
    question = span[0] + part.index("?")
    colon = code.find(":", question)
    if colon < 0 or colon >= span[1] or code.find(":", colon + 1, span[1]) >= 0:
        return None
    left = code[question + 1:colon]
    right_end = code.rstrip().rfind(";")
    right = code[colon + 1:right_end]
    if paren_delta(left) or paren_delta(right) or paren_delta(code[span[0]:question]):
        return None
    if left.strip() == right.strip():
        return None
    return (code[:question + 1] + " " + right.strip() + " :" + " " + left.strip() +
            code[right_end:])


OPERATOR_FUNCS = {name: globals()[f"op_{name}"] for name in OPERATORS}


def applicable(row):
    out = []
    for name in OPERATORS:
        new_code = OPERATOR_FUNCS[name](row["code"], row["span"], row)
        if new_code is not None and new_code != row["code"]:
            out.append((name, new_code))
    return out


def apply_to_raw(raw, code, new_code):
    """Carry a change made on the comment-free line over to the raw line."""
    prefix = 0
    while prefix < min(len(code), len(new_code)) and code[prefix] == new_code[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(code), len(new_code)) - prefix and \
            code[len(code) - 1 - suffix] == new_code[len(new_code) - 1 - suffix]:
        suffix += 1
    return raw[:prefix] + new_code[prefix:len(new_code) - suffix] + raw[len(code) - suffix:]


# ---------------------------------------------------------------------------
# Pools, draw and table
# ---------------------------------------------------------------------------

def unit_files(unit):
    for pattern, test, options in UNITS[unit]:
        for path in sorted(RTL.glob(pattern)):
            rel = path.relative_to(RTL).as_posix()
            if rel.endswith("_pkg.sv"):
                continue
            yield rel, test, options


def pools():
    """Per unit and class, the eligible lines as 'file:line' with their rows."""
    out = {}
    rows = {}
    for unit in UNITS:
        for rel, test, options in unit_files(unit):
            for row in scan(RTL / rel, options):
                if not applicable(row):
                    continue
                key = f"{rel}:{row['line']}"
                rows[key] = dict(row, unit=unit, file=rel, test=test)
                out.setdefault((unit, row["class"]), []).append(key)
    return out, rows


def make_random_source():
    data = b""
    counter = 0
    while len(data) < RANDOM_BYTES:
        data += hashlib.sha256(RANDOM_SEED + counter.to_bytes(8, "big")).digest()
        counter += 1
    RANDOM_SOURCE.write_bytes(data[:RANDOM_BYTES])


def shuf(keys, count):
    """count lines drawn from keys by shuf with the committed random source."""
    if count <= 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as pool:
        pool.write("\n".join(keys) + "\n")
        pool.flush()
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}", pool.name],
            check=True, capture_output=True, text=True).stdout
    return out.split()


def pick_operator(ops, row_id):
    """The operator for row row_id, from bytes of the random source past the shuf prefix."""
    data = RANDOM_SOURCE.read_bytes()
    offset = RANDOM_BYTES // 2 + 4 * row_id
    value = int.from_bytes(data[offset:offset + 4], "big")
    return ops[value % len(ops)]


def read_table(path=TABLE):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def removals(path=TABLE):
    """Comment lines that record the rows taken out, whose ids stay used."""
    if not path.exists():
        return []
    return [line.rstrip("\n") for line in path.open() if line.startswith("# row ")]


def write_table(rows, path=TABLE, removed=None):
    removed = removals(path) if removed is None else removed
    with open(path, "w", newline="") as handle:
        handle.write(BANNER + "\n")
        for line in removed:
            handle.write(line + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in COLUMNS})


def draw(requests, existing):
    """Rows for the requested (unit, class, count), skipping lines already in the table."""
    pool_map, rows = pools()
    taken = {(row["file"], row["old"]) for row in existing}
    used = [int(row["id"]) for row in existing]
    used += [int(re.match(r"# row (\d+)", line).group(1)) for line in removals()]
    next_id = max(used + [0]) + 1
    new_rows = []
    for unit, klass, count in requests:
        keys = [key for key in pool_map.get((unit, klass), [])
                if (rows[key]["file"], rows[key]["raw"].strip()) not in taken]
        if len(keys) < count:
            sys.exit(f"draw: {unit} has only {len(keys)} {klass} lines")
        for key in shuf(keys, count):
            row = rows[key]
            name, new_code = pick_operator(applicable(row), next_id)
            new_raw = apply_to_raw(row["raw"], row["code"], new_code)
            new_rows.append({
                "id": next_id, "unit": unit, "file": row["file"], "line": row["line"],
                "old": row["raw"].strip(), "new": new_raw.strip(), "operator": name,
                "class": klass, "test": row["test"], "result": "not run", "note": "",
            })
            next_id += 1
    return new_rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--make-source", action="store_true",
                        help="write the random source file from its fixed seed")
    parser.add_argument("--stats", action="store_true", help="print the pool sizes only")
    parser.add_argument("--add", nargs="+", metavar="UNIT:CLASS:COUNT",
                        help="a later draw, which appends rows to the table")
    parser.add_argument("--remove", nargs="+", type=int, metavar="ID",
                        help="take out rows whose line is gone or whose result is 'not built'")
    args = parser.parse_args()

    if args.make_source:
        make_random_source()
        return 0
    if args.stats:
        pool_map, _ = pools()
        for (unit, klass), keys in sorted(pool_map.items()):
            print(f"{unit:4} {klass:9} {len(keys)}")
        return 0
    if not RANDOM_SOURCE.exists():
        sys.exit(f"draw: {RANDOM_SOURCE.name} is missing; it is committed with the table")

    if args.remove:
        kept = []
        removed = removals()
        for row in read_table():
            if int(row["id"]) in args.remove:
                lines = [text.strip() for text in (RTL / row["file"]).read_text().splitlines()]
                if row["result"] == "not built":
                    why = "it does not build"
                elif row["old"] not in lines:
                    why = "its line is gone"
                else:
                    sys.exit(f"draw: row {row['id']} still has its line and builds; it stays")
                removed.append(f"# row {row['id']} removed, {why}: {row['file']}: {row['old']}")
                continue
            kept.append(row)
        write_table(kept, removed=removed)
        return 0

    if args.add:
        existing = read_table()
        requests = []
        for item in args.add:
            unit, klass, count = item.split(":")
            requests.append((unit, klass, int(count)))
        write_table(existing + draw(requests, existing))
        return 0

    if TABLE.exists():
        sys.exit("draw: the table exists; lines are drawn once, and later draws use --add")
    requests = []
    for unit, (control, datapath) in SHARES.items():
        requests += [(unit, "control", control), (unit, "datapath", datapath)]
    write_table(draw(requests, []))
    return 0


if __name__ == "__main__":
    sys.exit(main())
