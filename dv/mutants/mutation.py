# ============================================================================
# mutation.py : apply one mutant row to a file's lines
# ============================================================================
"""The row's old text is found with whitespace ignored, so a reformatted line
still matches. It is looked for on the row's line first, then on the nearest
line that holds it, within a few lines, because formatting can move lines."""

NEAR = 8


def _span(line, old):
    compact_old = "".join(old.split())
    positions = [index for index, char in enumerate(line) if not char.isspace()]
    compact_line = "".join(line[index] for index in positions)
    start = compact_line.find(compact_old)
    if start < 0 or not compact_old:
        return None
    return positions[start], positions[start + len(compact_old) - 1] + 1


def apply_row(lines, number, old, new):
    """Returns the mutated lines, or None when the line is gone."""
    index = number - 1
    if index >= len(lines) or _span(lines[index], old) is None:
        found = [i for i, line in enumerate(lines)
                 if abs(i - index) <= NEAR and _span(line, old) is not None]
        if not found:
            found = [i for i, line in enumerate(lines) if _span(line, old) is not None]
            if len(found) != 1:
                return None
        index = min(found, key=lambda i: (abs(i - index), i))
    first, last = _span(lines[index], old)
    lines = list(lines)
    lines[index] = lines[index][:first] + new + lines[index][last:]
    return lines
