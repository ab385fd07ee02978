# Fixed, ordered list of one-line mutation operators
import re

BASED_LITERAL = re.compile(r"(\d+)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-FxXzZ?_]+)")
STRING = re.compile(r'"(?:\\.|[^"\\])*"')
BLOCK_COMMENT = re.compile(r"/\*.*?\*/")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def mask(code):
    """Blank out strings and based literals so that operators never match inside them."""
    masked = BLOCK_COMMENT.sub(lambda m: " " * len(m.group(0)), code)
    masked = STRING.sub(lambda m: '"' + "_" * (len(m.group(0)) - 2) + '"', masked)
    return BASED_LITERAL.sub(lambda m: "#" * len(m.group(0)), masked)


def range_spans(code):
    """Spans of [...] groups that hold a part-select colon at their own level."""
    spans, stack = [], []
    for index, char in enumerate(code):
        if char == "[":
            stack.append([index, False])
        elif char == ":" and stack:
            stack[-1][1] = True
        elif char == "]" and stack:
            start, has_colon = stack.pop()
            if has_colon:
                spans.append((start, index))
    return spans


def in_spans(position, spans):
    return any(start < position < end for start, end in spans)


LEAD = re.compile(r"\s*(?:end\s+)?(?:else\s+)?(?:begin\s+)?")
ASSIGN_OPS = ("<=", "+=", "-=", "|=", "&=", "^=", "=")


def _close(text, start):
    """Index just past the bracket group that opens at text[start]."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif stack and char == stack[-1]:
            stack.pop()
            if not stack:
                return index + 1
    return None


def _skip_label(masked, position):
    """Position after a case item label such as IDLE: or 3'(Base):, else position."""
    index, depth = position, 0
    while index < len(masked):
        char = masked[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in "?=<;":
            return position
        elif depth == 0 and char == ":":
            if masked.startswith("::", index):
                index += 2
                continue
            index += 1
            while index < len(masked) and masked[index].isspace():
                index += 1
            return index
        index += 1
    return position


def lvalue_span(masked):
    """(start, end) of the assigned target and its assignment operator, or None."""
    position = LEAD.match(masked).end()
    if re.match(r"if\s*\(", masked[position:]):
        after = _close(masked, masked.index("(", position))
        if after is None:
            return None
        position = after + len(masked[after:]) - len(masked[after:].lstrip())
        if masked.startswith("begin", position):
            return None
    position = _skip_label(masked, position)
    found = re.match(r"assign\s+", masked[position:])
    if found:
        position += found.end()
    start = position
    if masked[position : position + 1] == "{":
        position = _close(masked, position)
    else:
        found = re.match(r"[A-Za-z_][\w$]*", masked[position:])
        if found is None:
            return None
        position += found.end()
        while position is not None:
            rest = masked[position:]
            gap = len(rest) - len(rest.lstrip())
            if rest.lstrip().startswith("["):
                position = _close(masked, position + gap)
            elif re.match(r"\.[A-Za-z_]", rest):
                position += re.match(r"\.[A-Za-z_]\w*", rest).end()
            else:
                break
    if position is None:
        return None
    rest = masked[position:]
    position += len(rest) - len(rest.lstrip())
    for operator in ASSIGN_OPS:
        if masked.startswith(operator, position) and not masked.startswith("==", position):
            return start, position + len(operator)
    return None


def cast_groups(masked):
    """Spans of parenthesized width expressions such as (Bits + 1)'(x)."""
    spans = []
    for index, char in enumerate(masked):
        if char == "(":
            after = _close(masked, index)
            if after is not None and masked[after : after + 1] == "'":
                spans.append((index, after - 1))
    return spans


def constant_before(masked, position):
    return re.search(r"(\b[A-Z]\w*|\b\d+|#+)\s*$", masked[:position]) is not None


def _toggle(pattern, table):
    def apply(code, masked):
        found = re.search(pattern, masked)
        if found is None:
            return None
        return code[: found.start()] + table[found.group(0)] + code[found.end() :]

    return apply


def _plus_minus_one(code, masked):
    spans = range_spans(masked) + cast_groups(masked)
    for found in re.finditer(r"([+-])(\s*)(1\b|#+)", masked):
        if in_spans(found.start(), spans) or constant_before(masked, found.start()):
            continue
        literal = code[found.start(3) : found.end(3)]
        if found.group(3).startswith("#"):
            parsed = BASED_LITERAL.fullmatch(literal)
            if parsed is None or _literal_value(parsed) != 1:
                continue
        if found.group(1) == "+" and re.search(r"[=(,?:]\s*$|^\s*$", masked[: found.start()]):
            continue
        sign = "-" if found.group(1) == "+" else "+"
        return code[: found.start()] + sign + code[found.start() + 1 :]
    return None


def _drop_negation(code, masked):
    for found in re.finditer(r"!(?!=)|~(?![&|^])", masked):
        return code[: found.start()] + code[found.end() :]
    return None


def _literal_value(parsed):
    digits = parsed.group(4).replace("_", "")
    if re.search(r"[xXzZ?]", digits):
        return None
    return int(digits, BASES[parsed.group(3).lower()])


def _format_literal(parsed, value, text):
    base = parsed.group(3)
    digits = parsed.group(4).replace("_", "")
    spec = {"b": "b", "o": "o", "d": "d", "h": "x"}[base.lower()]
    body = format(value, spec)
    if base.lower() != "d":
        body = body.zfill(len(digits))
    if base == "H" or (base == "h" and digits.isupper()):
        body = body.upper()
    prefix = text[: parsed.start(4) - parsed.start(0)]
    return prefix + body


def _off_by_one(code, masked):
    spans = range_spans(masked) + cast_groups(masked)
    for found in re.finditer(r"#+|(?<![\w.$'])\d+(?![\w.'{])", masked):
        if in_spans(found.start(), spans):
            continue
        text = code[found.start() : found.end()]
        if found.group(0).startswith("#"):
            parsed = BASED_LITERAL.fullmatch(text)
            if parsed is None:
                continue
            value = _literal_value(parsed)
            if value is None:
                continue
            size = int(parsed.group(1)) if parsed.group(1) else 32
            if size == 1:
                continue
            value = value + 1 if value + 1 < (1 << size) else value - 1
            new = _format_literal(parsed, value, text)
        else:
            new = str(int(text) + 1)
        return code[: found.start()] + new + code[found.end() :]
    return None


def _ternary_swap(code, masked):
    question = masked.find("?")
    if question < 0:
        return None
    depth, nested, colon = 0, 0, None
    for index in range(question + 1, len(masked)):
        char = masked[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return None
        elif char == "?" and depth == 0:
            nested += 1
        elif char == ":" and depth == 0:
            if nested:
                nested -= 1
            else:
                colon = index
                break
    if colon is None:
        return None
    depth, end = 0, None
    for index in range(colon + 1, len(masked)):
        char = masked[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif char in ";," and depth == 0:
            end = index
            break
    if end is None:
        return None
    then_arm, else_arm = code[question + 1 : colon], code[colon + 1 : end]
    if not then_arm.strip() or not else_arm.strip() or then_arm.strip() == else_arm.strip():
        return None

    def swap(arm, text):
        lead = arm[: len(arm) - len(arm.lstrip())]
        trail = arm[len(arm.rstrip()) :]
        return lead + text + trail

    return (
        code[: question + 1]
        + swap(then_arm, else_arm.strip())
        + ":"
        + swap(else_arm, then_arm.strip())
        + code[end:]
    )


def _bit_constant(code, masked):
    for found in re.finditer(r"(?<![\w'])1'([bB])([01])(?![\w])", code):
        if masked[found.start()] != "#":
            continue
        flipped = "0" if found.group(2) == "1" else "1"
        return code[: found.start(2)] + flipped + code[found.end(2) :]
    return None


def _fill_constant(code, masked):
    for found in re.finditer(r"(?<![\w'])'([01])(?![\w'])", masked):
        flipped = "0" if found.group(1) == "1" else "1"
        return code[: found.start(1)] + flipped + code[found.end(1) :]
    return None


# Name, description and rewrite of the code part of a line; the first that applies is used
OPERATORS = [
    ("eq", "== <-> !=", _toggle(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("lt", "< <-> <=", _toggle(r"(?<![<])<=(?!=)|(?<![<])<(?![<=\-])", {"<": "<=", "<=": "<"})),
    ("gt", "> <-> >=", _toggle(r"(?<![>\-=|])>=|(?<![>\-=|])>(?![>=])", {">": ">=", ">=": ">"})),
    ("and_or", "&& <-> ||", _toggle(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("plus_minus_one", "+ 1 <-> - 1", _plus_minus_one),
    ("drop_not", "~ or ! removed", _drop_negation),
    ("bit_const", "1'b1 <-> 1'b0", _bit_constant),
    ("fill_const", "'1 <-> '0", _fill_constant),
    ("off_by_one", "constant + 1 (- 1 where + 1 overflows)", _off_by_one),
    ("bit_and_or", "| <-> &", _toggle(r"(?<![|&~])[|&](?![|&=>\-])", {"|": "&", "&": "|"})),
    ("xor_or", "^ -> |", _toggle(r"(?<![~])\^(?![~])", {"^": "|"})),
    ("ternary_swap", "swap the arms of ?:", _ternary_swap),
]


def split_comment(line):
    """(code, comment) of one line, ignoring // inside strings."""
    in_string = False
    index = 0
    while index < len(line):
        char = line[index]
        if char == '"' and (index == 0 or line[index - 1] != "\\"):
            in_string = not in_string
        elif not in_string and line.startswith("//", index):
            return line[:index], line[index:]
        index += 1
    return line, ""


def mutate(line):
    """(operator name, mutated line) for the first operator that applies, or None."""
    code, comment = split_comment(line)
    masked = mask(code)
    target = lvalue_span(masked)
    if target:
        masked = masked[: target[0]] + " " * (target[1] - target[0]) + masked[target[1] :]
    for name, _, apply in OPERATORS:
        new_code = apply(code, masked)
        if new_code is not None and new_code != code:
            return name, new_code + comment
    return None
