#!/usr/bin/env python3
"""Draw one-line RTL mutants into mutants.tsv (see README.md)."""

import argparse
import csv
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
SEED = os.path.join(HERE, "seed.bin")
TABLE = os.path.join(HERE, "mutants.tsv")

# Units of the first draw, which hold 30 rows between them, each a folder of rtl/
UNITS = ["agu", "ldq", "stq", "sbuf", "dc", "mshr", "l2if"]

# Units drawn later, as folder and file prefix. Each gets rows in proportion to its logic
# lines against those of the first units, at least one
LATER_UNITS = {
    "at": ("vp", "gl_at"),
    "vt": ("vp", "gl_vt"),
    "vpf": ("vp", "gl_vpf"),
    "mdp": ("mdp", "gl_mdp"),
}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class",
           "test", "status", "waiver"]
GONE = {"no-build", "line-gone"}

# Test per file, each passing on the unmodified tree when the first table was drawn
# (unit-dc:NAME:SEED for the cache-cluster testbench, else a name in dv/tests/tests.list)
TESTS = {
    "rtl/dc/gl_dc.sv": "unit-dc:random_mixed_relookup:2",
    "rtl/dc/gl_dc_arb.sv": "unit-dc:random_mixed:1",
    "rtl/dc/gl_dc_data.sv": "unit-dc:random_mixed:2",
    "rtl/dc/gl_dc_load.sv": "unit-dc:random_mixed:3",
    "rtl/dc/gl_dc_snoop.sv": "unit-dc:random_mixed_relookup:1",
    "rtl/dc/gl_dc_state.sv": "unit-dc:random_mixed_relookup:3",
    "rtl/dc/gl_dc_tags.sv": "unit-dc:random_mixed:4",
    "rtl/mshr/gl_mshr.sv": "unit-dc:random_mixed_relookup:4",
    "rtl/mshr/gl_mshr_alloc.sv": "unit-dc:random_mixed:1",
    "rtl/mshr/gl_mshr_rsp.sv": "unit-dc:random_mixed_relookup:4",
    "rtl/mshr/gl_mshr_snoop.sv": "unit-dc:random_mixed_relookup:1",
    "rtl/mshr/gl_mshr_wbb.sv": "unit-dc:dirty_victims_min_credit:1",
    "rtl/l2if/gl_l2if.sv": "unit-dc:random_mixed:2",
    "rtl/agu/gl_agu.sv": "dir_random_sv39_4k",
    "rtl/agu/gl_agu_check.sv": "dir_random_pagefault",
    "rtl/agu/gl_agu_dtlb.sv": "dir_random_sv39_4k",
    "rtl/agu/gl_agu_pma.sv": "dir_pma_fault",
    "rtl/agu/gl_agu_walk.sv": "dir_random_sv48_2m",
    "rtl/ldq/gl_ldq.sv": "dir_random_flush",
    "rtl/ldq/gl_ldq_ls3.sv": "dir_random",
    "rtl/ldq/gl_ldq_order.sv": "dir_random_agent",
    "rtl/ldq/gl_ldq_replay.sv": "dir_random_flush",
    "rtl/stq/gl_stq.sv": "dir_random_flush",
    "rtl/stq/gl_stq_fwd.sv": "prog_forward_partial",
    "rtl/sbuf/gl_sbuf.sv": "dir_random_agent_written",
    "rtl/sbuf/gl_sbuf_drain.sv": "dir_random",
    "rtl/sbuf/gl_sbuf_fwd.sv": "prog_forward_partial",
    # Added with the later units, each passing on the unmodified tree before their draw
    "rtl/vp/gl_at.sv": "vp_stride_scale_d8",
    "rtl/vp/gl_at_count.sv": "vp_flush_instances",
    "rtl/vp/gl_at_update.sv": "vp_tight_loop",
    "rtl/vp/gl_vt.sv": "vp_snoop_prefetch",
    "rtl/vp/gl_vpf.sv": "vp_stride_sum_d8",
    "rtl/mdp/gl_mdp.sv": "unit-mdp:random:1",
}

# Identifier parts that make an assignment control logic, unless the name
# ends in a data part
CONTROL_PARTS = {
    "valid", "vld", "ready", "rdy", "grant", "gnt", "en", "enable", "state",
    "req", "ack", "busy", "stall", "full", "empty", "credit", "credits",
    "pend", "pending", "wait", "kill", "flush", "fire", "hit", "miss",
    "lock", "locked", "alloc", "free", "done", "sel", "hold", "squash",
    "replay", "err", "error", "cnt", "count", "ptr", "head", "tail", "push",
    "pop", "win", "pick", "go", "urgent", "block", "blocked", "issue",
    "commit", "drain", "clear", "clr", "wake", "cancel", "fault", "stop",
    "conflict", "match", "take", "retry", "last", "first", "inv", "evict",
    "exc", "phase", "want", "need", "allow", "use", "taken", "accept", "any", "all",
}
DATA_PARTS = {
    "addr", "data", "vpn", "ppn", "va", "pa", "set", "tag", "mask", "way",
    "idx", "index", "id", "size", "op", "line", "offset", "beat", "value",
    "byte", "bytes", "dw", "vaddr", "paddr", "wdata", "rdata", "colour",
}

SKIP_WORDS = {
    "logic", "wire", "reg", "bit", "input", "output", "inout", "parameter",
    "localparam", "typedef", "import", "module", "endmodule", "function",
    "endfunction", "task", "endtask", "genvar", "generate", "endgenerate",
    "always_ff", "always_comb", "always_latch", "initial", "begin", "end",
    "endcase", "else", "struct", "enum", "package", "endpackage", "int",
    "integer", "automatic", "assert", "assume", "cover", "property",
}

# Declarations that may run over several lines
DECLARATIONS = {"typedef", "localparam", "parameter", "module", "function", "task"}

IDENT = r"[A-Za-z_][A-Za-z0-9_$]*(?:::[A-Za-z_][A-Za-z0-9_$]*)?"


def strip_comment(text):
    cut = text.find("//")
    return text if cut < 0 else text[:cut]


def group_end(text, start):
    """Index after the bracket group opening at text[start]."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    close = pairs[text[start]]
    for pos in range(start, len(text)):
        if text[pos] == text[start]:
            depth += 1
        elif text[pos] == close:
            depth -= 1
            if depth == 0:
                return pos + 1
    return -1


def primary_end(text, pos):
    """End of one operand (optional ! or ~, identifier with selects, or group)."""
    while pos < len(text) and text[pos] in "!~":
        pos += 1
    if pos < len(text) and text[pos] in "({":
        return group_end(text, pos)
    match = re.compile(IDENT + r"|\d+'[sS]?[bBdDhH][0-9a-fA-F_xXzZ]+|'[01]|\d+").match(text, pos)
    if not match:
        return -1
    pos = match.end()
    while True:
        if pos < len(text) and text[pos] == "[":
            pos = group_end(text, pos)
            if pos < 0:
                return -1
        elif text.startswith(".", pos):
            member = re.compile(IDENT).match(text, pos + 1)
            if not member:
                return pos
            pos = member.end()
        else:
            return pos


def target_end(code):
    """Index after the assigned name of a statement (label and selects included), or -1."""
    match = re.compile(r"\s*(?:assign\s+)?(?:(?:" + IDENT + r"|default)\s*:(?!:)\s*)?" + IDENT).match(code)
    if not match:
        return -1
    pos = match.end()
    while True:
        gap = len(code[pos:]) - len(code[pos:].lstrip())
        if code.startswith("[", pos + gap):
            pos = group_end(code, pos + gap)
            if pos < 0:
                return -1
        elif code.startswith(".", pos) and re.compile(IDENT).match(code, pos + 1):
            pos = re.compile(IDENT).match(code, pos + 1).end()
        else:
            return pos + gap


def nba_end(code):
    """Index after the non-blocking '<=' of a statement, or 0."""
    end = target_end(code)
    return end + 2 if end >= 0 and code.startswith("<=", end) else 0


def rhs_start(code):
    """Index after the assignment operator of a statement, or -1."""
    end = nba_end(code)
    if end:
        return end
    end = target_end(code)
    if end >= 0 and code.startswith("=", end) and not code.startswith("==", end):
        return end + 1
    return -1


def condition_span(code):
    """Span of the parenthesized condition of an if, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = group_end(code, start)
    return None if end < 0 else (start + 1, end - 1)


# Operators, each returning the mutated code or None

def op_invert_condition(code):
    span = condition_span(code)
    if not span:
        return None
    return code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]


def op_swap_and_or(code):
    body = nba_end(code)
    for old, new in (("&&", "||"), ("||", "&&")):
        pos = code.find(old, body)
        if pos >= 0:
            return code[:pos] + new + code[pos + 2:]
    match = re.compile(r"(?<=[\w\)\]\}]) ([&|]) (?=[\w(!~{'])").search(code, body)
    if match:
        new = "|" if match.group(1) == "&" else "&"
        return code[:match.start(1)] + new + code[match.end(1):]
    return None


def op_flip_equality(code):
    match = re.compile(r"(?<![=!<>])(==|!=)(?!=)").search(code)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def op_constant_off_by_one(code):
    body = max(nba_end(code), 0)
    pattern = re.compile(r"(?<![\w'$])(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)\b|(?<![\w'$.])'([01])(?![\w'])|(?<![\w'$.])(\d+)(?![\w'.])(?!\s*\)')")
    for match in pattern.finditer(code, body):
        if match.group(1):
            width = int(match.group(1))
            base = {"b": 2, "d": 10, "h": 16}[match.group(3).lower()]
            value = (int(match.group(4).replace("_", ""), base) + 1) % (1 << width)
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[base]
            new = "%d'%s%s%s" % (width, match.group(2), match.group(3), digits)
        elif match.group(5):
            new = "'1" if match.group(5) == "0" else "'0"
        else:
            new = str(int(match.group(6)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return None


def op_drop_term(code):
    body = max(rhs_start(code), 0)
    span = condition_span(code)
    if span:
        body = span[0]
    pattern = re.compile(r"(?<=[\w\)\]\}]) (\+|-|\|\||&&|\||&|\^) (?=[\w(!~{'])")
    for match in pattern.finditer(code, body):
        end = primary_end(code, match.end())
        if end < 0:
            continue
        rest = code[end:].lstrip()
        # only a term that ends its sum, so precedence cannot change the rest
        if rest[:1] in (")", ";", "", "}", ",", ":", "?") or rest.startswith(match.group(1) + " "):
            return code[:match.start()] + code[end:]
    return None


def op_swap_mux(code):
    match = re.search(r" \? ", code)
    if not match:
        return None
    first = match.end()
    end = primary_end(code, first)
    if end < 0 or not code.startswith(" : ", end):
        return None
    second = end + 3
    last = primary_end(code, second)
    if last < 0:
        return None
    return code[:first] + code[second:last] + " : " + code[first:end] + code[last:]


def op_swap_concat(code):
    pos = code.find("{")
    while pos >= 0:
        if not code.startswith("{{", pos) and not re.match(r"\{\s*\d", code[pos:]):
            first = pos + 1
            end = primary_end(code, first)
            if end > 0 and code.startswith(", ", end):
                second = end + 2
                last = primary_end(code, second)
                if last > 0:
                    return code[:first] + code[second:last] + ", " + code[first:end] + code[last:]
        pos = code.find("{", pos + 1)
    return None


def op_stuck(value):
    def apply(code):
        span = condition_span(code)
        if span:
            return code[:span[0]] + "1'b" + value + code[span[1]:]
        start = rhs_start(code)
        if start < 0:
            return None
        end = code.rfind(";")
        if end <= start:
            return None
        constant = re.fullmatch(r"\s*(?:\d*'[bBdDhH]?)?([0-9a-fA-F]+)\s*", code[start:end])
        if constant and int(constant.group(1), 16) == int(value):
            return None  # already that value
        return code[:start] + " '" + value + code[end:]
    return apply


def op_relational(code):
    body = nba_end(code)
    match = re.compile(r"(?<=[\w\)\]]) (<=|>=|<|>) (?=[\w(])").search(code, body)
    if not match:
        return None
    new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return code[:match.start(1)] + new + code[match.end(1):]


def op_drop_negation(code):
    match = re.compile(r"(?<![\w\)\]])([!~])(?!=)(?=[\w(])").search(code, max(nba_end(code), 0))
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_and_or", op_swap_and_or),
    ("flip_equality", op_flip_equality),
    ("constant_off_by_one", op_constant_off_by_one),
    ("drop_term", op_drop_term),
    ("swap_mux", op_swap_mux),
    ("swap_concat", op_swap_concat),
    ("stuck_0", op_stuck("0")),
    ("stuck_1", op_stuck("1")),
    ("relational_off_by_one", op_relational),
    ("drop_negation", op_drop_negation),
]


def eligible(code):
    """Whether a comment-free line is logic that a mutant may touch."""
    text = code.strip()
    if not text or text.startswith("`") or text.startswith(".") or text[0] in ")}":
        return False
    first = re.match(r"[A-Za-z_]\w*", text)
    if first and first.group(0) in SKIP_WORDS:
        return bool(re.match(r"(else\s+if|end\s+else\s+if)\b", text))
    if re.match(IDENT + r"\s+(#\s*\(|[A-Za-z_]\w*\s*\()", text):
        return False  # instance
    if re.match(r"[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]$", text):
        return False  # typed declaration
    if re.match(r"if\s*\(\s*!\s*i_rst_n\s*\)", text):
        return False  # reset template
    if re.search(r"\bgenvar\b|begin\s*:\s*g_|\$(error|fatal|warning|info|display)", text):
        return False  # generate structure and elaboration checks
    if re.match(r"(assign\s+)?unused", text):
        return False  # lint sink
    if re.match(r"(for|case|unique|priority)\b", text):
        return "(" in text
    if re.search(r"\bif\s*\(", text):
        return True
    return rhs_start(code) >= 0 or text.endswith(";") or re.match(r"[&|^+\-?:]", text) is not None


def classify(code):
    """Control: conditions, case arms, boolean results and control-named targets."""
    text = code.strip()
    if re.search(r"\b(if|case|for|unique|priority)\b", text) or re.match(r"\w+\s*:\s*\w", text):
        return "control"
    start = rhs_start(code)
    rhs = text if start < 0 else code[start:]
    if re.search(r"&&|\|\||==|!=|(?<![<>=!])[<>]=?(?![<>=])|(?<![\w\)\]])!(?!=)", rhs):
        return "control"
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", text if start < 0 else code[:start]))
    names = [name for name in names if name != "assign"]
    parts = [part for name in names for part in name.lower().split("_")
             if part not in ("r", "nxt", "q", "d", "i", "o", "")]
    if parts and parts[-1] not in DATA_PARTS and set(parts) & CONTROL_PARTS:
        return "control"
    return "data"


def unit_files(unit):
    """RTL files of a unit, packages left out."""
    folder, prefix = LATER_UNITS.get(unit, (unit, ""))
    names = sorted(os.listdir(os.path.join(ROOT, "rtl", folder)))
    return ["rtl/%s/%s" % (folder, name) for name in names
            if name.endswith(".sv") and not name.endswith("_pkg.sv")
            and (not prefix or name == prefix + ".sv" or name.startswith(prefix + "_"))]


def candidates(units):
    """Every eligible line of the units as (unit, file, number, text, class)."""
    rows = []
    for unit in units:
        for path in unit_files(unit):
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().split("\n")
            skipping = False
            declaring = False
            for number, text in enumerate(lines, 1):
                if text.strip().startswith("`ifndef SYNTHESIS"):
                    skipping = True
                if skipping:
                    skipping = not text.strip().startswith("`endif")
                    continue
                code = strip_comment(text)
                first = re.match(r"\s*([A-Za-z_]\w*)", code)
                if first and first.group(1) in DECLARATIONS:
                    declaring = True
                if declaring:
                    declaring = not code.rstrip().endswith(";")
                    continue
                if eligible(code):
                    rows.append((unit, path, number, text, classify(code)))
    return rows


def shuffled(keys):
    """The keys in the order that shuf draws them from the committed seed."""
    result = subprocess.run(["shuf", "--random-source=" + SEED],
                            input="\n".join(keys) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.split()


def mutate(text, serial):
    """Operator and new line: of the operators that apply, the one the row id picks."""
    code = strip_comment(text)
    comment = text[len(code):].strip()
    applicable = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            applicable.append((name, new.rstrip() + (" " + comment if comment else "")))
    return applicable[serial % len(applicable)] if applicable else (None, None)


def draw(units, want, taken, serial):
    """New rows on the units' lines, up to the count wanted of each class."""
    by_key = {"%s:%d" % (path, number): (unit, path, number, text, kind)
              for unit, path, number, text, kind in candidates(units)}
    rows = []
    for kind in ("control", "data"):
        keys = sorted(key for key, row in by_key.items() if row[4] == kind)
        for key in shuffled(keys):
            if want[kind] <= 0:
                break
            unit, path, number, text, _ = by_key[key]
            if (path, text) in taken or path not in TESTS:
                continue
            name, new = mutate(text, serial + 1)
            if name is None:
                continue
            serial += 1
            taken.add((path, text))
            want[kind] -= 1
            rows.append({"id": "m%02d" % serial, "unit": unit, "file": path,
                         "line": str(number), "old": text, "new": new,
                         "operator": name, "class": kind, "test": TESTS[path],
                         "status": "not-run", "waiver": ""})
    if any(want.values()):
        sys.exit("draw.py: too few eligible lines in %s for %s" % (" ".join(units), want))
    return rows, serial


def later_shares(count):
    """Rows per later unit and class, by logic lines against the first units."""
    first = len(candidates(UNITS))
    shares = {}
    totals = {"control": 0, "data": 0}
    for unit in LATER_UNITS:
        rows = max(1, int(count * len(candidates([unit])) / first + 0.5))
        share = {"control": rows // 2, "data": rows // 2}
        if rows % 2:
            share["data" if totals["data"] < totals["control"] else "control"] += 1
        for kind in share:
            totals[kind] += share[kind]
        shares[unit] = share
    return shares


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows on the first units")
    args = parser.parse_args()

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    kept = [row for row in rows if row["status"] not in GONE]
    taken = {(row["file"], row["old"]) for row in rows}
    serial = max([int(row["id"][1:]) for row in rows] or [0])

    # First units: refill to half control, half data
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    for row in kept:
        if row["unit"] in UNITS:
            want[row["class"]] -= 1
    added, serial = draw(UNITS, want, taken, serial)
    kept += added

    # Later units: each refilled to its own share
    for unit, share in later_shares(args.count).items():
        want = dict(share)
        for row in kept:
            if row["unit"] == unit:
                want[row["class"]] -= 1
        added, serial = draw([unit], {kind: max(0, left) for kind, left in want.items()}, taken, serial)
        kept += added

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n", quoting=csv.QUOTE_NONE,
                                escapechar="\\")
        writer.writeheader()
        writer.writerows(kept)
    print("draw.py: %d rows in %s" % (len(kept), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
