#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick a fault for each."""

import argparse
import fnmatch
import glob
import hashlib
import os
import random
import re
import subprocess
import sys

SOURCES = ("rtl/core/*.sv", "rtl/port/*.sv", "rtl/common/*.sv")

HEADER = """\
# Mutant table of deliberate test bugs
#
# Every row is a fault planted on purpose in a copy of the RTL under build/,
# never in rtl/, to show that the named test catches it. Rows are only added.
# A row is removed when its mutant no longer builds or its line is gone.
"""

COLUMNS = ("id", "file", "line", "old", "new", "test", "unit", "kind", "operator")

KEYWORDS = {
    "assign", "logic", "wire", "reg", "bit", "int", "integer", "input", "output",
    "inout", "localparam", "parameter", "typedef", "genvar", "for", "if", "else",
    "case", "unique", "priority", "begin", "end", "module", "function", "return",
    "always_ff", "always_comb", "always_latch", "import", "default", "automatic",
}

# Words in signal names that decide: handshakes, enables, state and selects
CONTROL_WORDS = (
    "valid", "ready", "enable", "fire", "pop", "push", "sel", "select", "grant",
    "req", "request", "state", "next", "busy", "done", "start", "stall", "hold",
    "flush", "clear", "load", "advance", "drop", "ack", "nak", "last", "first",
    "hit", "miss", "match", "full", "empty", "abort", "kill", "take", "accept",
    "issue", "commit", "pending", "active", "wrap", "swap", "open", "gate",
    "allow", "block", "cut", "resume", "stop", "enq", "deq", "alloc", "tlast",
    "tvalid", "tready", "sof", "eof", "err", "error", "fatal",
)
CONTROL_EXACT = ("n", "en", "we", "re", "ok", "go", "d", "up", "down")


def control_name(name):
    words = [word for word in name.lower().split("_") if word]
    for position, word in enumerate(words):
        if word in CONTROL_EXACT and position > 0:
            return True
        if any(word.startswith(prefix) for prefix in CONTROL_WORDS):
            return True
        if word.endswith("state"):
            return True
    return False


DECIDING = re.compile(r"==|!=|&&|\|\||[^<]<[^<=]|[^>-]>[^>=]|<=|>=|\?")

IDENT = r"[A-Za-z_][\w$]*"
DIRECTIONS = {}
TERM = r"!?~?" + IDENT + r"(?:\.[A-Za-z_]\w*|\[[^\[\]]*\])*"


# Source reading

def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    cut = text.find("//")
    return text if cut < 0 else text[:cut]


def bracket_depth(text):
    depth = []
    level = 0
    for char in text:
        if char == "[":
            level += 1
        depth.append(level)
        if char == "]":
            level = max(level - 1, 0)
    return depth


def matching_paren(text, start):
    level = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            level += 1
        elif text[index] == ")":
            level -= 1
            if level == 0:
                return index
    return -1


ASSIGN = re.compile(
    r"^(\s*(?:(?:[A-Za-z_]\w*|default)\s*:\s+)?(?:assign\s+)?)"
    r"([A-Za-z_{][\w\.\[\]:\s,{}'+\-*$()]*?)\s*(<=|=)(?!=)\s*(.*)$")
IF_LINE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
PORT_CONN = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*,?\s*$")
DECL_START = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
    r"typedef|genvar|for|case|unique|priority|always|module|endmodule|import|function|"
    r"endfunction|return|end|begin|else\s*begin|default\s*:\s*begin|initial|generate)\b")
RESET_IF = re.compile(r"if\s*\(\s*!\s*\w*rst\w*\s*\)")


INSTANCE = re.compile(r"^\s*(ptl_\w+)\s*(?:#\s*\(|\w+\s*\()")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\b.*?(\w+)\s*(?:\[[^\]]*\]\s*)*,?\s*(?://.*)?$")


def port_directions(paths):
    """Direction of every port of every module, by module name."""
    result = {}
    for path in paths:
        module = None
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                start = re.match(r"^\s*module\s+(\w+)", line)
                if start:
                    module = start.group(1)
                    result[module] = {}
                    continue
                declared = PORT_DECL.match(strip_comment(line))
                if module and declared:
                    result[module][declared.group(2)] = declared.group(1)
    return result


def scan_file(path):
    """Return the lines of a file that carry an expression, with its span."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    declared = declarations(lines)
    found = []
    open_kind = None
    open_lhs = ""
    open_parens = 0
    depth = 0
    reset_depth = None
    instance = ""
    for number, raw in enumerate(lines, start=1):
        code = strip_comment(raw).rstrip()
        if not code.strip() or "\t" in raw:
            continue

        # Reset values are left alone
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        before = depth
        depth += opened - closed
        if reset_depth is not None:
            if depth <= reset_depth or (closed and before - closed <= reset_depth):
                reset_depth = None
            else:
                continue
        if RESET_IF.search(code) and opened:
            reset_depth = before
            continue

        # Continuation of a statement that began above
        if open_kind is not None:
            entry = (number, raw, 0, len(code), open_kind, open_lhs)
            if open_kind == "if":
                open_parens += code.count("(") - code.count(")")
                if open_parens <= 0:
                    close = len(code)
                    entry = (number, raw, 0, close, "if", "")
                    open_kind = None
            elif code.endswith(";"):
                entry = (number, raw, 0, len(code) - 1, open_kind, open_lhs)
                open_kind = None
            found.append(entry)
            continue

        if IF_LINE.match(code):
            if RESET_IF.search(code) or re.search(r"begin\s*:", code):
                continue
            start = code.index("(")
            close = matching_paren(code, start)
            if close < 0:
                open_kind = "if"
                open_parens = code.count("(") - code.count(")")
                found.append((number, raw, start + 1, len(code), "if", ""))
            else:
                found.append((number, raw, start + 1, close, "if", ""))
            continue

        begins = INSTANCE.match(code)
        if begins:
            instance = begins.group(1)

        # Only inputs of an instance are mutated, because a changed output
        # connection gives a net with two drivers or none
        port = PORT_CONN.match(code)
        if port:
            direction = DIRECTIONS.get(instance, {}).get(port.group(1))
            expr_start = code.index("(") + 1
            expr_end = code.rindex(")")
            if (direction == "input" and not re.search(r"clk|rst", port.group(1))
                    and code[expr_start:expr_end].strip()):
                found.append((number, raw, expr_start, expr_end, "port", port.group(1)))
            continue

        if DECL_START.match(code) and not re.match(r"^\s*default\s*:\s*\w", code):
            continue

        assign = ASSIGN.match(code)
        if assign:
            lhs = assign.group(2).strip()
            first = re.match(r"[A-Za-z_]\w*", lhs)
            if first and first.group(0) in KEYWORDS:
                continue
            if re.search(r"\s", re.sub(r"\[[^\]]*\]|\{[^}]*\}", "", lhs)):
                continue
            if code.endswith(","):
                continue
            rhs_start = assign.start(4)
            if code.endswith(";"):
                found.append((number, raw, rhs_start, len(code) - 1, "assign", lhs))
            else:
                found.append((number, raw, rhs_start, len(code), "assign", lhs))
                open_kind = "assign"
                open_lhs = lhs
    return lines, declared, found


def declarations(lines):
    """Signal declarations in file order, as (type text, name)."""
    result = []
    pattern = re.compile(
        r"^\s*((?:input|output)?\s*(?:logic|wire|[a-z_]\w*_t|[a-z_]\w*_e)\b\s*"
        r"(?:\[[^\]]*\]\s*)*)([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*[;,]?\s*(?://.*)?$")
    for raw in lines:
        match = pattern.match(raw)
        if match:
            result.append((re.sub(r"\s+", " ", match.group(1)).strip(), match.group(2)))
    return result


def enum_neighbours(lines):
    """Each enum member mapped to the member after it, the last to the one before."""
    text = "\n".join(strip_comment(line) for line in lines)
    result = {}
    for body in re.findall(r"\benum\b[^{;]*\{([^}]*)\}", text):
        members = [re.sub(r"=.*$", "", item).strip() for item in body.split(",")]
        members = [member for member in members if member]
        for index, member in enumerate(members):
            if len(members) > 1:
                result[member] = members[index + 1] if index + 1 < len(members) else members[index - 1]
    return result


def classify(code, start, end, kind, name):
    base = re.sub(r"[\[\.{].*$", "", name.strip("{ ")) if name else ""
    if kind == "if":
        return "control"
    if base and control_name(base):
        return "control"
    if kind == "port" and any(control_name(word) for word in re.findall(IDENT, code[start:end])):
        return "control"
    if DECIDING.search(" " + code[start:end] + " "):
        return "control"
    return "data"


# Fault operators, in a fixed order

def spans(pattern, code, start, end, outside_brackets=True):
    depth = bracket_depth(code)
    for match in re.finditer(pattern, code):
        if match.start() < start or match.end() > end:
            continue
        if outside_brackets and depth[match.start()] > 0:
            continue
        yield match


def replace(code, match, text, group=0):
    return code[:match.start(group)] + text + code[match.end(group):]


def op_invert_condition(code, start, end, kind, context):
    if kind != "if" or end >= len(code) or code[end] != ")":
        return []
    condition = code[start:end].strip()
    return [code[:start] + "!(" + condition + ")" + code[end:]]


def op_eq_ne(code, start, end, kind, context):
    result = []
    for match in spans(r"(?<![=!<>])(==|!=)(?!=)", code, start, end, False):
        result.append(replace(code, match, "!=" if match.group(0) == "==" else "=="))
    return result


def op_and_or(code, start, end, kind, context):
    result = []
    for match in spans(r"&&|\|\|", code, start, end, False):
        result.append(replace(code, match, "||" if match.group(0) == "&&" else "&&"))
    return result


def op_drop_term(code, start, end, kind, context):
    result = []
    for match in spans(r"\s*&&\s*" + TERM + r"(?=\s*(?:\)|&&|;|$))", code, start, end, False):
        result.append(replace(code, match, ""))
    for match in spans(r"(?<=[(\s])" + TERM + r"\s*&&\s*", code, start, end, False):
        if match.start() > start or code[start:match.start()].strip() in ("", "("):
            result.append(replace(code, match, ""))
    return result


def op_relational(code, start, end, kind, context):
    result = []
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for match in spans(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code, start, end):
        result.append(replace(code, match, swap[match.group(0)]))
    return result


def op_add_sub(code, start, end, kind, context):
    result = []
    for match in spans(r"(?<=[\w\)\]'\s])\s(\+|-)\s(?=[\w(\$'])", code, start, end):
        sign = "-" if match.group(1) == "+" else "+"
        result.append(replace(code, match, sign, 1))
    return result


def bump_literal(text):
    sized = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if sized:
        width = int(sized.group(1))
        radix = {"b": 2, "d": 10, "h": 16}[sized.group(2)]
        value = int(sized.group(3).replace("_", ""), radix)
        value = (value + 1) % (1 << width)
        digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
        return f"{width}'{sized.group(2)}{digits}"
    if text == "'0":
        return "'1"
    if text == "'1":
        return "'0"
    return str(int(text) + 1)


def op_constant(code, start, end, kind, context):
    result = []
    pattern = r"\d+'[bdh][0-9a-fA-F_]+|'[01](?![\w'])|(?<![\w'$.])\d+(?![\w'.])"
    for match in spans(pattern, code, start, end):
        result.append(replace(code, match, bump_literal(match.group(0))))
    return result


def op_swap_neighbour(code, start, end, kind, context):
    declared = context["declared"]
    enums = context["enums"]
    names = [name for _, name in declared]
    result = []
    for match in spans(r"(?<![\w.$'])" + IDENT + r"(?![\w$'(])", code, start, end):
        name = match.group(0)
        if name in enums:
            result.append(replace(code, match, enums[name]))
            continue
        if name not in names or re.search(r"clk|rst", name):
            continue
        lhs = context.get("lhs", "")
        index = names.index(name)
        kind_text = declared[index][0]
        for other in (index - 1, index + 1):
            if 0 <= other < len(declared) and declared[other][0] == kind_text:
                if declared[other][1] not in (name, lhs):
                    result.append(replace(code, match, declared[other][1]))
                    break
    return result


def op_drop_enable(code, start, end, kind, context):
    if kind != "if" or end >= len(code) or code[end] != ")":
        return []
    return [code[:start] + "1'b1" + code[end:]]


def op_stuck_at(code, start, end, kind, context):
    if kind != "assign" or not code.rstrip().endswith(";") or start == 0:
        return []
    rhs = code[start:end].strip()
    if rhs in context["enums"]:
        return []
    result = []
    for value in ("'0", "'1"):
        if rhs != value:
            result.append(code[:start] + value + code[end:])
    return result


def op_drop_negation(code, start, end, kind, context):
    result = []
    for match in spans(r"(?<![!=])[!~](?=[\w(])", code, start, end, False):
        result.append(replace(code, match, ""))
    return result


def op_bitwise(code, start, end, kind, context):
    result = []
    swap = {"&": "|", "|": "&", "^": "|"}
    for match in spans(r"(?<=[\w\)\]\s])\s([&|^])\s(?=[\w(!~])", code, start, end):
        result.append(replace(code, match, swap[match.group(1)], 1))
    return result


def op_shift(code, start, end, kind, context):
    result = []
    for match in spans(r"(?<![<>])(<<|>>)(?![<>=])", code, start, end):
        result.append(replace(code, match, ">>" if match.group(0) == "<<" else "<<"))
    return result


OPERATORS = (
    ("invert-condition", op_invert_condition),
    ("eq-ne", op_eq_ne),
    ("and-or", op_and_or),
    ("drop-term", op_drop_term),
    ("relational", op_relational),
    ("add-sub", op_add_sub),
    ("constant", op_constant),
    ("swap-neighbour", op_swap_neighbour),
    ("drop-enable", op_drop_enable),
    ("stuck-at", op_stuck_at),
    ("drop-negation", op_drop_negation),
    ("bitwise", op_bitwise),
    ("shift", op_shift),
)


def faults(raw, start, end, kind, context):
    """Every (operator, new line) that applies to a line, operators in order."""
    code = strip_comment(raw).rstrip()
    result = []
    for name, operator in OPERATORS:
        seen = set()
        for new in operator(code, start, end, kind, context):
            if new != code and new not in seen:
                seen.add(new)
                result.append((name, new))
    return result


# Units and catching tests

def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = os.path.basename(path)[:-3]
    return stem[len("ptl_"):].split("_")[0] if stem.startswith("ptl_") else stem


def expand_filelist(path, seen=None):
    """Files named by a .f list, with -f and -F followed."""
    seen = seen if seen is not None else set()
    real = os.path.realpath(path)
    if real in seen:
        return []
    seen.add(real)
    base = os.path.dirname(path)
    result = []
    with open(path, encoding="utf-8") as handle:
        words = strip_comment_f(handle.read()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            target = words[index + 1]
            if word == "-F" or not os.path.isabs(target):
                target = os.path.join(base, target)
            result += expand_filelist(os.path.normpath(target), seen)
            index += 2
            continue
        if not word.startswith(("-", "+")):
            result.append(os.path.normpath(os.path.join(base, word)))
        index += 1
    return result


def strip_comment_f(text):
    return "\n".join(strip_comment(line.split("#")[0]) for line in text.split("\n"))


def read_tests(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            tests.append({"name": words[0], "flist": words[1], "top": words[2],
                          "seed": words[3], "args": words[4:]})
    return tests


def catching_test(path, tests, root):
    """The most specific test whose file list holds this file."""
    stem = os.path.basename(path)[:-3]
    module = stem
    stem = stem[len("ptl_"):] if stem.startswith("ptl_") else stem
    unit = unit_of(path)
    best = None
    for order, test in enumerate(tests):
        files = expand_filelist(os.path.join(root, test["flist"]))
        relative = [os.path.relpath(name, root) for name in files]
        if path not in relative:
            continue
        name = test["name"]
        name_match = 0
        if stem == name or stem.startswith(name) or ("_" + name) in ("_" + stem):
            name_match = len(name)
        bench = [name for name in files if not os.path.relpath(name, root).startswith("rtl/")]
        mentions = 0
        for bench_file in bench:
            with open(bench_file, encoding="utf-8", errors="replace") as handle:
                if re.search(r"\b" + module + r"\b", handle.read()):
                    mentions = 1
                    break
        folder = os.path.basename(os.path.dirname(test["flist"]))
        score = (name_match, mentions, folder == unit, test["flist"].startswith("dv/unit/"),
                 -len(relative), -order)
        if best is None or score > best[0]:
            best = (score, name)
    return best[1] if best else "-"


# Table

REMOVED = "#removed\t"


def read_table(path, removed=None):
    """Rows of the table, and in removed the rows taken out of it."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith(REMOVED) and removed is not None:
                fields = line[len(REMOVED):].split("\t")
                removed.append(dict(zip(COLUMNS + ("reason",), fields)))
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows, removed):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
        if removed:
            handle.write("#\n# Rows taken out, with the reason, never drawn again\n")
            for row in removed:
                fields = [str(row[column]) for column in COLUMNS + ("reason",)]
                handle.write(REMOVED + "\t".join(fields) + "\n")


def random_source(path, seed):
    """A fixed byte stream for shuf, from SHA-256 over the seed and a counter."""
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(items, source):
    result = subprocess.run(["shuf", "--random-source=" + source],
                            input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--build", default="build/mut")
    parser.add_argument("--seed", default="pintle-tsn-mutants")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--files", nargs="*", help="draw from these files only")
    parser.add_argument("--exclude", nargs="*", default=[], help="leave these files out")
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--remove", nargs="*", default=[],
                        help="take these rows out first (no build, or line gone)")
    parser.add_argument("--reason", default="", help="why the rows are taken out")
    args = parser.parse_args()

    for name in ("table", "tests", "build", "waivers", "equivalent"):
        if getattr(args, name, None):
            setattr(args, name, os.path.abspath(getattr(args, name)))
    root = os.path.abspath(args.root)
    os.chdir(root)
    if args.files:
        sources = sorted(args.files)
    else:
        sources = sorted(name for pattern in SOURCES for name in glob.glob(pattern)
                         if not name.endswith("_pkg.sv"))
    sources = [name for name in sources
               if not any(fnmatch.fnmatch(name, pattern) for pattern in args.exclude)]
    DIRECTIONS.update(port_directions(sorted(glob.glob("rtl/*/*.sv"))))
    tests = read_tests(args.tests)
    removed = []
    rows = read_table(args.table, removed)
    for identifier in args.remove:
        row = next(row for row in rows if row["id"] == identifier)
        rows.remove(row)
        removed.append(dict(row, reason=args.reason))
    taken = {(row["file"], row["old"]) for row in rows + removed}
    used = {row["id"] for row in rows + removed}

    # Candidate lines by kind
    candidates = {"control": [], "data": []}
    detail = {}
    for path in sources:
        lines, declared, found = scan_file(path)
        context = {"declared": declared, "enums": enum_neighbours(lines)}
        for number, raw, start, end, kind, name in found:
            code = strip_comment(raw).rstrip()
            context["lhs"] = re.sub(r"[\[\.].*$", "", name) if kind == "assign" else ""
            options = faults(raw, start, end, kind, context)
            if not options:
                continue
            group = classify(code, start, end, kind, name)
            key = f"{path}:{number}"
            candidates[group].append(key)
            detail[key] = (path, number, raw, options)

    # Draw with shuf from a fixed source
    os.makedirs(args.build, exist_ok=True)
    source = os.path.join(args.build, "random-source.bin")
    random_source(source, args.seed)
    wanted = {"control": args.control, "data": args.data}
    have = {group: sum(1 for row in rows if row["kind"] == group) for group in wanted}
    next_id = max([int(identifier[1:]) for identifier in used] + [0]) + 1
    test_cache = {}
    added = []
    for group in ("control", "data"):
        # Lines in the table or taken out of it are passed over, so a later
        # draw from the same tree continues the first one
        order = shuffled(sorted(candidates[group]), source)
        order = [key for key in order if (detail[key][0], detail[key][2].strip()) not in taken]
        for key in order[:max(wanted[group] - have[group], 0)]:
            path, number, raw, options = detail[key]
            chooser = random.Random(f"{args.seed}:{path}:{raw.strip()}")
            names = sorted({name for name, _ in options},
                           key=[name for name, _ in OPERATORS].index)
            if len(names) > 1 and "stuck-at" in names:
                names.remove("stuck-at")
            operator = chooser.choice(names)
            new = chooser.choice([text for name, text in options if name == operator])
            if path not in test_cache:
                test_cache[path] = catching_test(path, tests, root)
            row = {"id": f"m{next_id:02d}", "file": path, "line": number,
                   "old": raw.strip(), "new": new.strip(), "test": test_cache[path],
                   "unit": unit_of(path), "kind": group, "operator": operator}
            next_id += 1
            added.append(row)

    for row in added:
        print(f"{row['id']}\t{row['kind']}\t{row['file']}:{row['line']}\t{row['operator']}\t"
              f"{row['test']}\n    - {row['old']}\n    + {row['new']}")
    print(f"{len(candidates['control'])} control and {len(candidates['data'])} data lines "
          f"to draw from, {len(added)} rows added")
    if not args.dry_run:
        write_table(args.table, rows + added, removed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
