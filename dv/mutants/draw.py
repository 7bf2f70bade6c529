#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "operator", "waiver"]

# The top level and the build wrappers are left out. So are the RAM wrappers, whose
# macro-mapping branches never elaborate in a unit simulation.
EXCLUDED_FILE = re.compile(r"^(atk_fh|atk_fh_\w+|atk_ram_\w+)\.v$")

SKIP_KEYWORDS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg", "integer", "genvar",
    "localparam", "parameter", "function", "endfunction", "task", "endtask", "for", "while",
    "repeat", "always", "initial", "generate", "endgenerate", "begin", "case", "casez",
    "casex", "endcase", "real", "logic", "signed", "assert", "property", "default_nettype",
}

CONTROL_NAME = re.compile(
    r"state|valid|ready|(^|_)en($|_)|enable|cnt|count|ptr|busy|done|req|grant|last$|full|empty"
    r"|pend|start|stall|credit|hold|flush|advance|err|ack|fire|sel|idle|wait|lock|init|clear"
    r"|restart|timer|phase|mode|beat|irq|active|drop|hit|miss|match|pop|push|take|accept|issue"
    r"|occ|level|stop|(^|_)win|owner|open|kill|skip|retry|turn|prio|mask|step|load|flag|drain"
    r"|(^|_)(we|re|wr|rd|go|set|run)($|_)",
    re.I,
)

TOKEN = re.compile(
    r"""
    (?P<ws>\s+)
   |(?P<num>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
   |(?P<id>[A-Za-z_][\w$]*)
   |(?P<macro>`\w+)
   |(?P<sys>\$\w+)
   |(?P<str>"(?:\\.|[^"\\])*")
   |(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|->
       |[-+*/%<>=!~&|^?:;,.\#@(){}\[\]'])
    """,
    re.X,
)

OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return f"{self.kind}:{self.text}"


def tokenize(code):
    tokens = []
    pos = 0
    while pos < len(code):
        match = TOKEN.match(code, pos)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "ws":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        pos = match.end()
    return tokens


def depths(tokens):
    """Bracket depth before every token, or None when the line is not balanced."""
    stack = []
    result = []
    for token in tokens:
        if token.kind == "op" and token.text in CLOSE:
            if not stack or OPEN[stack[-1]] != token.text:
                return None
            stack.pop()
            result.append(len(stack))
        else:
            result.append(len(stack))
            if token.kind == "op" and token.text in OPEN:
                stack.append(token.text)
    if stack:
        return None
    return result


def is_operand(token):
    return token.kind in ("id", "num", "macro") or (token.kind == "op" and token.text in CLOSE)


def is_constant(token):
    if token.kind in ("num", "macro"):
        return True
    return token.kind == "id" and token.text.upper() == token.text


# LITERALS

NUM_PARTS = re.compile(r"^(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def format_literal(width, signed, base, value, upper):
    radix = BASES[base.lower()]
    if radix == 2:
        digits = format(value, "b")
    elif radix == 8:
        digits = format(value, "o")
    elif radix == 10:
        digits = str(value)
    else:
        digits = format(value, "X" if upper else "x")
    return f"{width if width else ''}'{signed}{base}{digits}"


def literal_parts(text):
    match = NUM_PARTS.match(text)
    if not match:
        return None
    width = int(match.group(1).replace("_", "")) if match.group(1) else None
    value = int(match.group(4).replace("_", ""), BASES[match.group(3).lower()])
    upper = any(c.isupper() for c in match.group(4) if c.isalpha())
    return width, match.group(2), match.group(3), value, upper


def next_literal(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    parts = literal_parts(text)
    if parts is None:
        return None
    width, signed, base, value, upper = parts
    new_value = value + 1
    if width:
        new_value %= 1 << width
    return format_literal(width, signed, base, new_value, upper)


def opposite_literal(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    if re.fullmatch(r"\d[\d_]*", text):
        return "1" if int(text.replace("_", "")) == 0 else "0"
    parts = literal_parts(text)
    if parts is None or not parts[0]:
        return None
    width, signed, base, value, upper = parts
    new_value = (1 << width) - 1 if value == 0 else 0
    if new_value and width > 4 and base.lower() == "d":
        base = "h"
    return format_literal(width, signed, base, new_value, upper)


# OPERATORS
# Each returns the list of (start, end, replacement) edits on the code text. A region is
# the slice of tokens holding a condition or a right-hand side.

def region_text(code, tokens):
    return code[tokens[0].start:tokens[-1].end]


def op_invert_condition(code, region, depth, kind, in_reset):
    if kind != "cond":
        return []
    return [(region[0].start, region[-1].end, "!(" + region_text(code, region) + ")")]


def swap_tokens(region, table, binary_only=False):
    edits = []
    for index, token in enumerate(region):
        if token.kind != "op" or token.text not in table:
            continue
        if binary_only and (index == 0 or not is_operand(region[index - 1])):
            continue
        edits.append((token.start, token.end, table[token.text]))
    return edits


def op_swap_equality(code, region, depth, kind, in_reset):
    return swap_tokens(region, {"==": "!=", "!=": "==", "===": "!==", "!==": "==="})


def op_swap_relational(code, region, depth, kind, in_reset):
    return swap_tokens(region, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_swap_add_sub(code, region, depth, kind, in_reset):
    edits = []
    square = 0
    for index, token in enumerate(region):
        if token.kind == "op" and token.text == "[":
            square += 1
        elif token.kind == "op" and token.text == "]":
            square -= 1
        elif token.kind == "op" and token.text in ("+", "-") and square == 0:
            if index == 0 or index + 1 >= len(region) or not is_operand(region[index - 1]):
                continue
            # Parameter arithmetic such as a replication count only moves a width.
            if is_constant(region[index - 1]) and is_constant(region[index + 1]):
                continue
            edits.append((token.start, token.end, "-" if token.text == "+" else "+"))
    return edits


def op_swap_and_or(code, region, depth, kind, in_reset):
    return swap_tokens(region, {"&": "|", "|": "&", "&&": "||", "||": "&&"}, binary_only=True)


def op_swap_shift(code, region, depth, kind, in_reset):
    return swap_tokens(region, {"<<": ">>", ">>": "<<"}, binary_only=True)


def op_xor_to_or(code, region, depth, kind, in_reset):
    return swap_tokens(region, {"^": "|"}, binary_only=True)


def top_level(region, depth):
    base = depth[0]
    return [index for index, token in enumerate(region)
            if depth[index] == base and token.kind == "op"]


def op_drop_and_term(code, region, depth, kind, in_reset):
    tops = [(index, region[index].text) for index in top_level(region, depth)]
    texts = [text for _, text in tops]
    if "&&" in texts and not {"||", "?"} & set(texts):
        separator = "&&"
    elif "&" in texts and not {"|", "^", "~^", "^~", "&&", "||", "?"} & set(texts):
        separator = "&"
    else:
        return []
    cuts = [index for index, text in tops
            if text == separator and index > 0 and is_operand(region[index - 1])]
    if not cuts:
        return []
    bounds = [-1] + cuts + [len(region)]
    terms = [(bounds[n] + 1, bounds[n + 1] - 1) for n in range(len(bounds) - 1)]
    edits = []
    for drop in range(len(terms)):
        kept = [code[region[first].start:region[last].end]
                for n, (first, last) in enumerate(terms) if n != drop]
        edits.append((region[0].start, region[-1].end, f" {separator} ".join(kept)))
    return edits


def op_change_constant(code, region, depth, kind, in_reset):
    if in_reset:
        return []
    edits = []
    square = 0
    for index, token in enumerate(region):
        if token.kind == "op" and token.text == "[":
            square += 1
        elif token.kind == "op" and token.text == "]":
            square -= 1
        elif token.kind == "num" and square == 0:
            following = region[index + 1] if index + 1 < len(region) else None
            if following is not None and following.kind == "op" and following.text == "{":
                continue
            replacement = next_literal(token.text)
            if replacement and replacement != token.text:
                edits.append((token.start, token.end, replacement))
    return edits


def op_swap_ternary_arms(code, region, depth, kind, in_reset):
    if kind != "assign":
        return []
    tops = top_level(region, depth)
    questions = [index for index in tops if region[index].text == "?"]
    colons = [index for index in tops if region[index].text == ":"]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return []
    question, colon = questions[0], colons[0]
    if question == 0 or colon == question + 1 or colon == len(region) - 1:
        return []
    condition = code[region[0].start:region[question - 1].end]
    first = code[region[question + 1].start:region[colon - 1].end]
    second = code[region[colon + 1].start:region[-1].end]
    if first == second:
        return []
    return [(region[0].start, region[-1].end, f"{condition} ? {second} : {first}")]


def op_stuck_reset_value(code, region, depth, kind, in_reset):
    if not in_reset or kind != "assign":
        return []
    texts = [token.text for token in region]
    if len(region) == 1 and region[0].kind == "num":
        target = region[0]
    elif (len(region) == 5 and texts[0] == "{" and texts[2] == "{" and texts[4] == "}"
          and region[3].kind == "num"):
        target = region[3]
    elif (len(region) == 6 and texts[0] == "{" and texts[2] == "{" and texts[4:] == ["}", "}"]
          and region[3].kind == "num"):
        target = region[3]
    else:
        return []
    replacement = opposite_literal(target.text)
    if not replacement or replacement == target.text:
        return []
    return [(target.start, target.end, replacement)]


OPERATORS = {
    "invert_condition": op_invert_condition,
    "swap_equality": op_swap_equality,
    "swap_relational": op_swap_relational,
    "swap_add_sub": op_swap_add_sub,
    "swap_and_or": op_swap_and_or,
    "drop_and_term": op_drop_and_term,
    "change_constant": op_change_constant,
    "swap_ternary_arms": op_swap_ternary_arms,
    "stuck_reset_value": op_stuck_reset_value,
    "swap_shift": op_swap_shift,
    "xor_to_or": op_xor_to_or,
}


def read_operators(path):
    names = []
    for line in path.read_text().splitlines()[1:]:
        if not line.strip():
            continue
        name = line.split("\t")[0]
        if name not in OPERATORS:
            sys.exit(f"draw: unknown operator {name} in {path}")
        names.append(name)
    return names


# STATEMENT RECOGNITION

def strip_comment(text, in_block):
    """Code of one line without comments, and whether a block comment is still open."""
    out = []
    pos = 0
    while pos < len(text):
        if in_block:
            close = text.find("*/", pos)
            if close < 0:
                return "".join(out), True
            pos = close + 2
            in_block = False
            continue
        if text.startswith("//", pos):
            break
        if text.startswith("/*", pos):
            in_block = True
            pos += 2
            continue
        if text[pos] == '"':
            close = pos + 1
            while close < len(text) and text[close] != '"':
                close += 2 if text[close] == "\\" else 1
            out.append(text[pos:close + 1])
            pos = close + 1
            continue
        out.append(text[pos])
        pos += 1
    return "".join(out), in_block


def signal_condition(region, genvars):
    """A condition on parameters and genvars alone is settled at elaboration and is left alone."""
    return any(token.kind == "id" and token.text.upper() != token.text
               and token.text not in genvars for token in region)


def find_assignment(tokens, depth, first):
    for index in range(first, len(tokens)):
        token = tokens[index]
        if depth[index] == 0 and token.kind == "op" and token.text in ("=", "<="):
            return index
        if depth[index] == 0 and token.kind == "op" and token.text in (";", "?"):
            return None
    return None


def parse_statement(tokens, depth, first):
    """Recognize an assignment starting at tokens[first]: (lhs name, region start, end)."""
    if first >= len(tokens) or tokens[-1].text != ";" or depth[-1] != 0:
        return None
    if tokens[first].kind == "id" and tokens[first].text == "assign":
        first += 1
    if first >= len(tokens) or not (tokens[first].kind == "id" or tokens[first].text == "{"):
        return None
    if tokens[first].kind == "id" and tokens[first].text in SKIP_KEYWORDS | {"if", "else"}:
        return None
    operator = find_assignment(tokens, depth, first)
    if operator is None or operator + 1 >= len(tokens) - 1:
        return None
    for index in range(operator + 1, len(tokens) - 1):
        if depth[index] == 0 and tokens[index].text == ";":
            return None
    name = next((t.text for t in tokens[first:operator] if t.kind == "id"), "")
    return name, operator + 1, len(tokens) - 1


def base_name(name):
    return re.sub(r"_(reg|next|q|d)$", "", name)


def classify(kind, name, scalars):
    """Conditions, case items and single-bit targets are control, and so are counters,
    pointers and states recognized by name. Everything else is data."""
    if kind in ("cond", "label") or name in scalars:
        return "control"
    return "control" if CONTROL_NAME.search(base_name(name)) else "data"


DECLARATION = re.compile(r"^\s*(?:(?:input|output|inout)\s+)?(?:wire|reg|logic)\b(.*)$")


def scalar_names(lines):
    """Names declared without a packed range in one file."""
    names = set()
    in_block = False
    for text in lines:
        code, in_block = strip_comment(text, in_block)
        match = DECLARATION.match(code)
        if not match:
            continue
        rest = re.sub(r"^\s*signed\b", "", match.group(1)).strip()
        if rest.startswith("["):
            continue
        for piece in rest.split("=")[0].split(","):
            word = re.match(r"\s*([A-Za-z_]\w*)", piece)
            if word:
                names.add(word.group(1))
    return names


def analyse_line(code, scalars, genvars):
    """Kind, class, region tokens, region depths and target name of a statement line, or None."""
    tokens = tokenize(code)
    if not tokens:
        return None
    depth = depths(tokens)
    if depth is None:
        return None
    first = 0
    while first < len(tokens) and tokens[first].text in ("end", "else"):
        first += 1
    if first >= len(tokens):
        return None
    head = tokens[first]
    if head.kind in ("macro", "sys") or (head.kind == "op" and head.text not in ("{",)):
        return None

    if head.text == "if":
        if first + 1 >= len(tokens) or tokens[first + 1].text != "(":
            return None
        close = next((index for index in range(first + 2, len(tokens))
                      if depth[index] == depth[first + 1] and tokens[index].text == ")"), None)
        if close is None or close == first + 2:
            return None
        region = tokens[first + 2:close]
        rest = [token.text for token in tokens[close + 1:]]
        if rest and rest[0] != "begin" and rest[-1] != ";":
            return None
        if not signal_condition(region, genvars):
            return None
        # The reset branch itself is left to the reset value operator.
        if all(token.text in ("rst", "axi_rst", "||") for token in region):
            return "reset", "control", region, depth[first + 2:close], ""
        return "cond", "control", region, depth[first + 2:close], ""

    if head.kind == "id" and head.text in SKIP_KEYWORDS:
        return None

    # Case item: labels up to a top-level colon, then nothing, begin or one statement.
    colon = None
    for index in range(first, len(tokens)):
        if depth[index] != 0:
            continue
        text = tokens[index].text
        if text in ("=", "<=", "?", ";"):
            break
        if text == ":":
            colon = index
            break
    if colon is not None:
        if colon == first:
            return None
        labels = tokens[first:colon]
        rest = tokens[colon + 1:]
        if rest and rest[0].text == "begin" or not rest:
            if labels[0].text == "default":
                return None
            return "label", "control", labels, depth[first:colon], ""
        statement = parse_statement(tokens, depth, colon + 1)
        if statement is None:
            return None
        name, start, end = statement
        return "assign", classify("assign", name, scalars), tokens[start:end], depth[start:end], name

    statement = parse_statement(tokens, depth, first)
    if statement is None:
        return None
    name, start, end = statement
    return "assign", classify("assign", name, scalars), tokens[start:end], depth[start:end], name


def scan_file(path, relative, operators):
    """Every mutable line of one RTL file with the edits each operator offers."""
    lines = path.read_text().splitlines()
    scalars = scalar_names(lines)
    genvars = set()
    for text in lines:
        for match in re.finditer(r"\bgenvar\s+([\w\s,]+?);", text):
            genvars.update(name.strip() for name in match.group(1).split(","))
        for match in re.finditer(r"\bfor\s*\(\s*genvar\s+(\w+)", text):
            genvars.add(match.group(1))
    candidates = []
    in_block = False
    conditional = 0  # depth of `ifdef and `ifndef
    translate_off = False
    begin_depth = 0
    reset_floors = []

    for number, text in enumerate(lines, start=1):
        if "translate_off" in text:
            translate_off = True
        if "translate_on" in text:
            translate_off = False
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b", stripped)
        if directive:
            word = directive.group(1)
            if word in ("ifdef", "ifndef"):
                conditional += 1
            elif word == "endif":
                conditional -= 1
            continue
        tokens = tokenize(stripped) if stripped else []
        if tokens is None:
            tokens = []

        in_reset = bool(reset_floors) and begin_depth > reset_floors[-1]
        usable = stripped and conditional == 0 and not translate_off
        result = analyse_line(stripped, scalars, genvars) if usable else None

        # Reset branches open on an if whose condition names rst or axi_rst.
        words = [token.text for token in tokens]
        opens_reset = (result is not None and result[0] in ("cond", "reset")
                       and any(t.text in ("rst", "axi_rst") for t in result[2])
                       and "begin" in words)

        pushed = False
        for token in tokens:
            if token.kind != "id":
                continue
            if token.text == "begin":
                if opens_reset and not pushed:
                    reset_floors.append(begin_depth)
                    pushed = True
                begin_depth += 1
            elif token.text == "end":
                begin_depth -= 1
                if reset_floors and begin_depth <= reset_floors[-1]:
                    reset_floors.pop()

        if result is None or result[0] == "reset":
            continue
        kind, line_class, region, region_depth, name = result
        offers = {}
        for operator in operators:
            edits = OPERATORS[operator](stripped, region, region_depth, kind, in_reset)
            edits = [edit for edit in edits
                     if stripped[:edit[0]] + edit[2] + stripped[edit[1]:] != stripped]
            if edits:
                offers[operator] = edits
        if not offers:
            continue
        candidates.append({
            "file": relative,
            "line": number,
            "text": text.strip(),
            "code": stripped,
            "kind": kind,
            "class": line_class,
            "offers": offers,
        })
    return candidates


# UNITS AND TESTS

FLIST = re.compile(r"\bdv/[\w/.-]+\.f\b")
SCRIPT = re.compile(r"\bdv/[\w/.-]+\.py\b")


def read_units(root):
    """Unit tests of dv/tests.mk as (unit, file lists). Besides the UNIT_TESTS list, a target
    test-NAME with a recipe of its own counts, with the file lists its recipe or its scripts name."""
    text = (root / "dv" / "tests.mk").read_text().replace("\\\n", " ")
    names = []
    lists = {}
    recipes = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"\s*UNIT_TESTS\s*:?=\s*(.*)$", line)
        if match:
            names = match.group(1).split()
        match = re.match(r"\s*UNIT_F_(\w+)\s*:?=\s*(\S+)", line)
        if match:
            lists[match.group(1)] = [match.group(2)]
        match = re.match(r"^test-([\w-]+)\s*:(?!=)", line)
        if match:
            current = match.group(1)
            recipes[current] = []
        elif line.startswith("\t") and current:
            recipes[current].append(line)
        elif line.strip() and not line.startswith(("\t", "ifeq", "else", "endif", "ifneq")):
            current = None
    units = [(name, lists[name]) for name in names if name in lists]
    for name, recipe in recipes.items():
        if name in names:
            continue
        found = []
        body = "\n".join(recipe)
        for script in SCRIPT.findall(body):
            if (root / script).is_file():
                body += "\n" + (root / script).read_text()
        for flist in FLIST.findall(body):
            if (root / flist).is_file() and flist not in found:
                found.append(flist)
        if found:
            units.append((name, found))
    return units


def file_list(root, flist):
    files = []
    for line in (root / flist).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("-", "//", "+")):
            files.append(line)
    return files


def unit_files(root):
    """Map every drawable rtl/*.v file to one unit. The library unit owns what it lists."""
    owner = {}
    units = read_units(root)
    for name, flists in sorted(units, key=lambda unit: unit[0] != "lib"):
        for entry in [entry for flist in flists for entry in file_list(root, flist)]:
            if not entry.startswith("rtl/") or not entry.endswith(".v"):
                continue
            if EXCLUDED_FILE.match(Path(entry).name):
                continue
            owner.setdefault(entry, name)
    unowned = sorted(
        f"rtl/{path.name}" for path in (root / "rtl").glob("*.v")
        if not EXCLUDED_FILE.match(path.name) and f"rtl/{path.name}" not in owner)
    return [name for name, _ in units], owner, unowned


# DRAW

def random_source(seed, path):
    """A fixed byte stream for shuf, made from the seed alone."""
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = []
    for counter in range(1 << 15):
        blocks.append(hashlib.sha256(f"atka-fh mutants {seed} {counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, source):
    with tempfile.NamedTemporaryFile("w", delete=False, suffix=".txt") as handle:
        handle.write("".join(item + "\n" for item in items))
        name = handle.name
    try:
        out = subprocess.run(["shuf", f"--random-source={source}", name],
                             check=True, capture_output=True, text=True).stdout
    finally:
        Path(name).unlink()
    return out.splitlines()


def quotas(total, counts, order):
    """Largest-remainder split of total in proportion to counts, ties in unit order."""
    available = sum(counts.values())
    if available == 0:
        return {unit: 0 for unit in order}
    exact = {unit: total * counts.get(unit, 0) / available for unit in order}
    share = {unit: int(exact[unit]) for unit in order}
    left = min(total, available) - sum(share.values())
    ranked = sorted(order, key=lambda unit: (-(exact[unit] - share[unit]), order.index(unit)))
    for unit in ranked[:left]:
        share[unit] += 1
    return share


def pick(seed, candidate, operators):
    digest = hashlib.sha256(f"{seed}:{candidate['file']}:{candidate['line']}".encode()).digest()
    names = [name for name in operators if name in candidate["offers"]]
    operator = names[int.from_bytes(digest[:8], "big") % len(names)]
    edits = candidate["offers"][operator]
    start, end, replacement = edits[int.from_bytes(digest[8:16], "big") % len(edits)]
    code = candidate["code"]
    new_code = code[:start] + replacement + code[end:]
    return operator, candidate["text"].replace(code, new_code, 1)


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults for the mutant table.")
    parser.add_argument("--seed", required=True, help="seed of the draw")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--data", type=int, default=15, help="data lines to draw")
    parser.add_argument("--root", type=Path, default=ROOT, help="source tree")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--operators", type=Path, default=HERE / "operators.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants",
                        help="folder for the random source")
    parser.add_argument("--add", action="store_true",
                        help="append a later draw to an existing table")
    parser.add_argument("--units", default="",
                        help="draw only for these units (default every unit)")
    parser.add_argument("--candidates", type=Path, help="write every candidate line here")
    args = parser.parse_args()

    existing = read_table(args.table)
    if args.table.exists() and not args.add:
        sys.exit(f"draw: {args.table} exists; a later draw only adds rows (--add)")

    root = args.root.resolve()
    operators = read_operators(args.operators)
    order, owner, unowned = unit_files(root)
    tests = {unit: f"test-{unit}" for unit in order}
    chosen = args.units.split() or order
    unknown = [unit for unit in chosen if unit not in order]
    if unknown:
        sys.exit(f"draw: no unit test named {' '.join(unknown)}")
    drawn_units = [unit for unit in order if unit in chosen]
    taken = {(row["file"], int(row["line"])) for row in existing}

    pool = {"control": {unit: [] for unit in order}, "data": {unit: [] for unit in order}}
    for relative in sorted(owner):
        for candidate in scan_file(root / relative, relative, operators):
            if (candidate["file"], candidate["line"]) in taken:
                continue
            pool[candidate["class"]][owner[relative]].append(candidate)

    if args.candidates:
        with args.candidates.open("w") as handle:
            for line_class in ("control", "data"):
                for unit in order:
                    for candidate in pool[line_class][unit]:
                        handle.write("\t".join([
                            unit, candidate["file"], str(candidate["line"]), line_class,
                            ",".join(candidate["offers"]), escape(candidate["text"])]) + "\n")

    source = random_source(args.seed, args.work / f"random-source-{args.seed}.bin")
    drawn = []
    summary = []
    for line_class, total in (("control", args.control), ("data", args.data)):
        counts = {unit: len(pool[line_class][unit]) for unit in drawn_units}
        share = quotas(total, counts, drawn_units)
        summary.append(f"{line_class} " + ", ".join(
            f"{unit} {share[unit]}/{counts[unit]}" for unit in drawn_units))
        for unit in drawn_units:
            if share[unit] == 0:
                continue
            by_key = {f"{c['file']}:{c['line']}": c for c in pool[line_class][unit]}
            for key in shuffled(sorted(by_key), source)[:share[unit]]:
                drawn.append((unit, by_key[key]))

    drawn.sort(key=lambda item: (order.index(item[0]), item[1]["file"], item[1]["line"]))
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    rows = []
    for unit, candidate in drawn:
        operator, new_text = pick(args.seed, candidate, operators)
        rows.append([f"M{next_id:02d}", unit, candidate["file"], str(candidate["line"]),
                     escape(candidate["text"]), escape(new_text), candidate["class"],
                     tests[unit], operator, ""])
        next_id += 1

    with args.table.open("a") as handle:
        if not existing and not args.add:
            handle.write(
                "# Deliberate test bugs. Each row is a planted fault that run.py applies to a copy\n"
                "# of rtl/ and runs against the named test. No row is ever applied to the product.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write(f"# draw seed {args.seed}: lines drawn/candidates per unit, "
                     + "; ".join(summary) + "\n")
        if unowned:
            handle.write("# not drawn, no unit test lists them: " + " ".join(unowned) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")

    for line in summary:
        print(f"draw: {line}")
    if unowned:
        print("draw: no unit test lists " + " ".join(unowned))
    print(f"draw: {len(rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
