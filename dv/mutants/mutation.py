# ============================================================================
# mutation.py : apply one mutant row to a file's lines
# ============================================================================
"""The row's old text is found with whitespace ignored, so a reformatted line
still matches. It is looked for on the row's line first, then on the nearest
line that holds it, within a few lines, because formatting can move lines.

guard_row writes the row's line with both its old and its new text, the new
one taken only when the selector of dv/mutants/selector_pkg.sv holds the
row's number (on below), and gives None for any line it cannot take. A line
that holds one whole statement: a procedural assignment, after a case item
label or not, becomes 'if (on) new; else old;'; the condition of a
procedural if becomes 'on ? !(!(new)) : !(!(old))', each side reduced to its
truth value alone; a continuous assignment 'assign lhs = old;' assigns each
side to a variable of the width of lhs and lhs to 'on ? new : old', so that
neither side is evaluated in a width or signedness other than its own
assignment's. Any other line of such a statement takes the selector when
the change lies in parentheses whose content is a comparison or a logical
operation at its top, one bit wide whatever surrounds it: '(old)' becomes
'(on ? (new) : (old))'. Lines in functions and tasks never take it, as a
function may be evaluated while the design elaborates."""

import os
import re

NEAR = 8
SELECTOR = "mps_mutant_pkg::sel"

LVALUE = r"[A-Za-z_]\w*(?:\s*\[[^\]\[]*\])*(?:\.\w+(?:\s*\[[^\]\[]*\])*)*"
STATEMENT = re.compile(r"%s\s*<?=(?!=)[^;]+;" % LVALUE)
ASSIGN = re.compile(r"assign\s+(%s)\s*=(?!=)([^;]+);" % LVALUE)
LABEL = re.compile(r"(?:default|[\w']+(?:\s*,\s*[\w']+)*)\s*:(?!:)\s*")
IF_HEAD = re.compile(r"(?:end\s+)?(?:else\s+)?if\s*\(")
IF_TAIL = re.compile(r"\s*(?:begin(?:\s*:\s*\w+)?)?")
IGNORED = re.compile(r'/\*.*?\*/|//[^\n]*|"(?:\\.|[^"\\\n])*"', re.S)
PROCESSES = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
OPENS = {"begin", "fork", "case", "casez", "casex", "randcase"}
CLOSES = {"end", "join", "join_any", "join_none", "endcase", "endfunction", "endtask"}
ENDS = (";", "begin", "end", "else", "endcase")
OPERATOR = re.compile(r"===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|::|->|\*\*|[^\w\s]")
BOOLEAN = {"==", "!=", "===", "!==", "<", "<=", ">", ">=", "&&", "||"}
OPERAND = {"!", "~", "+", "-", "*", "/", "%", "<<", ">>", "<<<", ">>>", "'", ".", "::", "$"}


def _span(line, old):
    compact_old = "".join(old.split())
    positions = [index for index, char in enumerate(line) if not char.isspace()]
    compact_line = "".join(line[index] for index in positions)
    start = compact_line.find(compact_old)
    if start < 0 or not compact_old:
        return None
    return positions[start], positions[start + len(compact_old) - 1] + 1


def locate(lines, number, old):
    """Returns the index of the row's line and the span of its old text, or
    None when the line is gone."""
    index = number - 1
    if index >= len(lines) or _span(lines[index], old) is None:
        found = [i for i, line in enumerate(lines)
                 if abs(i - index) <= NEAR and _span(line, old) is not None]
        if not found:
            found = [i for i, line in enumerate(lines) if _span(line, old) is not None]
            if len(found) != 1:
                return None
        index = min(found, key=lambda i: (abs(i - index), i))
    return (index,) + _span(lines[index], old)


def apply_row(lines, number, old, new):
    """Returns the mutated lines, or None when the line is gone."""
    found = locate(lines, number, old)
    if found is None:
        return None
    index, first, last = found
    lines = list(lines)
    lines[index] = lines[index][:first] + new + lines[index][last:]
    return lines


def scan(lines):
    """For each line: whether it starts inside procedural code (a process,
    function or task), whether a statement may start on it (the code before
    it ends in ';', begin, 'begin : name', end or else), the index of the
    line on which its statement starts, and whether it lies in a function or
    task."""
    text = IGNORED.sub(lambda match: re.sub(r"[^\n]", " ", match.group()), "\n".join(lines))
    stack, pending, last, head, states = [], False, [";"], 0, []
    for index, line in enumerate(text.split("\n")):
        starts = last[-1] in ENDS or last[-3:-1] == ["begin", ":"]
        states.append((pending or bool(stack) and bool(stack[-1]), starts,
                       index if starts else head, "function" in stack))
        for word in re.findall(r"\w+|\S", line):
            if last[-1] in ENDS or last[-3:-1] == ["begin", ":"]:
                head = index
            if word in PROCESSES:
                pending = True
            elif word in OPENS:
                stack.append(pending or (bool(stack) and stack[-1]))
                pending = False
            elif word in ("function", "task"):
                stack.append("function")
            elif word in CLOSES and stack:
                stack.pop()
            elif word == ";":
                pending = False
            last = (last + [word])[-3:]
    return states


def _compact(text):
    return "".join(text.split())


def _condition(body, change=None):
    """Splits 'if (condition) begin' into head, condition and tail, when the
    change, if given, lies in the condition."""
    head = IF_HEAD.match(body)
    if not head:
        return None
    depth = 0
    for close in range(head.end() - 1, len(body)):
        depth += {"(": 1, ")": -1}.get(body[close], 0)
        if depth == 0:
            break
    else:
        return None
    if change is not None and not head.end() <= change < close:
        return None
    if not IF_TAIL.fullmatch(body[close + 1:]):
        return None
    return body[:head.end()], body[head.end():close], body[close:]


def _whole_line(code, mutated, procedural, on, selector):
    """The guarded code of a line that holds one whole statement, or None."""
    indent = code[:len(code) - len(code.lstrip())]
    body_old, body_new = code[len(indent):], mutated[len(indent):]
    # Where the change starts in the old line, with whitespace ignored
    same = len(os.path.commonprefix([_compact(body_old), _compact(body_new)]))
    change = ([i for i, char in enumerate(body_old) if not char.isspace()] + [len(body_old)])[same]

    if procedural:
        label, label_new = LABEL.match(body_old), LABEL.match(body_new)
        label = label.group() if label and change >= label.end() else ""
        if label and _compact(label_new.group()) != _compact(label):
            return None
        body_new = body_new[len(label_new.group()) if label else 0:]
        body_old, change = body_old[len(label):], change - len(label)
        if STATEMENT.fullmatch(body_old) and STATEMENT.fullmatch(body_new):
            return indent + label + "if (%s) %s else %s" % (on, body_new, body_old)
        parts_old = _condition(body_old, change)
        parts_new = _condition(body_new)
        if not parts_old or not parts_new or [_compact(part) for part in parts_old[::2]] \
                != [_compact(part) for part in parts_new[::2]]:
            return None
        return indent + label + "%s(%s) ? !(!(%s)) : !(!(%s))%s" % (
            parts_old[0], on, parts_new[1], parts_old[1], parts_old[2])

    assign_old = ASSIGN.fullmatch(body_old)
    assign_new = ASSIGN.fullmatch(body_new)
    if not assign_old or not assign_new or change < assign_old.start(2) \
            or _compact(assign_old.group(1)) != _compact(assign_new.group(1)):
        return None
    lhs = assign_old.group(1)
    return indent + (
        "logic [$bits(%s)-1:0] mutant_%d_new, mutant_%d_old; assign mutant_%d_new = %s; "
        "assign mutant_%d_old = %s; assign %s = (%s) ? mutant_%d_new : mutant_%d_old;"
        % (lhs, selector, selector, selector, assign_new.group(2).strip(), selector,
           assign_old.group(2).strip(), lhs, on, selector, selector))


def _boolean(text):
    """Whether an expression is a comparison or a logical operation at its
    top, so that its value is one bit whatever the widths around it."""
    depth, top = 0, ""
    for char in text:
        depth += char in "([{"
        top += " " if depth else char
        depth -= char in ")]}"
    operators = set(OPERATOR.findall(top))
    return depth == 0 and bool(operators & BOOLEAN) and operators <= BOOLEAN | OPERAND


def _group(code, start, end):
    """The span of the innermost parentheses around code[start:end], when
    no call or keyword stands before them, or None."""
    depth = 0
    for left in range(start - 1, -1, -1):
        depth += (code[left] in ")]}") - (code[left] in "([{")
        if depth < 0:
            break
    else:
        return None
    depth = 0
    for right in range(left, len(code)):
        depth += (code[right] in "([{") - (code[right] in ")]}")
        if depth == 0:
            break
    else:
        return None
    before = code[:left].rstrip()[-1:]
    if code[left] != "(" or code[right] != ")" or right < end or before.isalnum() \
            or before in ("_", "$"):
        return None
    return left, right + 1


def _inner(code, mutated, procedural, first, on):
    """The guarded code of a line whose change lies in a comparison or
    logical operation in parentheses, of a statement that runs in time (a
    procedural assignment or if, or a continuous assignment), or None."""
    first = first.split("//", 1)[0].strip()
    if procedural:
        label = LABEL.match(first)
        first = first[label.end() if label else 0:]
        if not re.match(r"%s\s*<?=(?!=)" % LVALUE, first) and not IF_HEAD.match(first):
            return None
    elif not re.match(r"assign\s+%s\s*=(?!=)" % LVALUE, first):
        return None
    # The change, whitespace ignored, and the innermost parentheses around it
    # in the old line; the same parentheses of the mutated line
    compact_old, compact_new = _compact(code), _compact(mutated)
    same = len(os.path.commonprefix([compact_old, compact_new]))
    tail = len(os.path.commonprefix([compact_old[same:][::-1], compact_new[same:][::-1]]))
    places_old = [i for i, char in enumerate(code) if not char.isspace()] + [len(code)]
    places_new = [i for i, char in enumerate(mutated) if not char.isspace()] + [len(mutated)]
    span = _group(code, places_old[same], places_old[max(same, len(compact_old) - tail)])
    if span is None:
        return None
    left, right = span
    shift = len(compact_new) - len(compact_old)
    inner = len(_compact(code[:left])), len(_compact(code[:right]))
    if not inner[0] < same or not len(compact_old) - tail < inner[1]:
        return None
    group_old = code[left:right]
    group_new = mutated[places_new[inner[0]]:places_new[inner[1] - 1 + shift] + 1]
    if not _boolean(group_old[1:-1]) or not _boolean(group_new[1:-1]) \
            or group_new[:1] + group_new[-1:] != "()":
        return None
    return code[:left] + "((%s) ? %s : %s)" % (on, group_new, group_old) + code[right:]


def guard_row(lines, number, old, new, selector, states=None):
    """Returns the index of the row's line and the line with the old and new
    text behind selector value number, or None when the line cannot take
    it. states is scan(lines), given when the caller has it."""
    found = locate(lines, number, old)
    if found is None:
        return None
    index, first, last = found
    line = lines[index]
    code = line.split("//", 1)[0].rstrip()
    if '"' in line or "/*" in line or "*/" in line or last > len(code):
        return None
    procedural, starts, head, function = (states or scan(lines))[index]
    # A function can be evaluated while the design elaborates, where the
    # selector has no value
    if function:
        return None
    mutated = code[:first] + new + code[last:]
    on = "%s == %d" % (SELECTOR, selector)
    guarded = starts and _whole_line(code, mutated, procedural, on, selector) \
        or _inner(code, mutated, procedural, lines[head], on)
    return None if guarded is None else (index, guarded + line[len(code):])
