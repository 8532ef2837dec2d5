#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the mutant lines and their faults
# =============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# -----------------------------------------------------------------------------
# Units and rules
# -----------------------------------------------------------------------------
UNIT_FILES = [
    "qld_admit.sv",
    "qld_cnu.sv",
    "qld_cnu_stage.sv",
    "qld_ctxmem.sv",
    "qld_intake.sv",
    "qld_llrmap.sv",
    "qld_out.sv",
    "qld_perm.sv",
    "qld_queues.sv",
    "qld_rotator.sv",
    "qld_sched.sv",
    "qld_sched_bank.sv",
    "qld_sched_stall.sv",
    "qld_seq.sv",
    "qld_share.sv",
    "qld_vnu.sv",
]

# Whole words of a target name that mark it as control
CONTROL_WORDS = {
    "accept", "active", "alive", "avail", "busy", "cancel", "cand", "cap", "commit", "continue",
    "decided", "decoding", "done", "drain", "eligible", "en", "end", "error", "fill", "finish",
    "fire", "first", "found", "free", "full", "gnt", "go", "hit", "hold", "inflight", "issue",
    "last", "left", "live", "load", "loaded", "now", "ok", "order", "pend", "pick", "pop",
    "pready", "pslverr", "ptr", "push", "ready", "release", "released", "remain", "req", "rest",
    "restore", "robin", "room", "rvalid", "saved", "sel", "sent", "settled", "shift", "src",
    "stall", "start", "state", "take", "tlast", "tready", "tvalid", "valid", "wait", "waiting",
    "we", "write", "zero",
}

# Ruled sections whose lines are checks or lint sinks, not design logic
SKIPPED_SECTIONS = ("Checks", "Unused")

OPERATORS = [
    "invert-condition",
    "drop-negation",
    "eq-ne",
    "and-or",
    "add-sub",
    "swap-ternary",
    "relational-boundary",
    "off-by-one",
    "flip-constant",
    "drop-reset",
]

DEFAULT_TESTS = {
    "qld_cnu.sv": "unit-cnu",
    "qld_cnu_stage.sv": "unit-cnu",
    "qld_perm.sv": "unit-perm",
    "qld_rotator.sv": "unit-perm",
    "qld_vnu.sv": "unit-vnu",
}

# Files and sections whose lines only a case of their own reaches
FILE_TESTS = {
    "qld_llrmap.sv": "top-z64-sense-faults",
    "qld_sched_stall.sv": "top-z64-stall",
}
SECTION_TESTS = {
    ("qld_intake.sv", "Queue abort"): "top-z64-abort",
    ("qld_intake.sv", "Error status and interrupt"): "top-z64-periphery",
    ("qld_intake.sv", "Counter control"): "top-z64-periphery",
    ("qld_queues.sv", "Abort progress"): "top-z64-abort",
    ("qld_queues.sv", "Code-slot use"): "top-z64-periphery",
    ("qld_share.sv", "Event register"): "top-z64c3-latency-soft",
    ("qld_share.sv", "Performance counters and snapshot"): "top-z64c3-latency-soft",
}
BROAD_TEST = "top-z64-random"
RESET_TEST = "top-z64-reset"
REGISTER_TEST = "top-z64-periphery"

# Sections of qld_intake that hold the register file rather than the queues
REGISTER_SECTIONS = (
    "Constants", "Context status", "Address decode", "Register state", "Access rules",
    "Read mux", "APB transfer control", "Code table port", "Configuration registers",
)

HEADER = ["id", "file", "line", "kind", "operator", "old", "new", "test", "status"]


# -----------------------------------------------------------------------------
# Line scanning
# -----------------------------------------------------------------------------
class Line:
    def __init__(self, number, text, target, region, role, section, in_reset, last):
        self.number = number
        self.text = text
        self.target = target
        self.region = region
        self.role = role
        self.section = section
        self.in_reset = in_reset
        self.last = last


def split_comment(text):
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position].rstrip(), text[position:]


def words(text):
    return re.findall(r"\b\w+\b", text)


def count_blocks(code):
    tokens = words(code)
    return tokens.count("begin") - tokens.count("end")


def paren_balance(code):
    return code.count("(") + code.count("[") + code.count("{") - code.count(")") \
        - code.count("]") - code.count("}")


def assignment_split(code):
    """Return (target, index of the expression) for an assignment, else None."""
    match = re.match(r"^(\s*)(assign\s+)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[\w]+(?:\[[^\]]*\])*)*)"
                     r"\s*(<=|=)(?!=)\s*", code)
    if not match:
        return None
    return match.group(3), match.end()


def condition_span(code):
    """Return (start, end) of the condition of an if line when it closes on the line."""
    match = re.match(r"^\s*(end\s+else\s+)?if\s*\(", code)
    if not match:
        return None
    depth = 1
    for index in range(match.end(), len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def scan(source):
    """Yield candidate logic lines of one file with their statement context."""
    lines = source.split("\n")
    result = []
    section = ""
    in_header = True
    ifdef_stack = []
    mode = "module"
    block_depth = 0
    function_name = ""
    reset_depth = None
    statement = None
    instance = None

    for index, raw in enumerate(lines):
        number = index + 1
        code, _ = split_comment(raw)
        stripped = code.strip()

        # Ruled section titles
        if re.match(r"^\s*// -{20,}$", raw) and index + 2 < len(lines) \
                and re.match(r"^\s*// -{20,}$", lines[index + 2]):
            section = lines[index + 1].strip()[2:].strip()
            continue

        # Preprocessor regions
        if stripped.startswith("`ifndef SYNTHESIS"):
            ifdef_stack.append(False)
            continue
        if stripped.startswith("`ifdef SYNTHESIS"):
            ifdef_stack.append(False)
            continue
        if stripped.startswith("`else") and ifdef_stack:
            continue
        if stripped.startswith("`endif") and ifdef_stack:
            ifdef_stack.pop()
            continue

        if in_header:
            if re.match(r"^\);", stripped):
                in_header = False
            continue

        skipped = bool(ifdef_stack) or section.startswith(SKIPPED_SECTIONS)

        # Procedural blocks and functions
        if mode == "module" and re.match(r"^(always_ff|always_comb|always_latch|always)\b", stripped):
            mode = "always"
            block_depth = count_blocks(code)
            reset_depth = None
            continue
        if mode == "module" and re.match(r"^function\b", stripped):
            mode = "function"
            match = re.search(r"(\w+)\s*\(", stripped)
            function_name = match.group(1) if match else ""
            statement = None
            if not stripped.endswith(";"):
                statement = {"kind": "header"}
            continue
        if mode == "function" and statement is not None and statement.get("kind") == "header":
            if stripped.endswith(";"):
                statement = None
            continue
        if mode == "function" and stripped.startswith("endfunction"):
            mode = "module"
            statement = None
            continue

        # Instances: only port expressions with an operator are logic
        if mode == "module" and instance is None and re.match(r"^(qld_\w+|fakeram\w+)\s+(#\s*\(|u_\w+\s*\()",
                                                            stripped):
            instance = "ports" if re.match(r"^\w+\s+u_\w+", stripped) else "params"
            continue
        if instance is not None:
            if instance == "params" and re.match(r"^\)\s*u_\w+\s*\($", stripped):
                instance = "ports"
                continue
            if stripped.startswith(");"):
                instance = None
                continue
            match = re.match(r"^(\s*)\.(\w+)\s*\((.*)\),?$", code)
            if instance == "ports" and match and not skipped:
                expression = match.group(3)
                if not re.fullmatch(r"\s*[\w.]+(\[[^\]]*\])*\s*", expression):
                    start = code.index("(", match.end(2)) + 1
                    end = code.rindex(")")
                    result.append(Line(number, raw, match.group(2), (start, end), "port", section,
                                       False, True))
            continue

        procedural = mode in ("always", "function")
        depth_before = block_depth
        if mode == "always":
            block_depth += count_blocks(code)

        # Statement continuation
        if statement is not None and statement.get("kind") in ("assign", "if"):
            statement["balance"] += paren_balance(code)
            if statement["kind"] == "assign":
                last = code.rstrip().endswith(";")
            else:
                last = statement["balance"] <= 0
            if not skipped and not statement["skipped"]:
                start = len(code) - len(code.lstrip())
                end = len(code)
                if statement["kind"] == "if" and last:
                    end = code.rindex(")")
                    start = min(start, end)
                result.append(Line(number, raw, statement["target"], (start, end), statement["role"] + "-cont",
                                   section, statement["in_reset"], last))
            if last:
                statement = None
            if mode == "always" and block_depth <= 0:
                mode = "module"
            continue

        # Reset branch of a clocked block
        if mode == "always" and re.match(r"^if\s*\(\s*!\s*rst_ni\s*\)\s*begin$", stripped):
            reset_depth = depth_before
            continue
        if mode == "always" and reset_depth is not None and re.match(r"^end\b", stripped) \
                and depth_before - 1 <= reset_depth:
            reset_depth = None
        in_reset = mode == "always" and reset_depth is not None and block_depth > reset_depth

        target_prefix = ""
        statement_code = code

        # Case items: the statement after the label
        label = re.match(r"^(\s*[\w', ]+:\s+)(?!begin\b)(.*)$", code)
        if procedural and label and not stripped.startswith(("for", "if", "end", "default: ;")):
            target_prefix = label.group(1)
            statement_code = " " * len(target_prefix) + label.group(2)
            if label.group(2).strip() in ("", ";"):
                statement_code = ""

        if not statement_code.strip():
            if mode == "always" and block_depth <= 0:
                mode = "module"
            continue

        body = statement_code.strip()
        ends_statement = body.endswith(";")

        if procedural and re.match(r"^(end\s+else\s+)?if\s*\(", body):
            span = condition_span(statement_code)
            after = statement_code[span[1] + 1:].strip() if span else ""
            target = function_name if mode == "function" else ""
            if span is not None:
                if not skipped:
                    result.append(Line(number, raw, target, span, "if", section, in_reset, True))
                    inline = assignment_split(" " * (span[1] + 1) + statement_code[span[1] + 1:]) \
                        if after not in ("begin", "") else None
                    if inline is not None:
                        result[-1].target = inline[0]
            else:
                statement = {"kind": "if", "target": target, "role": "if",
                             "balance": paren_balance(statement_code), "skipped": skipped,
                             "in_reset": in_reset}
                start = re.match(r"^\s*(end\s+else\s+)?if\s*\(", statement_code).end()
                if not skipped:
                    result.append(Line(number, raw, target, (start, len(statement_code)), "if", section,
                                       in_reset, False))
        elif re.match(r"^(for|while|unique|priority|case|casez|default|begin|end|else|return\s*;)\b", body) \
                or re.match(r"^(logic|bit|int|integer|localparam|parameter|typedef|genvar|automatic)\b", body):
            pass
        elif body.startswith("return "):
            start = statement_code.index("return") + len("return ")
            target = function_name
            if not skipped:
                result.append(Line(number, raw, target, (start, len(statement_code.rstrip())), "assign",
                                   section, in_reset, ends_statement))
            if not ends_statement:
                statement = {"kind": "assign", "target": target, "role": "assign", "balance": 0,
                             "skipped": skipped, "in_reset": in_reset}
        elif mode == "module" and not body.startswith("assign "):
            pass
        else:
            split = assignment_split(statement_code)
            if split is not None and not re.match(r"^\s*(logic|bit|int)\b", statement_code):
                target, start = split
                if target.startswith("unused"):
                    skipped = True
                if not skipped:
                    result.append(Line(number, raw, target, (start, len(statement_code.rstrip())), "assign",
                                       section, in_reset, ends_statement))
                if not ends_statement:
                    statement = {"kind": "assign", "target": target, "role": "assign",
                                 "balance": 0, "skipped": skipped, "in_reset": in_reset}

        if mode == "always" and block_depth <= 0:
            mode = "module"

    return result


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def usable_mask(code, start, end):
    """Positions of the region outside brackets, cast widths and replication counts."""
    usable = [False] * len(code)
    bracket = 0
    stack = []
    cast_groups = []
    for index in range(start, end):
        character = code[index]
        if character == "(":
            stack.append(index)
        elif character == ")" and stack:
            opened = stack.pop()
            following = code[index + 1:].lstrip()
            if following.startswith(("'", "{")):
                cast_groups.append((opened, index))
    for index in range(start, end):
        character = code[index]
        if character == "[":
            bracket += 1
        elif character == "]":
            bracket -= 1
        elif bracket == 0:
            usable[index] = True
    for opened, closed in cast_groups:
        for index in range(opened, closed + 1):
            usable[index] = False
    return usable


def first_match(code, region, pattern):
    start, end = region
    usable = usable_mask(code, start, end)
    for match in re.finditer(pattern, code[:end]):
        if match.start() < start:
            continue
        if all(usable[i] for i in range(match.start(), match.end())):
            return match
    return None


def replace(code, match, new):
    return code[:match.start()] + new + code[match.end():]


def op_invert_condition(line, code):
    if line.role != "if" or not line.last:
        return None
    start, end = line.region
    condition = code[start:end]
    if condition.strip().startswith("!") and re.fullmatch(r"!\s*\w+", condition.strip()):
        return None
    return code[:start] + "!(" + condition + ")" + code[end:]


def op_drop_negation(line, code):
    match = first_match(code, line.region, r"!(?!=)")
    if match is None:
        return None
    return replace(code, match, "")


def op_eq_ne(line, code):
    match = first_match(code, line.region, r"(?<![=!<>])(==|!=)(?!=)")
    if match is None:
        return None
    return replace(code, match, "!=" if match.group(1) == "==" else "==")


def op_and_or(line, code):
    match = first_match(code, line.region, r"&&|\|\||(?<= )[&|](?= )")
    if match is None:
        return None
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return replace(code, match, swap[match.group(0)])


def op_add_sub(line, code):
    match = first_match(code, line.region, r"(?<= )[+-](?= )")
    if match is None:
        return None
    return replace(code, match, "-" if match.group(0) == "+" else "+")


def op_swap_ternary(line, code):
    start, end = line.region
    usable = usable_mask(code, start, end)
    depth = 0
    question = None
    question_depth = 0
    for index in range(start, end):
        character = code[index]
        if character in "({":
            depth += 1
        elif character in ")}":
            depth -= 1
        elif character == "?" and usable[index] and question is None:
            question = index
            question_depth = depth
            break
    if question is None:
        return None

    # Matching colon at the same depth, skipping nested pairs
    depth = question_depth
    nested = 0
    colon = None
    for index in range(question + 1, end):
        character = code[index]
        if character in "({":
            depth += 1
        elif character in ")}":
            depth -= 1
        elif depth == question_depth and usable[index]:
            if character == "?":
                nested += 1
            elif character == ":":
                if nested == 0:
                    colon = index
                    break
                nested -= 1
    if colon is None:
        return None

    # The false part ends where its group closes, at a comma or at the statement end
    depth = question_depth
    stop = None
    for index in range(colon + 1, len(code)):
        character = code[index]
        if character in "({":
            depth += 1
        elif character in ")}":
            if depth == question_depth:
                stop = index
                break
            depth -= 1
        elif depth == question_depth and character in ",;":
            stop = index
            break
    if stop is None:
        if not line.last:
            return None
        stop = end
    true_part = code[question + 1:colon].strip()
    false_part = code[colon + 1:stop].strip()
    if not true_part or not false_part or true_part == false_part:
        return None
    tail_space = code[colon + 1:stop][len(code[colon + 1:stop].rstrip()):]
    return code[:question] + "? " + false_part + " : " + true_part + tail_space + code[stop:]


def op_relational_boundary(line, code):
    match = first_match(code, line.region, r"(?<![<>=!\-|])(<=|>=|<|>)(?![<>=])")
    if match is None:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace(code, match, swap[match.group(1)])


def op_off_by_one(line, code):
    start, end = line.region
    pattern = r"(?<![<>=!\-|])(==|!=|<=|>=|<|>)(?![<>=])\s*(?:(\w+)'\((\d+)\)|(\d+)'d(\d+)|(\d+)(?!['\w]))"
    for match in re.finditer(pattern, code[:end]):
        if match.start() < start:
            continue
        usable = usable_mask(code, start, end)
        if not usable[match.start()]:
            continue
        if match.group(3) is not None:
            group = 3
        elif match.group(5) is not None:
            group = 5
            if int(match.group(5)) + 1 >= 2 ** int(match.group(4)):
                continue
        else:
            group = 6
        value = str(int(match.group(group)) + 1)
        return code[:match.start(group)] + value + code[match.end(group):]
    return None


def op_flip_constant(line, code):
    match = first_match(code, line.region, r"\b1'b[01]\b|(?<![\w)'])'[01](?!\w)")
    if match is None:
        return None
    flips = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    return replace(code, match, flips[match.group(0)])


def op_drop_reset(line, code):
    if not line.in_reset or line.role != "assign" or not line.last:
        return None
    if not re.match(r"^\s*[\w.\[\]]+\s*<=\s*[^;]+;$", code):
        return None
    return ""


OPERATOR_FUNCTIONS = {
    "invert-condition": op_invert_condition,
    "drop-negation": op_drop_negation,
    "eq-ne": op_eq_ne,
    "and-or": op_and_or,
    "add-sub": op_add_sub,
    "swap-ternary": op_swap_ternary,
    "relational-boundary": op_relational_boundary,
    "off-by-one": op_off_by_one,
    "flip-constant": op_flip_constant,
    "drop-reset": op_drop_reset,
}


def mutations(line):
    """Every operator that applies to the line, with the new line text."""
    code, comment = split_comment(line.text)
    found = []
    for name in OPERATORS:
        new = OPERATOR_FUNCTIONS[name](line, code)
        if new is None or new == code:
            continue
        if new and comment:
            new = new + " " + comment
        found.append((name, new))
    return found


# -----------------------------------------------------------------------------
# Classes and tests
# -----------------------------------------------------------------------------
def classify(line):
    if line.role.startswith("if"):
        return "control"
    name = re.sub(r"\[[^\]]*\]", "", line.target.lower()).split(".")[-1]
    tokens = set(name.split("_"))
    return "control" if tokens & CONTROL_WORDS else "datapath"


def test_for(file_name, line):
    if file_name in DEFAULT_TESTS:
        return DEFAULT_TESTS[file_name]
    if line.in_reset:
        return RESET_TEST
    if (file_name, line.section) in SECTION_TESTS:
        return SECTION_TESTS[(file_name, line.section)]
    if file_name == "qld_intake.sv" and line.section.startswith(REGISTER_SECTIONS):
        return REGISTER_TEST
    return FILE_TESTS.get(file_name, BROAD_TEST)


# -----------------------------------------------------------------------------
# Seeded shuf
# -----------------------------------------------------------------------------
def random_source(seed, purpose, directory):
    """A file of SHA-256 counter-mode bytes, so shuf draws the same way every time."""
    path = os.path.join(directory, hashlib.sha256(purpose.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(f"{seed}:{purpose}:{counter}".encode()).digest())
    return path


def shuf(items, count, source):
    text = "".join(item + "\n" for item in items)
    output = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=text, capture_output=True, text=True, check=True).stdout
    return [item for item in output.split("\n") if item]


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table(path):
    rows = []
    comments = []
    with open(path) as handle:
        for text in handle.read().split("\n"):
            if not text:
                continue
            if text.startswith("#"):
                comments.append(text)
                continue
            fields = text.split("\t")
            if fields == HEADER:
                continue
            rows.append(dict(zip(HEADER, fields)))
    return comments, rows


# Verible realigns columns when a neighbouring line changes, so lines are
# compared with runs of blank space squeezed to one
def squeeze(text):
    return " ".join(text.split())


def git_show(root, commit, path):
    return subprocess.run(["git", "-C", root, "show", f"{commit}:{path}"], capture_output=True,
                          text=True, check=True).stdout


def candidates(root, commit):
    pool = {}
    for file_name in UNIT_FILES:
        source = git_show(root, commit, "rtl/" + file_name)
        texts = [squeeze(text) for text in source.split("\n")]
        for line in scan(source):
            if texts.count(squeeze(line.text)) != 1:
                continue
            found = mutations(line)
            if not found:
                continue
            pool[f"rtl/{file_name}:{line.number:04d}"] = (file_name, line, found)
    return pool


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--root", default=os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..")))
    parser.add_argument("--commit", default="HEAD", help="commit whose rtl/ is drawn from")
    parser.add_argument("--draw", type=int, default=1, help="draw number; 1 writes the table, later ones add")
    parser.add_argument("--seed", default=None, help="seed of the random source (default qld-mutants-<draw>)")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", default=None)
    parser.add_argument("--list", action="store_true", help="print the candidate pool and stop")
    options = parser.parse_args()

    table = options.table or os.path.join(options.root, "dv", "mutants", "mutants.tsv")
    seed = options.seed or f"qld-mutants-{options.draw}"
    commit = subprocess.run(["git", "-C", options.root, "rev-parse", options.commit], capture_output=True,
                            text=True, check=True).stdout.strip()
    pool = candidates(options.root, commit)

    if options.list:
        for key in sorted(pool):
            file_name, line, found = pool[key]
            print(f"{key}\t{classify(line)}\t{line.target}\t{','.join(name for name, _ in found)}\t"
                  f"{line.text.strip()}")
        return 0

    comments = []
    rows = []
    if options.draw == 1:
        if os.path.exists(table):
            sys.exit(f"error: {table} exists, and the first draw is made once (use --draw N to add rows)")
    else:
        if not os.path.exists(table):
            sys.exit(f"error: {table} is missing, so draw {options.draw} has nothing to add to")
        comments, rows = read_table(table)
        taken = {(row["file"], squeeze(row["old"])) for row in rows}
        pool = {key: value for key, value in pool.items()
                if ("rtl/" + value[0], squeeze(value[1].text)) not in taken}

    version = subprocess.run(["shuf", "--version"], capture_output=True, text=True,
                             check=True).stdout.split("\n")[0]
    new_rows = []
    with tempfile.TemporaryDirectory() as directory:
        for kind, count in (("control", options.control), ("datapath", options.datapath)):
            keys = sorted(key for key, value in pool.items() if classify(value[1]) == kind)
            if len(keys) < count:
                sys.exit(f"error: only {len(keys)} {kind} candidates for {count} rows")
            for key in shuf(keys, count, random_source(seed, kind, directory)):
                file_name, line, found = pool[key]
                names = [name for name, _ in found]
                operator = shuf(names, 1, random_source(seed, "operator:" + key, directory))[0]
                new = dict(found)[operator]
                new_rows.append({
                    "file": "rtl/" + file_name,
                    "line": str(line.number),
                    "kind": kind,
                    "operator": operator,
                    "old": line.text.strip(),
                    "new": new.strip() if new else "",
                    "test": test_for(file_name, line),
                    "status": "not-run",
                })

    # Identifiers are never reused, so numbering goes on from every row that an
    # earlier draw made, including rows that have since left the table
    drawn = 0
    for text in comments:
        made = re.search(r"^# draw \d+: .*, (\d+) control and (\d+) datapath$", text)
        if made:
            drawn += int(made.group(1)) + int(made.group(2))
    first_id = max([drawn] + [int(row["id"][1:]) for row in rows]) + 1
    for offset, row in enumerate(new_rows):
        row["id"] = f"m{first_id + offset:02d}"

    if options.draw == 1:
        comments = [
            "# Mutant table. Every row is a deliberate test bug, applied only to a copy of the tree.",
            "# Rows are found again by their old text. An empty new text means the line is removed.",
        ]
    comments.append(f"# draw {options.draw}: rtl at {commit}, seed {seed}, {version}, "
                    f"{options.control} control and {options.datapath} datapath")
    with open(table, "w") as handle:
        for text in comments:
            handle.write(text + "\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows + new_rows:
            handle.write("\t".join(row[name] for name in HEADER) + "\n")
    print(f"{len(new_rows)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
