#!/usr/bin/env python3
"""Draw one-line mutants for a unit and append them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

TABLE_HEADER = (
    "# Deliberate test bugs. run.py applies each row to a scratch copy of the RTL\n"
    "# and runs the row's tests against it. No row is ever a switch in the product.\n"
)

TOKEN = re.compile(
    r"\s+"
    r"|(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|\d+'?)"
    r"|(?P<macro>`\w+)"
    r"|(?P<name>[A-Za-z_][\w$]*)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|\+:|-:|[-+*/%&|^~!<>?:=()\[\]{},.;@#])"
)

SKIP_WORDS = {
    "input", "output", "inout", "localparam", "parameter", "genvar", "integer", "module",
    "endmodule", "generate", "endgenerate", "function", "endfunction", "task", "endtask",
    "begin", "end", "for", "case", "casez", "casex", "endcase", "always", "initial", "else",
}

CONTROL_WORDS = {
    "state", "valid", "ready", "count", "cnt", "ptr", "pointer", "index", "idx", "addr", "busy",
    "done", "last", "first", "full", "empty", "en", "enable", "req", "ack", "grant", "flag",
    "flags", "irq", "err", "error", "start", "stop", "pending", "credit", "tag", "resp", "len",
    "burst", "beat", "free", "slot", "head", "tail", "bank", "cancel", "ok", "hit", "live", "take",
    "kill", "drop", "sel", "mask", "id", "wait", "level", "oldest", "outstanding", "wptr", "rptr", "debt", "seq", "number", "offset",
}

DATA_WORDS = {
    "data", "sum", "sums", "acc", "value", "result", "old", "product", "coef", "weight", "sample",
    "samples", "word", "payload", "mem", "mix", "rf", "iq", "wdata", "rdata", "prdata", "pwdata", "spread", "total",
}

ASSIGNMENT = re.compile(
    r"^(?:assign\s+)?(?:[\w']+\s*:\s*)?"
    r"(?P<target>\{[^}]*\}|[A-Za-z_][\w$]*(?:\s*\[[^\]]*\])*(?:\.\w+)*)\s*(?P<op><=|=)(?!=)"
)

DECLARATION = re.compile(r"^(?:wire|reg|logic)\b")


def tokenize(text, offset):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            return None
        if match.lastgroup:
            kind = match.lastgroup
            tokens.append((kind, match.group(), offset + match.start(), offset + match.end()))
        position = match.end()
    return tokens


def strip_comment(text):
    cut = text.find("//")
    return text if cut < 0 else text[:cut]


def operand_end(token):
    return token[0] in ("name", "number", "macro") or token[1] in (")", "]", "}")


def bracket_depths(tokens):
    """Nesting inside selects and replication counts, where operators stay untouched."""
    depths = []
    depth = 0
    count_ends = set()
    for index, token in enumerate(tokens):
        if token[1] == "]" or index in count_ends:
            depth -= 1
        depths.append(depth)
        if token[1] == "[":
            depth += 1
        if token[1] == "{":
            end = replication_count_end(tokens, index)
            if end is not None:
                depth += 1
                count_ends.add(end)
    return depths


def replication_count_end(tokens, index):
    level = 0
    for position in range(index + 1, len(tokens)):
        text = tokens[position][1]
        if text in ("(", "["):
            level += 1
        elif text in (")", "]"):
            level -= 1
        elif level == 0 and text == "{":
            return position if position > index + 1 else None
        elif level == 0 and text in (",", "}"):
            return None
    return None


def primary_span(tokens, start, step):
    """Index range of the primary beginning at start, walking in direction step."""
    openers = {"(": ")", "[": "]", "{": "}"}
    closers = {value: key for key, value in openers.items()}
    index = start
    if step > 0:
        if index >= len(tokens):
            return None
        if tokens[index][1] in ("~", "!", "-", "+"):
            return None
        if tokens[index][1] in openers:
            index = match_forward(tokens, index, openers)
        elif tokens[index][0] not in ("name", "number", "macro"):
            return None
        while index + 1 < len(tokens) and tokens[index + 1][1] in ("[", "("):
            index = match_forward(tokens, index + 1, openers)
            if index is None:
                return None
        return (start, index)
    if index < 0:
        return None
    while tokens[index][1] == "]":
        index = match_backward(tokens, index, closers)
        if index is None or index == 0:
            return None
        index -= 1
    if tokens[index][1] in closers:
        index = match_backward(tokens, index, closers)
        if index is None:
            return None
        if index > 0 and tokens[index - 1][0] == "name" and tokens[index][1] == "(":
            index -= 1
    elif tokens[index][0] not in ("name", "number", "macro"):
        return None
    return (index, start)


def match_forward(tokens, index, openers):
    stack = []
    for position in range(index, len(tokens)):
        text = tokens[position][1]
        if text in openers:
            stack.append(openers[text])
        elif stack and text == stack[-1]:
            stack.pop()
            if not stack:
                return position
    return None


def match_backward(tokens, index, closers):
    stack = []
    for position in range(index, -1, -1):
        text = tokens[position][1]
        if text in closers:
            stack.append(closers[text])
        elif stack and text == stack[-1]:
            stack.pop()
            if not stack:
                return position
    return None


def replace(line, start, end, text):
    return line[:start] + text + line[end:]


# Operators, tried in this order

def op_reset_value(line, tokens, region):
    if not region["reset"] or region["kind"] != "assign":
        return None
    body = [token for token in tokens if token[1] != ";"]
    if not body:
        return None
    if len(body) == 1 and body[0][1] in ("1'b0", "1'b1"):
        flipped = "1'b1" if body[0][1] == "1'b0" else "1'b0"
        return replace(line, body[0][2], body[0][3], flipped)
    start, end = body[0][2], body[-1][3]
    return replace(line, start, end, "~(" + line[start:end] + ")")


def op_equality(line, tokens, region):
    for index, token in enumerate(tokens):
        if token[1] in ("==", "!=") and region["depths"][index] == 0:
            return replace(line, token[2], token[3], "!=" if token[1] == "==" else "==")
    return None


def op_relational(line, tokens, region):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for index, token in enumerate(tokens):
        if token[0] == "op" and token[1] in swap and region["depths"][index] == 0:
            return replace(line, token[2], token[3], swap[token[1]])
    return None


def op_logical(line, tokens, region):
    for index, token in enumerate(tokens):
        if token[1] in ("&&", "||") and region["depths"][index] == 0:
            return replace(line, token[2], token[3], "||" if token[1] == "&&" else "&&")
    return None


def op_bitwise(line, tokens, region):
    for index, token in enumerate(tokens):
        if region["depths"][index] > 0 or index == 0 or not operand_end(tokens[index - 1]):
            continue
        if token[1] in ("&", "|"):
            return replace(line, token[2], token[3], "|" if token[1] == "&" else "&")
    return None


TIGHTER = {"*", "/", "%", "**", "<<", ">>", "<<<", ">>>"}


def binary_operands(tokens, index):
    left = primary_span(tokens, index - 1, -1)
    right = primary_span(tokens, index + 1, 1)
    if left is None or right is None:
        return None
    before = tokens[left[0] - 1][1] if left[0] > 0 else ""
    after = tokens[right[1] + 1][1] if right[1] + 1 < len(tokens) else ""
    if before in TIGHTER or after in TIGHTER or before in ("-", "+", "~", "!"):
        return None
    return left, right


def op_subtraction(line, tokens, region):
    for index, token in enumerate(tokens):
        if token[1] != "-" or index == 0 or region["depths"][index] > 0 or not operand_end(tokens[index - 1]):
            continue
        spans = binary_operands(tokens, index)
        if spans is None:
            continue
        left, right = spans
        left_text = line[tokens[left[0]][2]:tokens[left[1]][3]]
        right_text = line[tokens[right[0]][2]:tokens[right[1]][3]]
        if left_text == right_text:
            continue
        start, end = tokens[left[0]][2], tokens[right[1]][3]
        return replace(line, start, end, right_text + " - " + left_text)
    return None


def op_sum_term(line, tokens, region):
    for index, token in enumerate(tokens):
        if token[1] != "+" or index == 0 or region["depths"][index] > 0 or not operand_end(tokens[index - 1]):
            continue
        spans = binary_operands(tokens, index)
        if spans is None:
            continue
        right = spans[1]
        start = tokens[index - 1][3]
        return replace(line, start, tokens[right[1]][3], "")
    return None


def step_literal(text):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match is None:
        if re.fullmatch(r"\d+", text):
            return str(int(text) + 1)
        return None
    size, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    limit = (1 << int(size)) if size else None
    value = value + 1 if limit is None or value + 1 < limit else value - 1
    if value < 0:
        return None
    rendered = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:X}"}[radix].format(value)
    if radix == 2 and size:
        rendered = rendered.zfill(len(digits.replace("_", "")))
    return "{}'{}{}{}".format(size, signed, base, rendered)


def op_constant(line, tokens, region):
    for index, token in enumerate(tokens):
        if token[0] != "number" or region["depths"][index] > 0:
            continue
        if index + 1 < len(tokens) and tokens[index + 1][1] == "{":
            continue
        stepped = step_literal(token[1])
        if stepped is not None:
            return replace(line, token[2], token[3], stepped)
    return None


def op_bit_index(line, tokens, region):
    for index in range(1, len(tokens) - 2):
        if tokens[index][1] != "[" or tokens[index + 2][1] != "]":
            continue
        if tokens[index - 1][0] != "name" or not re.fullmatch(r"\d+", tokens[index + 1][1]):
            continue
        value = int(tokens[index + 1][1])
        stepped = value - 1 if value > 0 else value + 1
        return replace(line, tokens[index + 1][2], tokens[index + 1][3], str(stepped))
    return None


def op_negate(line, tokens, region):
    body = [token for token in tokens if token[1] != ";"]
    if not body or "rst_n" in line:
        return None
    if region["kind"] == "if":
        if not region["closed"]:
            return None
        start, end = body[0][2], body[-1][3]
        return replace(line, start, end, "!(" + line[start:end] + ")")
    depth = 0
    for index, token in enumerate(body):
        if token[1] in ("(", "[", "{"):
            depth += 1
        elif token[1] in (")", "]", "}"):
            depth -= 1
        elif token[1] == "?" and depth == 0 and index > 0 and region["kind"] == "assign":
            start, end = body[0][2], body[index - 1][3]
            return replace(line, start, end, "!(" + line[start:end] + ")")
    logic = {"==", "!=", "<", "<=", ">", ">=", "&&", "||", "!"}
    if region["kind"] == "assign" and any(token[1] in logic for token in body):
        if sum(1 for token in body if token[1] == "(") != sum(1 for token in body if token[1] == ")"):
            return None
        start, end = body[0][2], body[-1][3]
        return replace(line, start, end, "!(" + line[start:end] + ")")
    return None


OPERATORS = [
    ("reset_value", op_reset_value),
    ("equality", op_equality),
    ("relational", op_relational),
    ("logical", op_logical),
    ("bitwise", op_bitwise),
    ("subtraction", op_subtraction),
    ("sum_term", op_sum_term),
    ("constant", op_constant),
    ("bit_index", op_bit_index),
    ("negate", op_negate),
]


def logic_region(code, continuing):
    """Where a mutation may act on this line, or None for a line without logic."""
    stripped = code.strip()
    indent = len(code) - len(code.lstrip())
    first = re.match(r"[`\w]+", stripped)
    word = first.group() if first else ""

    condition = re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(", stripped)
    if condition:
        start = indent + condition.end()
        depth = 1
        for position in range(start, len(code)):
            if code[position] == "(":
                depth += 1
            elif code[position] == ")":
                depth -= 1
                if depth == 0:
                    return {"kind": "if", "start": start, "end": position, "closed": True}
        return {"kind": "if", "start": start, "end": len(code.rstrip()), "closed": False}

    if continuing:
        return {"kind": "expression", "start": indent, "end": len(code.rstrip())}
    if word.startswith("`") or word in SKIP_WORDS or stripped.startswith("."):
        return None
    if re.match(r"\w+\s*(#\s*\(|\w+\s*\()", stripped):
        return None

    if DECLARATION.match(stripped):
        equals = re.search(r"(?<![=!<>])=(?!=)", stripped)
        if equals is None:
            return None
        names = re.findall(r"[A-Za-z_]\w*", stripped[:equals.start()])
        return {
            "kind": "assign",
            "start": indent + equals.end(),
            "end": len(code.rstrip()),
            "target": names[-1],
        }

    assignment = ASSIGNMENT.match(stripped)
    if assignment:
        return {
            "kind": "assign",
            "start": indent + assignment.end(),
            "end": len(code.rstrip()),
            "target": assignment.group("target"),
        }
    return None


def target_name(text):
    match = re.search(r"[A-Za-z_]\w*", text or "")
    return match.group() if match else ""


def classify(region, tokens, target, reset):
    if region["kind"] == "if" or reset:
        return "control"
    parts = set(target_name(target).lower().split("_"))
    if parts & DATA_WORDS and not parts & CONTROL_WORDS:
        return "datapath"
    if parts & CONTROL_WORDS:
        return "control"
    texts = {token[1] for token in tokens}
    if texts & {"==", "!=", "<", "<=", ">", ">=", "&&", "||", "?"}:
        return "control"

    # A step by a constant is a counter, arithmetic between signals is data
    signals = {token[1] for token in tokens if token[0] == "name" and not token[1].isupper()}
    if texts & {"+", "-", "*", "<<", ">>", ">>>", "<<<"} and len(signals) > 1:
        return "datapath"
    return "control"


def candidates(path):
    """Every line of a file with an applicable operator, as dictionaries."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = []
    in_block_comment = False
    in_header = False
    continuing = False
    target = ""
    depth = 0
    reset_depth = None
    for number, line in enumerate(lines, start=1):
        code = strip_comment(line)
        if in_block_comment:
            if "*/" in code:
                in_block_comment = False
            continue
        if "/*" in code:
            in_block_comment = "*/" not in code
            continue
        stripped = code.strip()
        if not stripped:
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            if stripped.endswith(");"):
                in_header = False
            continue

        reset = reset_depth is not None
        if "\t" not in line:
            region = logic_region(code, continuing)
        else:
            region = None
        if region is not None:
            region["reset"] = reset
            if region.get("target"):
                target = region["target"]
            elif not continuing:
                target = ""
            tokens = tokenize(code[region["start"]:region["end"]], region["start"])
            if tokens:
                region["depths"] = bracket_depths(tokens)
                for name, operator in OPERATORS:
                    mutated = operator(line, tokens, region)
                    if mutated is not None and mutated != line:
                        found.append({
                            "file": path,
                            "line": number,
                            "class": classify(region, tokens, target, reset),
                            "operator": name,
                            "old": line.strip(),
                            "new": mutated.strip(),
                        })
                        break

        # Statement and reset branch tracking
        if re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*rst_n\s*\)", stripped):
            reset_depth = depth
        for word in re.findall(r"\b(begin|end)\b", stripped):
            depth += 1 if word == "begin" else -1
            if reset_depth is not None and depth <= reset_depth:
                reset_depth = None
        if reset_depth is not None and stripped.startswith("end") and depth <= reset_depth:
            reset_depth = None
        ends = stripped.endswith(";") or stripped.endswith("begin") or stripped.endswith("end")
        opens = region is not None and region["kind"] in ("assign", "expression")
        continuing = (continuing or opens) and not ends
    return found


def changed_lines(path, revision):
    """Numbers of the lines of path that were added or changed since revision."""
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", "--", path],
                             capture_output=True, text=True)
    if tracked.returncode != 0:
        sys.exit("{}: not tracked by git, so its changes cannot be listed".format(path))
    result = subprocess.run(
        ["git", "diff", "--no-ext-diff", "--no-color", "-U0", revision, "--", path],
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        sys.exit("git diff {} -- {}: {}".format(revision, path, result.stderr.strip()))
    numbers = set()
    for text in result.stdout.splitlines():
        hunk = re.match(r"@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", text)
        if hunk:
            start = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            numbers.update(range(start, start + count))
    return numbers


def random_source(seed, directory):
    path = os.path.join(directory, "random")
    stream = hashlib.shake_256("dwd-mutants-{}".format(seed).encode()).digest(1 << 16)
    with open(path, "wb") as handle:
        handle.write(stream)
    return path


def shuffled(items, seed, directory):
    if not items:
        return []
    keys = ["{}:{}".format(item["file"], item["line"]) for item in items]
    result = subprocess.run(
        ["shuf", "--random-source=" + random_source(seed, directory)],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    order = {key: item for key, item in zip(keys, items)}
    return [order[key] for key in result.stdout.split()]


def read_rows(table):
    rows = []
    if not os.path.exists(table):
        return rows
    with open(table) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit("{}: malformed row: {}".format(table, text))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--share", type=int, required=True, help="mutants to draw")
    parser.add_argument("--control", type=int, help="how many of them in control logic")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--tests", required=True, help="make test names, space separated")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add", action="store_true", help="draw again for a unit with rows")
    parser.add_argument("--dry-run", action="store_true", help="print rows, leave the table")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only on lines added or changed since git revision REV")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if any(row["unit"] == args.unit for row in rows) and not args.add:
        sys.exit("{} already has rows in {}; use --add with a new seed".format(args.unit, args.table))
    taken = {(row["file"], row["line"]) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}

    found = []
    for path in args.files:
        items = [item for item in candidates(path) if (item["file"], str(item["line"])) not in taken]
        if args.changed_since:
            # Rows drawn before the change may have moved, so their text marks them too
            changed = changed_lines(path, args.changed_since)
            items = [item for item in items if item["line"] in changed and
                     (item["file"], item["old"]) not in taken_text]
        found += items
    if args.changed_since:
        counts = {kind: sum(1 for item in found if item["class"] == kind)
                  for kind in ("control", "datapath")}
        print("{}: {} control and {} datapath lines to mutate changed since {}".format(
            args.unit, counts["control"], counts["datapath"], args.changed_since), file=sys.stderr)
    control = args.control if args.control is not None else (args.share + 1) // 2
    wanted = {"control": control, "datapath": args.share - control}

    drawn = []
    with tempfile.TemporaryDirectory() as directory:
        for kind in ("control", "datapath"):
            pool = [item for item in found if item["class"] == kind]
            picked = shuffled(pool, "{}-{}-{}".format(args.unit, args.seed, kind), directory)[:wanted[kind]]
            if len(picked) < wanted[kind]:
                sys.exit("{}: only {} {} lines can be mutated".format(args.unit, len(pool), kind))
            drawn += picked

    numbers = [int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()]
    next_id = max(numbers, default=0) + 1
    lines = []
    for offset, item in enumerate(drawn):
        fields = [
            "M{:03d}".format(next_id + offset), args.unit, item["file"], str(item["line"]),
            item["class"], item["operator"], item["old"], item["new"], args.tests,
        ]
        lines.append("\t".join(fields))

    if args.dry_run:
        print("\n".join(lines))
        return
    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if fresh:
            handle.write(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
