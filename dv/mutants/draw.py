#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

HEADER = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "result"]

COMMENTS = [
    "# deliberate test bugs: one-line RTL faults applied only to copies under build/mutants",
    "# a row that does not build or whose line is gone is turned into a '# dropped' line and never drawn again",
    "# m33, m34 and m36 are placed by hand, not drawn, for the vector credit run, the one-quantum cap of the deficit and the arriving-beat term of the antenna tenant-ready bit (m33 runs the reduced build's run, because the array build's run no longer fills the victim's queue; m34 is caught by a_cap and a_one_quantum, which fire before a share window of a_share_bound closes; m36 is caught by top_ready_bits, which checks every tenant-ready bit against a model of its rule)",
]

# the shuffle reads this fixed stream, so a draw over the same RTL gives the same rows
RANDOM_SEED = b"spinetail mutants"
RANDOM_BYTES = 1 << 22

# wiring, storage and synchronizer files carry no unit logic
EXCLUDED = {
    "spt_pkg.sv",
    "spt_ram_1r1w.sv",
    "spt_rst_sync.sv",
    "spt_rst_copy.sv",
    "spt_top_array.sv",
    "spt_top_reduced.sv",
    "spt_core.sv",
    "spt_backend.sv",
}

# file prefix, unit and the smallest test that exercises it
UNITS = [
    ("spt_csr", "csr", "unit_spt_regs"),
    ("spt_desc", "desc", "top_bringup"),
    ("spt_ingress_rec", "ingress", "top_reduced_bringup"),
    ("spt_ingress_fe", "ingress", "top_reduced_bringup"),
    ("spt_ingress", "ingress", "top_bringup"),
    ("spt_qrd", "qrd", "unit_spt_qrd"),
    ("spt_lvlconst", "qrd", "unit_spt_qrd"),
    ("spt_rot", "rot", "top_bringup"),
    ("spt_rstore", "rstore", "top_bringup"),
    ("spt_sched", "sched", "top_bringup"),
    ("spt_tse", "tse", "unit_spt_engine"),
    ("spt_rts", "rts", "unit_spt_engine"),
    ("spt_llr", "llr", "unit_spt_engine"),
    ("spt_engine", "engine", "unit_spt_engine"),
    ("spt_egress", "egress", "top_bringup"),
]

CONTROL_NAME = re.compile(
    r"valid|ready|state|_en\b|_en_|enable|busy|full|empty|last|first|fault|done|start|stall|"
    r"grant|req|ack|irq|ptr|head|tail|hit|sel|kill|flush|clear|issue|pending|push|pop|accept|"
    r"refuse|drop|count|credit|deficit|tag|slot|index|phase|mode|step|owner|lock|wait|allow|"
    r"eligible|replenish|write|wr_|rd_|addr|room|free|open|active|take|idle|want|live|match|found|pick"
)

SKIP_START = re.compile(
    r"^(module|endmodule|import|input|output|inout|parameter|localparam|typedef|logic|wire|reg|"
    r"bit|int|genvar|function|endfunction|task|endtask|for|generate|endgenerate|assert|cover|"
    r"initial|default|`|\)|#|//|/\*|\*)"
)

SYSTEM_TASK = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop)\b")
SINGLE_BIT = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:logic|bit|wire|reg)\s+([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*[;,]?\s*$",
    re.MULTILINE,
)
CASE_LABEL = re.compile(r"^[\w', ]+:(?!:)")
PORT = re.compile(r"^\.([a-z]\w*)\s*\(")
PARAMETER_PORT = re.compile(r"^\.[A-Z]")
IF_LINE = re.compile(r"^((?:end\s+else\s+)?if\s*)\((.*)\)(\s*begin)?$")
RESET_IF = re.compile(r"^if\s*\(\s*!\s*rst_n\s*\)")
ASSIGN_LHS = re.compile(r"^(?:[A-Za-z_]\w*\s*:\s*)?(?:assign\s+)?([A-Za-z_]\w*)")
SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)(?![\w'])")
BARE = re.compile(r"(?<![\w'.])(\d+)(?![\w'.])")


def depth_map(code):
    """bracket and parenthesis depth before each character"""
    square = paren = 0
    squares, parens = [], []
    for char in code:
        if char == "]":
            square -= 1
        if char == ")":
            paren -= 1
        squares.append(square)
        parens.append(paren)
        if char == "[":
            square += 1
        if char == "(":
            paren += 1
    return squares, parens, square == 0 and paren == 0


def first_token(code, tokens):
    squares, _, _ = depth_map(code)
    hits = []
    for token in tokens:
        start = code.find(token)
        while start >= 0 and (squares[start] != 0 or in_size_cast(code, start)):
            start = code.find(token, start + 1)
        if start >= 0:
            hits.append((start, token))
    return min(hits) if hits else None


def replace_token(table):
    def mutate(code, context):
        hit = first_token(code, list(table))
        if hit is None:
            return None
        start, token = hit
        return code[:start] + table[token] + code[start + len(token):]

    return mutate


def bump_literal(match):
    width, signed, base, digits = match.groups()
    radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    if value >= 1 << int(width):
        return None
    text = {10: str(value), 16: format(value, "X"), 2: format(value, "b")}[radix]
    text = text.zfill(len(digits.replace("_", ""))) if radix != 10 else text
    return f"{width}'{signed}{base}{text}"


def in_size_cast(code, position):
    """true inside the width of a cast such as (Width + 1)'(value)"""
    depth = 0
    for index in range(position, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            if depth == 0:
                return code[index + 1:index + 2] == "'"
            depth -= 1
    return False


def const_plus_one(code, context):
    if context["reset"]:
        return None
    squares, _, _ = depth_map(code)
    label = CASE_LABEL.match(code)
    for pattern in (SIZED, BARE):
        for match in pattern.finditer(code, label.end() if label else 0):
            if squares[match.start()] != 0 or code[match.end():].startswith("'"):
                continue
            if in_size_cast(code, match.start()):
                continue
            new = bump_literal(match) if pattern is SIZED else str(int(match.group(1)) + 1)
            if new is not None:
                return code[:match.start()] + new + code[match.end():]
    return None


def invert_condition(code, context):
    match = IF_LINE.match(code)
    if not match or RESET_IF.match(code) or not depth_map(match.group(2))[2]:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def enable_stuck(code, context):
    match = IF_LINE.match(code)
    if not match or not re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\]]*\])*", match.group(2)):
        return None
    return f"{match.group(1)}(1'b1){match.group(3) or ''}"


def drop_invert(code, context):
    squares, _, _ = depth_map(code)
    for match in re.finditer(r"~(?!\^)|!(?!=)", code):
        if squares[match.start()] == 0 and not code[match.end():].lstrip().startswith("rst_n"):
            return code[:match.start()] + code[match.end():]
    return None


def swap_ternary(code, context):
    squares, parens, balanced = depth_map(code)
    if not balanced or not code.endswith(";"):
        return None
    top = [i for i, char in enumerate(code) if squares[i] == 0 and parens[i] == 0]
    questions = [i for i in top if code[i] == "?"]
    colons = [i for i in top if code[i] == ":" and code[i - 1:i + 1] != "::" and code[i:i + 2] != "::"]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return None
    question, colon = questions[0], colons[0]
    first = code[question + 1:colon].strip()
    second = code[colon + 1:-1].strip()
    return f"{code[:question + 1]} {second} : {first};"


def reset_value(code, context):
    if not context["reset"]:
        return None
    match = re.match(r"^(\S.*<=\s*)(.+);$", code)
    if not match:
        return None
    value = match.group(2).strip()
    swaps = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    if value in swaps:
        return f"{match.group(1)}{swaps[value]};"
    sized = SIZED.fullmatch(value)
    if sized and bump_literal(sized):
        return f"{match.group(1)}{bump_literal(sized)};"
    return None


# the fixed operator list, in the order used to name candidates
OPERATORS = [
    ("invert_condition", invert_condition),
    ("eq_to_ne", replace_token({" == ": " != "})),
    ("lt_to_le", replace_token({" < ": " <= ", " > ": " >= "})),
    ("and_to_or", replace_token({" & ": " | ", " && ": " || "})),
    ("add_to_sub", replace_token({" + ": " - "})),
    ("const_plus_one", const_plus_one),
    ("swap_ternary", swap_ternary),
    ("drop_invert", drop_invert),
    ("reset_value", reset_value),
    ("enable_stuck", enable_stuck),
]

CONTROL_OPERATORS = {"invert_condition", "enable_stuck", "reset_value"}


def unit_of(name):
    for prefix, unit, test in UNITS:
        if name == prefix + ".sv" or name.startswith(prefix + "_"):
            return unit, test
    return None


def net_depth(code):
    return sum(code.count(char) for char in "([{") - sum(code.count(char) for char in ")]}")


def ends_open(code):
    return code.endswith(tuple(",({[&|+-*/?=^~<>")) or (code.endswith(":") and "?" in code)


def single_bits(text):
    names = set()
    for match in SINGLE_BIT.finditer(text):
        names.update(name.strip() for name in match.group(1).split(","))
    return names


# control is a condition, a one-bit signal or a state, count or handshake name
def line_class_of(code, bits):
    if code.startswith(("if", "end else", "case", "unique", "priority")):
        return "control"
    port = PORT.match(code)
    lhs = port or ASSIGN_LHS.match(code)
    if lhs and (lhs.group(1) in bits or CONTROL_NAME.search(lhs.group(1))):
        return "control"
    return "data"


def candidates(root, files=None):
    found = []
    for path in sorted((root / "rtl").glob("spt_*.sv")):
        if path.name in EXCLUDED or path.name.endswith("_pkg.sv") or not unit_of(path.name):
            continue
        if files and path.name not in files:
            continue
        unit, test = unit_of(path.name)
        reset_indent = None
        in_statement = False
        text = path.read_text()
        bits = single_bits(text)
        for number, raw in enumerate(text.splitlines(), 1):
            indent = len(raw) - len(raw.lstrip())
            code = raw.split("//")[0].strip()
            if reset_indent is not None and indent <= reset_indent and code.startswith("end"):
                reset_indent = None
            if RESET_IF.match(code):
                reset_indent = indent
            if not code or code.startswith(("/*", "*")):
                continue

            # a statement over several lines keeps the class and skip of its first line
            if not in_statement:
                skip_statement = bool(SKIP_START.match(code))
                statement_class = line_class_of(code, bits)
                open_depth = 0
            open_depth += net_depth(code)
            in_statement = open_depth > 0 or ends_open(code)
            if skip_statement or SYSTEM_TASK.search(code) or "rst_n" in code:
                continue
            line_class = statement_class
            if PARAMETER_PORT.match(code):
                continue
            if PORT.match(code):
                line_class = line_class_of(code, bits)

            context = {"reset": reset_indent is not None and indent > reset_indent}
            for operator, mutate in OPERATORS:
                new = mutate(code, context)
                if new is None or new == code:
                    continue
                kind = "control" if operator in CONTROL_OPERATORS else line_class
                new_raw = raw[:indent] + raw[indent:].replace(code, new, 1)
                found.append({
                    "unit": unit,
                    "file": f"rtl/{path.name}",
                    "line": str(number),
                    "old": raw.strip(),
                    "new": new_raw.strip(),
                    "operator": operator,
                    "class": kind,
                    "test": test,
                })
    return found


def shuffled(keys):
    stream = hashlib.shake_256(RANDOM_SEED).digest(RANDOM_BYTES)
    listing = Path("/tmp") / f"spt_mutant_keys_{len(keys)}.txt"
    listing.write_text("".join(key + "\n" for key in keys))
    result = subprocess.run(
        ["shuf", "--random-source=/dev/stdin", str(listing)],
        input=stream, capture_output=True, check=True,
    )
    listing.unlink()
    return result.stdout.decode().splitlines()


def read_table(path):
    rows, dropped = [], []
    if not path.exists():
        return rows, dropped
    for line in path.read_text().splitlines():
        if line.startswith("# dropped\t"):
            dropped.append(dict(zip(HEADER, line.split("\t")[1:])))
        elif line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows, dropped


def write_table(path, rows, dropped):
    lines = COMMENTS + ["\t".join(HEADER)]
    lines += ["\t".join(row[field] for field in HEADER) for row in rows]
    lines += ["\t".join(["# dropped"] + [row[field] for field in HEADER]) for row in dropped]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    # a later draw for changed units: that many rows of each class from the named rtl files only
    parser.add_argument("--add", type=int, default=0)
    parser.add_argument("--files", nargs="*", default=None)
    args = parser.parse_args()

    root = Path(args.root)
    table = root / args.table
    rows, dropped = read_table(table)

    # a row whose line is gone or that does not build leaves the table for good
    dropped += [row for row in rows if row["result"] in ("GONE", "NOBUILD")]
    rows = [row for row in rows if row["result"] not in ("GONE", "NOBUILD")]

    used_lines = {(row["file"], row["line"]) for row in rows + dropped}
    used_text = {(row["file"], row["old"]) for row in rows + dropped}
    serial = max([int(row["id"][1:]) for row in rows + dropped] + [0])

    pool = candidates(root, set(args.files) if args.files else None)
    by_key = {f"{c['file']}:{c['line']}:{c['operator']}": c for c in pool}
    added = 0
    for line_class in ("control", "data"):
        wanted = args.add or args.count // 2 - sum(row["class"] == line_class for row in rows)
        keys = sorted(key for key, c in by_key.items() if c["class"] == line_class)
        for key in shuffled(keys):
            if wanted <= 0:
                break
            pick = by_key[key]
            if (pick["file"], pick["line"]) in used_lines or (pick["file"], pick["old"]) in used_text:
                continue
            serial += 1
            rows.append({"id": f"m{serial:02d}", **pick, "result": "-"})
            used_lines.add((pick["file"], pick["line"]))
            used_text.add((pick["file"], pick["old"]))
            wanted -= 1
            added += 1
        if wanted > 0:
            sys.exit(f"draw: {wanted} {line_class} candidates short")

    write_table(table, rows, dropped)
    control = sum(c["class"] == "control" for c in pool)
    print(f"{len(pool)} candidates ({control} control), {added} rows added, {len(rows)} in {args.table}")


if __name__ == "__main__":
    main()
