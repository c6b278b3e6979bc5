"""Cell functions and flops of the ASAP7 Liberty files as SystemVerilog text."""

import gzip
import re

OPEN, CLOSE, NOT, POSTFIX_NOT, AND, OR, XOR, CONSTANT, NAME = range(9)
TOKEN = re.compile(r"\s*(?:(\()|(\))|(!)|(')|([*&])|([+|])|(\^)|([01])\b|([A-Za-z_][A-Za-z0-9_]*))")


class LibertyError(Exception):
    pass


def open_text(path):
    if str(path).endswith(".gz"):
        return gzip.open(path, "rt")
    return open(path)


# LIBERTY GROUPS
def parse_groups(text):
    """Tree of (kind, name, attributes, children) from Liberty text, comments removed."""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = text.replace("\\\n", " ")
    root = ("root", "", {}, [])
    stack = [root]
    # a simple attribute may end at the line end without its semicolon
    pattern = re.compile(r'\s*(?:([A-Za-z_][\w]*)\s*\(([^)]*)\)\s*\{|\}|([A-Za-z_][\w]*)\s*:\s*("[^"]*"|[^;\n]*?)[ \t]*(?:;|\n)'
                         r'|([A-Za-z_][\w]*)\s*\(([^)]*)\)\s*;)', re.S)
    position = 0
    while position < len(text):
        match = pattern.match(text, position)
        if not match:
            if text[position:].strip():
                raise LibertyError(f"cannot parse Liberty text near: {text[position:position + 80]!r}")
            break
        position = match.end()
        if match.group(1):
            group = (match.group(1), match.group(2).strip().strip('"'), {}, [])
            stack[-1][3].append(group)
            stack.append(group)
        elif match.group(0).strip() == "}":
            stack.pop()
            if not stack:
                raise LibertyError("unbalanced braces in Liberty text")
        elif match.group(3):
            stack[-1][2][match.group(3)] = match.group(4).strip().strip('"')
    if len(stack) != 1:
        raise LibertyError("unterminated group in Liberty text")
    return root


# BOOLEAN FUNCTIONS
def translate(function):
    """Liberty Boolean function as a SystemVerilog expression."""
    tokens = []
    position = 0
    while position < len(function):
        if not function[position:].strip():
            break
        match = TOKEN.match(function, position)
        if not match:
            raise LibertyError(f"cannot parse function {function!r}")
        tokens.append(next((index, text) for index, text in enumerate(match.groups()) if text is not None))
        position = match.end()
    expression, rest = _or(tokens)
    if rest:
        raise LibertyError(f"trailing tokens in function {function!r}")
    return expression


def _or(tokens):
    left, tokens = _xor(tokens)
    while tokens and tokens[0][0] == OR:
        right, tokens = _xor(tokens[1:])
        left = f"({left} | {right})"
    return left, tokens


def _xor(tokens):
    left, tokens = _and(tokens)
    while tokens and tokens[0][0] == XOR:
        right, tokens = _and(tokens[1:])
        left = f"({left} ^ {right})"
    return left, tokens


def _and(tokens):
    left, tokens = _unary(tokens)
    while tokens and tokens[0][0] in (AND, OPEN, NOT, CONSTANT, NAME):
        # adjacent operands are an AND in Liberty
        if tokens[0][0] == AND:
            tokens = tokens[1:]
        right, tokens = _unary(tokens)
        left = f"({left} & {right})"
    return left, tokens


def _unary(tokens):
    if not tokens:
        raise LibertyError("function ends early")
    kind, text = tokens[0]
    if kind == NOT:
        operand, tokens = _unary(tokens[1:])
        expression = f"~{operand}"
    elif kind == OPEN:
        expression, tokens = _or(tokens[1:])
        if not tokens or tokens[0][0] != CLOSE:
            raise LibertyError("unbalanced parentheses in function")
        tokens = tokens[1:]
    elif kind == CONSTANT:
        expression, tokens = f"1'b{text}", tokens[1:]
    elif kind == NAME:
        expression, tokens = text, tokens[1:]
    else:
        raise LibertyError(f"unexpected {text!r} in function")
    while tokens and tokens[0][0] == POSTFIX_NOT:
        expression, tokens = f"~{expression}", tokens[1:]
    return expression, tokens


def edge(expression):
    """Event control of an active-high asynchronous expression of one pin."""
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", expression)
    if not match:
        raise LibertyError(f"asynchronous control {expression!r} is not one pin")
    return ("negedge " if match.group(1) else "posedge ") + match.group(2)


# CELL MODELS
class CellModel:
    """Pins and body of one cell; the body names the pins and the flop state directly."""

    def __init__(self, name, inputs, outputs, states, body):
        self.name = name
        self.inputs = inputs
        self.outputs = outputs
        self.states = states
        self.body = body


def cell_model(cell):
    """CellModel of a Liberty cell group, or None and the reason it cannot be modelled."""
    _, name, _, children = cell
    pins = [(child[1], child[2]) for child in children if child[0] == "pin"]
    flops = [child for child in children if child[0] == "ff"]
    if any(child[0] in ("latch", "statetable", "ff_bank", "latch_bank") for child in children):
        return None, "latch or state table"
    inputs = [pin for pin, attributes in pins if attributes.get("direction") == "input"]
    outputs = [(pin, attributes.get("function")) for pin, attributes in pins
               if attributes.get("direction") == "output"]
    if not outputs:
        return None, "no output"
    if any(function is None for _, function in outputs):
        return None, "output without function"
    if len(flops) > 1:
        return None, "more than one flop"

    states, body = [], []
    if flops:
        read = " ".join(function for _, function in outputs)
        states, body = flop_body(flops[0], read)
    outputs = [(pin, translate(function)) for pin, function in outputs]
    return CellModel(name, inputs, outputs, states, body), None


def flop_body(flop, read):
    """State variables and the always block of an ff group; the state nobody reads is left out."""
    _, names, attributes, _ = flop
    state, inverse = [part.strip() for part in names.split(",")]
    used = set(re.findall(r"\w+", read))
    states = [name for name in (state, inverse) if name in used]
    events = [edge(attributes["clocked_on"])]
    branches = []
    for kind, value in (("clear", "1'b0"), ("preset", "1'b1")):
        if kind in attributes:
            events.append(edge(attributes[kind]))
            branches.append((translate(attributes[kind]), value))

    # With clear and preset both active the state takes clear_preset_var1, which is the same as
    # giving clear (L) or preset (H) priority. The inverse then follows the state, so a cell that
    # reads both and gives them the same value there is refused.
    if len(branches) == 2:
        var1 = attributes.get("clear_preset_var1")
        var2 = attributes.get("clear_preset_var2")
        if var1 not in ("L", "H") or (inverse in used and state in used and var1 == var2):
            raise LibertyError(f"clear_preset_var {var1!r} {var2!r} cannot be modelled")
        if var1 == "H":
            branches.reverse()

    next_state = translate(attributes["next_state"])
    lines = [f"  always @({' or '.join(events)}) begin"]
    keyword = "if"
    for condition, value in branches:
        lines.append(f"    {keyword} ({condition}) begin")
        lines += [f"      {name} <= {text};" for name, text in ((state, value), (inverse, f"~{value}"))
                  if name in used]
        lines.append("    end")
        keyword = "else if"
    indent = "    "
    if branches:
        lines.append("    else begin")
        indent = "      "
    lines += [f"{indent}{name} <= {text};" for name, text in ((state, next_state), (inverse, f"~({next_state})"))
              if name in used]
    if branches:
        lines.append("    end")
    lines.append("  end")
    return states, lines
