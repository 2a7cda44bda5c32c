#!/usr/bin/env python3
# =============================================================================
# mutants.py: draw, apply and report one-line RTL faults
# =============================================================================

import argparse
import hashlib
import re
import subprocess
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "file", "line", "kind", "operator", "test", "old", "new", "note"]
MAX_WAIVERS = 2
SEED = "hiddenite-mutants"

HEADER = """\
# Mutant table: deliberate test faults, one line each
#
# Every row is a fault planted on purpose to show that a unit test catches it.
# It is applied to a copy of the RTL under build/mutants/<id>, never to the
# product files, and no switch in the design selects it.
#
# A row is found by its old text, so it follows line shifts and realignment.
# A row whose old text is gone or whose mutant does not build leaves the table
# (make mutants-prune), and a later draw only adds rows.
#
# Draw: the candidate lines of rtl/<unit>/*.sv leave out checkers, comments,
# blank lines, declarations (in a package, every line outside its functions),
# ports, instances, generate loops, elaboration checks and lines that repeat
# in their file. shuf orders them once with a fixed random source, and the
# first lines of each kind in that order are taken, half control and half
# datapath.
#
# Kind: a line is control when it holds an if, case or for condition, a case
# label or a ?: select, or when it drives or tests a signal whose name has one
# of the words valid, ready, en, enable, state, busy, full, empty, stall, req,
# ack, grant, done, last, first, start, pause, hold, take, accept, vld or rdy
# (counter enables among them). Every other line is datapath.
#
# Operator: one of invert-if, eq-ne, relation, and-or, plus-minus, drop-term,
# constant and drop-not, picked among those that fit the line by the CRC-32 of
# its old text, or stuck-bit (bit 0 of the value stuck at one) where none of
# them fits. A loop bound takes no relation fault.
#
# Test: the quickest unit test of the unit that runs the line, chosen per file
# by reading the tests.
#
# Note: empty, or what became of a survivor. "equivalent: " and the proof
# marks a survivor proved equal to its unit (make mutants-equiv ID=<id>), and
# "waived: " and the reason marks one accepted without a kill (at most two).
"""

# -----------------------------------------------------------------------------
# Lines of the units
# -----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|integer|int|longint|shortint|"
    r"parameter|localparam|typedef|import|export|module|endmodule|package|endpackage|"
    r"interface|endinterface|modport|genvar|function|endfunction|task|endtask|struct|"
    r"enum|union|generate|endgenerate|always_ff|always_comb|always_latch|always|"
    r"initial|final|default\s+clocking)\b|^[`.)#]")
TYPED_NAME = re.compile(
    r"^(?!(assign|else|return|unique|unique0|priority|end|begin|if|case|casez|casex|for|foreach|while|"
    r"repeat|default)\b)[\w:.]+(\s*#\s*\(.*\))?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(;|,|=|\(|$)")
SKIP_WORDS = re.compile(r"\$(error|fatal|warning|info|display)|\bassert\b|\bassume\b|\bcover\b")
CONTROL_NAME = re.compile(
    r"(^|_)(valid|ready|en|enable|state|busy|full|empty|stall|req|ack|grant|done|last|"
    r"first|start|pause|hold|take|accept|vld|rdy)(_|$)")
CONTROL_SYNTAX = re.compile(r"\b(if|case|casez|casex|for|while)\b|\?|^[\w:'.]+(\s*,\s*[\w:'.]+)*\s*:(?!:)")


def strip_comments(lines):
    in_block = False
    code = []
    for text in lines:
        out = ""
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
                out += text[i]
                i += 1
        code.append(out.strip())
    return code


def unit_files(units, exclude):
    files = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            name = path.relative_to(ROOT).as_posix()
            if path.name.endswith("_chk.sv") or any(re.fullmatch(x, name) for x in exclude):
                continue
            files.append(name)
    return files


def kind_of(code):
    if CONTROL_SYNTAX.search(code):
        return "control"
    words = re.findall(r"[A-Za-z_]\w*", code)
    return "control" if any(CONTROL_NAME.search(w.lower()) for w in words) else "datapath"


def candidates(files):
    found = []
    for name in files:
        text = (ROOT / name).read_text().split("\n")
        code = strip_comments(text)
        counts = {}
        for line in text:
            counts[line.strip()] = counts.get(line.strip(), 0) + 1
        package = name.endswith("_pkg.sv")
        in_function = in_braces = in_constant = False
        for number, (line, part) in enumerate(zip(text, code), 1):
            # Enum and struct bodies, constants over several lines, and in a
            # package everything outside its functions are declarations
            if in_braces:
                in_braces = "}" not in part
                continue
            if re.search(r"\b(enum|struct|union)\b", part) and "{" in part and "}" not in part:
                in_braces = True
                continue
            if in_constant:
                in_constant = not part.endswith(";")
                continue
            if re.match(r"(localparam|parameter)\b", part) and not re.search(r"[;,]$", part):
                in_constant = True
                continue
            if re.match(r"function\b", part):
                in_function = True
            elif re.match(r"endfunction\b", part):
                in_function = False
            if package and not in_function:
                continue
            if not part or "\t" in line or counts[line.strip()] > 1:
                continue
            if DECLARATION.search(part) or TYPED_NAME.search(part) or SKIP_WORDS.search(part):
                continue
            if re.fullmatch(r"(end|begin|else|endcase|join|default:?)[\s\w:;]*", part):
                continue
            if elaboration_only(part):
                continue
            operators = [op for op, fn in OPERATORS if fn(part) is not None]
            # One more pass of a loop only reaches past the array, which
            # simulation ignores, so a loop bound takes no relation fault
            if part.startswith("for") and "relation" in operators:
                operators.remove("relation")
            if len(operators) > 1 and "stuck-bit" in operators:
                operators.remove("stuck-bit")
            if operators:
                found.append((name, number, line.strip(), part, kind_of(part), operators))
    return found


def elaboration_only(code):
    if re.search(r"\bgenvar\b", code):
        return True
    match = re.match(r"(end\s+else\s+)?(else\s+)?if\s*\((.*)\)", code)
    if not match:
        return False
    names = re.findall(r"[A-Za-z_]\w*", match.group(3))
    return all(n == n.upper() for n in names)


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# Each takes the code of a line and returns it with one change, or None. The
# first place that fits is changed, outside part selects unless stated.
def outside_brackets(code):
    depth = 0
    mask = []
    for char in code:
        if char == "[":
            depth += 1
        mask.append(depth == 0)
        if char == "]":
            depth -= 1
    return mask


def matching_paren(code, start):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return None


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = matching_paren(code, start)
    if end is None:
        return None
    return code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]


def replace_first(code, pattern, swap, brackets=False):
    mask = outside_brackets(code)
    for match in re.finditer(pattern, code):
        if brackets or mask[match.start()]:
            return code[:match.start()] + swap(match.group(0)) + code[match.end():]
    return None


def eq_ne(code):
    return replace_first(code, r"(?<![=!<>])(==|!=)(?!=)", lambda s: "!=" if s == "==" else "==")


def relation(code):
    # Nonblocking assignment and <= are left alone
    if re.match(r"^[^=<>!]*<=", code):
        body = code[code.index("<=") + 2:]
        head = code[:code.index("<=") + 2]
    else:
        head, body = "", code
    swapped = {"<": "<=", ">": ">=", ">=": ">"}
    result = replace_first(body, r"(?<![<>=\-!])(>=|<(?![<=])|>(?![>=]))", lambda s: swapped[s])
    return None if result is None else head + result


def binary_at(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'")


def and_or(code):
    mask = outside_brackets(code)
    for match in re.finditer(r"&&|\|\||(?<![&|~^])[&|](?![&|=])", code):
        token = match.group(0)
        if not mask[match.start()]:
            continue
        if len(token) == 1 and not binary_at(code, match.start()):
            continue
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[token]
        return code[:match.start()] + swap + code[match.end():]
    return None


def plus_minus(code):
    mask = outside_brackets(code)
    for match in re.finditer(r"(?<![+\-])[+\-](?![+\-:=>])", code):
        if mask[match.start()] and binary_at(code, match.start()):
            swap = "-" if match.group(0) == "+" else "+"
            return code[:match.start()] + swap + code[match.end():]
    return None


OPERAND = r"(\w+('[sS]?[bBoOdDhH]\w+)?|\w+\s*\[[^\]]*\]|\w+\.\w+)"


def drop_term(code):
    mask = outside_brackets(code)
    for match in re.finditer(r"\s*\+\s*" + OPERAND, code):
        end = match.end()
        if not mask[match.start()] or not binary_at(code, match.start()):
            continue
        if end < len(code) and re.match(r"\s*[*/%\[.('\w]", code[end:]):
            continue
        return code[:match.start()] + code[end:]
    return None


def constant(code):
    mask = outside_brackets(code)
    for match in re.finditer(r"(?<![\w'$])(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])", code):
        if not mask[match.start()]:
            continue
        if match.group(5) is not None:
            new = str(int(match.group(5)) + 1)
        else:
            width, signed, base, digits = match.group(1), match.group(2), match.group(3), match.group(4)
            radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
            value = int(digits.replace("_", ""), radix)
            value = value + 1 if value + 1 < (1 << int(width)) else value - 1
            text = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
            new = f"{width}'{signed}{base}{text}"
        return code[:match.start()] + new + code[match.end():]
    return None


def drop_not(code):
    mask = outside_brackets(code)
    for match in re.finditer(r"(!|~)(?![=&|^])", code):
        if mask[match.start()]:
            return code[:match.start()] + code[match.end():]
    return None


def stuck_bit(code):
    # Bit 0 stuck at one; the cast back to the target's type keeps enums and
    # structs legal
    match = re.match(r"^(\w+(\s*,\s*\w+)*\s*:\s*)?(assign\s+)?([\w.\[\]:+\-' ]+?)\s*(<=|=)\s*(.+);$", code)
    if not match or re.search(r"\b(for|if|case)\b", code) or re.fullmatch(r"'[01]|\d+|\d*'[sS]?[bdhBDH]\w+", match.group(6).strip()):
        return None
    return code[:match.start(6)] + f"type({match.group(4).strip()})'(({match.group(6).strip()}) | 1'b1);"


OPERATORS = [
    ("invert-if", invert_if),
    ("eq-ne", eq_ne),
    ("relation", relation),
    ("and-or", and_or),
    ("plus-minus", plus_minus),
    ("drop-term", drop_term),
    ("constant", constant),
    ("drop-not", drop_not),
    ("stuck-bit", stuck_bit),
]
OPERATOR = dict(OPERATORS)


def mutate(old, operator):
    code = strip_comments([old])[0]
    new_code = OPERATOR[operator](code)
    if new_code is None:
        return None
    return old.replace(code, new_code, 1)


# -----------------------------------------------------------------------------
# Tests of each file
# -----------------------------------------------------------------------------
# The quickest unit test that runs the code of a file, from reading the tests.
# A line holding one of the words listed for its file, or else for its
# folder, goes to the test named beside the word.
TESTS = {
    "rtl/parse/": "parse_rate",
    "rtl/pbuf/": "pbuf_traffic",
    "rtl/pbuf/hd_pbuf_desc.sv": "pbuf_desc",
    "rtl/pbuf/hd_pbuf_alloc.sv": "pbuf_exhaust",
    "rtl/cmgr/": "cmgr_rules",
    "rtl/cmgr/hd_cmgr_pages.sv": "cmgr_page_limit",
    "rtl/cmgr/hd_cmgr_wbq.sv": "cmgr_superseded_wb",
    "rtl/engine/": "engine_inorder",
    "rtl/engine/hd_engine_queue.sv": "engine_order",
    "rtl/engine/hd_engine_hit.sv": "engine_retransmit",
    "rtl/bind/": "bind_order",
    "rtl/bind/hd_bind_wb.sv": "bind_writeback",
    "rtl/egress/": "egress_random",
    "rtl/host/": "host_regs",
    "rtl/host/hd_host_count.sv": "host_counters",
    "rtl/host/hd_host_evt.sv": "host_rings",
    "rtl/host/hd_host_hit.sv": "host_rings",
    "rtl/host/hd_host_ring.sv": "host_rings",
    "rtl/host/hd_host_load.sv": "host_loader",
    "rtl/mem/": "mem_forward",
    "rtl/mem/hd_mem_poison.sv": "mem_error",
    "rtl/mem/hd_mem_wrsp.sv": "mem_error",
    "rtl/mem/hd_mem_arb.sv": "mem_share",
    "rtl/mem/hd_mem_wq.sv": "mem_merge",
    "rtl/age/": "age_sweep",
    "rtl/ftab/": "ftab_insdel",
    "rtl/seg/": "seg_random",
    "rtl/ret/": "ret_random",
}
WORDS = {
    "rtl/parse/": [("mask", "parse_mask"), ("ready", "parse_stall"), ("stall", "parse_stall")],
    "rtl/pbuf/": [("desc", "pbuf_desc")],
    "rtl/cmgr/": [("page", "cmgr_page_limit")],
    "rtl/engine/hd_tcp.sv": [("window", "engine_window"), ("edge", "engine_window"), ("rst", "engine_rst"),
                             ("held", "engine_retransmit"), ("above", "engine_retransmit"),
                             ("below", "engine_retransmit"), ("gap", "engine_retransmit")],
    "rtl/engine/": [("snap", "engine_snapshot"), ("load", "engine_reload"), ("reread", "engine_reread"),
                    ("rst", "engine_rst"), ("idle", "engine_control"), ("expir", "engine_control"),
                    ("control", "engine_control"), ("ctl", "engine_control"), ("now", "engine_control")],
    "rtl/bind/": [("ready", "bind_throttle")],
    "rtl/mem/hd_mem_rd.sv": [("err", "mem_error"), ("poison", "mem_error"), ("pool", "mem_share")],
    "rtl/age/hd_age.sv": [("record", "age_records")],
    "rtl/ftab/": [("reloc", "ftab_reloc"), ("move", "ftab_reloc"), ("half", "ftab_half"),
                  ("task", "ftab_task"), ("clear", "ftab_clear")],
    "rtl/seg/": [("evict", "seg_evict12"), ("err", "seg_errors"), ("poison", "seg_errors"),
                 ("cmp", "seg_compare12"), ("compare", "seg_compare12")],
    "rtl/ret/": [("err", "ret_errors"), ("poison", "ret_errors"), ("busy", "ret_busy"),
                 ("clear", "ret_clear")],
    "rtl/host/": [("limit", "host_limiter"), ("alert", "host_limiter"), ("irq", "host_irq"),
                  ("coal", "host_irq"), ("stat", "host_counters"), ("count", "host_counters")],
}


def test_for(name, text):
    folder = name.rsplit("/", 1)[0] + "/"
    for word, test in WORDS.get(name, []) + WORDS.get(folder, []):
        if word in text.lower():
            return test
    return TESTS.get(name, TESTS[folder])


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows, left, draws = [], [], []
    if not path.exists():
        return rows, left, draws
    for line in path.read_text().split("\n"):
        if line.startswith("# draw "):
            draws.append(line)
        elif line.startswith("# left\t"):
            left.append(line.split("\t")[1:])
        elif line and not line.startswith("#"):
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}: row with {len(fields)} fields: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, left, draws


def write_table(path, rows, left, draws):
    lines = [HEADER.rstrip("\n")] + draws + ["#", "\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    if left:
        lines.append("#")
        lines.append("# Rows that left the table: id, reason, file, old text")
        lines += ["# left\t" + "\t".join(entry) for entry in left]
    path.write_text("\n".join(lines) + "\n")


def random_source(path, seed):
    with open(path, "wb") as out:
        for block in range(1 << 15):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def draw(args):
    table = Path(args.table)
    rows, left, draws = read_table(table)
    taken = {(r["file"], r["old"]) for r in rows} | {(e[2], e[3]) for e in left}
    found = candidates(unit_files(args.units, args.exclude))
    pool = [c for c in found if (c[0], c[2]) not in taken]
    source = Path(args.work) / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    random_source(source, args.seed)
    keys = "".join(f"{c[0]}:{c[1]}\n" for c in pool)
    order = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                           capture_output=True, check=True).stdout.split()
    by_key = {f"{c[0]}:{c[1]}": c for c in pool}
    want = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    next_id = 1 + max([int(r["id"][1:]) for r in rows] + [int(e[0][1:]) for e in left] + [0])
    for key in order:
        name, number, old, code, kind, operators = by_key[key]
        if want[kind] == 0:
            continue
        operator = operators[zlib.crc32(old.encode()) % len(operators)]
        rows.append({"id": f"M{next_id:02d}", "file": name, "line": str(number), "kind": kind,
                     "operator": operator, "test": test_for(name, old), "old": old,
                     "new": mutate(old, operator), "note": ""})
        want[kind] -= 1
        next_id += 1
    if any(want.values()):
        sys.exit(f"draw: too few candidate lines, short by {want}")
    draws.append(f"# draw {len(draws) + 1}: {args.count} rows from {len(found)} candidate lines of "
                 f"{', '.join(args.units)}; left out: {', '.join(args.exclude) or 'none'}")
    write_table(table, rows, left, draws)
    print(f"{table}: {len(rows)} rows from {len(found)} candidate lines")


# -----------------------------------------------------------------------------
# Apply, report and prune
# -----------------------------------------------------------------------------
def find_row(table, ident):
    rows = read_table(Path(table))[0]
    for row in rows:
        if row["id"] == ident:
            return row
    sys.exit(f"no row {ident} in {table}")


def apply(args):
    row = find_row(args.table, args.id)
    path = Path(args.tree) / row["file"]
    if not path.exists():
        print(f"{row['id']}: {row['file']} is gone")
        return 3
    text = path.read_text().split("\n")
    # Formatting can realign a line, so runs of blanks match any run
    squeeze = lambda line: " ".join(line.split())
    hits = [i for i, line in enumerate(text) if squeeze(line) == squeeze(row["old"])]
    if not hits:
        print(f"{row['id']}: old text is gone from {row['file']}")
        return 3
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"]
    path.write_text("\n".join(text))
    print(f"{row['id']}: {row['file']}:{index + 1}: {row['old']}  ->  {row['new']}")
    return 0


def results(args):
    rows = read_table(Path(args.table))[0]
    outcome = {}
    for row in rows:
        path = Path(args.results) / f"{row['id']}.result"
        match = re.match(r"\S+ (\S+) \S+ \((.*)\)", path.read_text()) if path.exists() else None
        outcome[row["id"]] = match.groups() if match else ("missing", f"no result in {path}")
    return rows, outcome


def report(args):
    rows, outcome = results(args)
    ids = set(args.ids or [r["id"] for r in rows])
    rows = [r for r in rows if r["id"] in ids]
    waived = {r["id"] for r in rows if re.match(r"waived: *\S", r["note"]) and outcome[r["id"]][0] == "survived"}
    print(f"{'id':4} {'unit':7} {'kind':8} {'test':20} outcome")
    for row in rows:
        status, detail = outcome[row["id"]]
        note = f" ({row['note']})" if row["id"] in waived else ""
        print(f"{row['id']:4} {row['file'].split('/')[1]:7} {row['kind']:8} {row['test']:20} {status}, {detail}{note}")
    built = [r for r in rows if outcome[r["id"]][0] not in ("no-build", "line-gone")]
    count = {status: sum(outcome[r["id"]][0] == status for r in built) for status in ("killed", "equivalent")}
    print(f"{count['killed']} of {len(built)} mutants killed, {count['equivalent']} proved equivalent, "
          f"{len(waived)} waived; {len(rows) - len(built)} did not build or lost their line")
    failed = False
    for status in ("survived", "not-proved", "timeout", "no-baseline", "error", "missing", "no-build", "line-gone"):
        listed = [r["id"] for r in rows if outcome[r["id"]][0] == status and r["id"] not in waived]
        if listed:
            print(f"{status}: {' '.join(listed)}")
            failed = True
    waivers = [r["id"] for r in read_table(Path(args.table))[0] if r["note"].startswith("waived:")]
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers in the table, at most {MAX_WAIVERS} allowed")
        failed = True
    return 1 if failed else 0


def prune(args):
    rows, outcome = results(args)
    table = Path(args.table)
    _, left, draws = read_table(table)
    keep = []
    for row in rows:
        status = outcome[row["id"]][0]
        if status in ("no-build", "line-gone"):
            left.append([row["id"], status, row["file"], row["old"]])
            print(f"{row['id']}: leaves the table ({status})")
        else:
            keep.append(row)
    write_table(table, keep, left, draws)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw")
    command.add_argument("table")
    command.add_argument("--count", type=int, default=30)
    command.add_argument("--units", nargs="+", required=True)
    command.add_argument("--exclude", nargs="*", default=[])
    command.add_argument("--work", default="build/mutants")
    command.add_argument("--seed", default=SEED)
    command.set_defaults(run=draw)
    command = commands.add_parser("apply")
    command.add_argument("table")
    command.add_argument("id")
    command.add_argument("tree")
    command.set_defaults(run=apply)
    for name, run in (("report", report), ("prune", prune)):
        command = commands.add_parser(name)
        command.add_argument("table")
        command.add_argument("results")
        command.add_argument("ids", nargs="*")
        command.set_defaults(run=run)
    args = parser.parse_args()
    sys.exit(args.run(args) or 0)


if __name__ == "__main__":
    main()
