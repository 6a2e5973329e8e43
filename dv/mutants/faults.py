#!/usr/bin/env python3
# ============================================================================
# faults.py : List mutable RTL lines and apply one fault
# ============================================================================
# usage: faults.py lines FILE...        (RTL text of the working tree)
#        faults.py fault ROW KIND OLD   (prints the new text)
import re
import sys

# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------

# Binary operators are matched with the spaces that Verible puts around them,
# so part selects such as [Width-1:0] and unary reductions never match.
NUM = r"(?:\d*'[bdh]1|1)(?![\w'])"

CONTROL_OPS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("lt_to_le", r" < ", " <= "),
    ("le_to_lt", r" <= ", " < "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("invert", None, None),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
]

DATAPATH_OPS = [
    ("plus_one_to_minus_one", r" \+ (?=" + NUM + ")", " - "),
    ("minus_one_to_plus_one", r" - (?=" + NUM + ")", " + "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("and_to_or", r" & ", " | "),
    ("or_to_and", r" \| ", " & "),
    ("index_shift", r"\[(\d+)\]", None),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
]

CONTROL_WORDS = {
    "valid", "ready", "fire", "en", "enable", "state", "busy", "hit", "grant",
    "gnt", "req", "ack", "stall", "full", "empty", "push", "pop", "start",
    "done", "drop", "kill", "match", "flush", "drain", "active", "pending",
    "err", "error", "idle", "stop", "clear", "load", "issue", "alloc",
    "release", "take", "accept", "wait", "ok", "go", "pready", "pslverr",
    "slverr", "first", "last", "room", "stale", "dup", "duplicate", "fail",
}

DECL = re.compile(
    r"^(logic|wire|reg|bit|int|integer|localparam|parameter|input|output|inout|"
    r"typedef|import|module|endmodule|function|endfunction|task|automatic|genvar|"
    r"for|case|unique|priority|default|return|generate|always|initial|end\b|"
    r"begin|else\b(?!\s+if)|`|\.|\)|\w+_[te]\b|\w+::)")


# ----------------------------------------------------------------------------
# Statement parsing
# ----------------------------------------------------------------------------

def balanced(text):
    depth = 0
    for ch in text:
        depth += ch in "([{"
        depth -= ch in ")]}"
        if depth < 0:
            return False
    return depth == 0


def condition_span(line):
    """Span of the condition inside an if line, or None."""
    m = re.match(r"^(end else if|else if|if) \(", line)
    if not m:
        return None
    depth = 0
    for i in range(m.end() - 1, len(line)):
        depth += line[i] == "("
        depth -= line[i] == ")"
        if depth == 0:
            return (m.end(), i)
    return None


def rhs_span(line):
    """Span of the right-hand side of an assignment line, or None."""
    if not line.endswith(";"):
        return None
    depth = 0
    i = len("assign ") if line.startswith("assign ") else 0
    while i < len(line):
        ch = line[i]
        depth += ch in "([{"
        depth -= ch in ")]}"
        if depth == 0:
            if line.startswith("<=", i):
                return (i + 2, len(line) - 1)
            if ch == "=" and line[i + 1] != "=" and line[i - 1] not in "=!<>":
                return (i + 1, len(line) - 1)
            if ch in "?:;<>!":
                return None
        i += 1
    return None


def classify(line):
    """Kind and mutable span of one trimmed line, or None."""
    if DECL.match(line) or "//" in line or "/*" in line or not balanced(line):
        return None
    span = condition_span(line)
    if span and "rst_ni" in line:
        return None
    if span:
        rest = line[span[1] + 1:].strip()
        if rest != "begin" and not rest.endswith(";"):
            return None
        return ("control", span)
    span = rhs_span(line)
    if not span:
        return None
    lhs = line[:span[0]]
    rhs = line[span[0]:span[1]].strip()
    name = re.sub(r"\[[^\]]*\]", "", re.sub(r"^assign ", "", lhs)).split(".")[-1].strip(" =<")
    words = [w for w in name.lower().split("_") if w not in ("q", "d", "o", "i", "n", "ni")]
    if re.fullmatch(r"1'b[01]", rhs) or (words and words[-1] in CONTROL_WORDS):
        return ("control", span)
    if re.search(r" (&&|\|\||==|!=|<|<=|>|>=) ", rhs) or rhs.startswith("!"):
        return ("control", span)
    return ("datapath", span)


# ----------------------------------------------------------------------------
# Fault application
# ----------------------------------------------------------------------------

def apply(name, pattern, repl, line, span):
    start, end = span
    part = line[start:end]
    if name == "invert":
        body = part.strip()
        if not body or re.fullmatch(r"1'b[01]|'[01]|[A-Z]\w*", body):
            return None
        lead = part[:len(part) - len(part.lstrip())]
        new = lead + "!(" + body + ")"
    elif name == "index_shift":
        m = re.search(pattern, part)
        if not m:
            return None
        k = int(m.group(1))
        k = k + 1 if k == 0 else k - 1
        new = part[:m.start()] + "[%d]" % k + part[m.end():]
    else:
        new, count = re.subn(pattern, repl, part, count=1)
        if count == 0:
            return None
    if new == part:
        return None
    return line[:start] + new + line[end:]


def faults_for(kind):
    return CONTROL_OPS if kind == "control" else DATAPATH_OPS


def first_fault(kind, line, span, start):
    ops = faults_for(kind)
    for n in range(len(ops)):
        name, pattern, repl = ops[(start + n) % len(ops)]
        new = apply(name, pattern, repl, line, span)
        if new:
            return name, new
    return None


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def strip_assertions(text):
    out = []
    skip = 0
    for raw in text.splitlines():
        line = raw.strip()
        if line.startswith("`ifndef SYNTHESIS"):
            skip += 1
        elif skip and line.startswith("`if"):
            skip += 1
        elif skip and line.startswith("`endif"):
            skip -= 1
            continue
        out.append("" if skip else line)
    return out


def cmd_lines(files):
    for path in files:
        with open(path) as f:
            text = f.read()
        every = [raw.strip() for raw in text.splitlines()]
        in_block = False
        for line in strip_assertions(text):
            if "/*" in line:
                in_block = "*/" not in line
                continue
            if in_block:
                in_block = "*/" not in line
                continue
            if not line or every.count(line) != 1:
                continue
            found = classify(line)
            if found and first_fault(found[0], line, found[1], 0):
                print("%s\t%s\t%s" % (path, found[0], line))


def cmd_fault(row, kind, line):
    found = classify(line)
    if not found or found[0] != kind:
        sys.exit("faults.py: line no longer classifies as %s: %s" % (kind, line))
    name, new = first_fault(kind, line, found[1], int(row))
    print("%s\t%s" % (name, new))


if __name__ == "__main__":
    if sys.argv[1] == "lines":
        cmd_lines(sys.argv[2:])
    elif sys.argv[1] == "fault":
        cmd_fault(*sys.argv[2:5])
    else:
        sys.exit("usage: faults.py lines FILE... | fault ROW KIND OLD")
