import os
import re

COLUMNS = ("Id", "Unit", "File", "Line", "Kind", "Old text", "New text", "Test", "Result")
NOT_RUN = "not run"
MAX_WAIVERS = 2

HEAD = """Mutants
=======

Every row is a deliberate one-line fault that the mutation run applies to a
copy of the RTL, never to the product.

"""

WAIVER_TITLE = "Waived survivors"
PROVED_TITLE = "Proved equivalent"

WAIVER_HEAD = """
Waived survivors
----------------

"""

NO_WAIVERS = "No survivor is waived.\n"


class Row:
    def __init__(self, ident, unit, path, line, kind, old, new, test, result=NOT_RUN):
        self.ident = ident
        self.unit = unit
        self.path = path
        self.line = int(line)
        self.kind = kind
        self.old = old
        self.new = new
        self.test = test
        self.result = result

    def cells(self):
        return (self.ident, self.unit, self.path, str(self.line), self.kind,
                literal(self.old), literal(self.new), self.test, self.result)


def literal(text):
    return f"``{text}``"


def unliteral(cell):
    if cell.startswith("``") and cell.endswith("``") and len(cell) >= 4:
        return cell[2:-2]
    return cell


def ident_number(ident):
    match = re.fullmatch(r"M(\d+)", ident)
    if not match:
        raise ValueError(f"mutant id {ident} is not of the form M<number>")
    return int(match.group(1))


def format_ident(number):
    return f"M{number:02d}"


def is_border(line):
    return re.fullmatch(r"=+( +=+)+", line.rstrip()) is not None


def column_spans(border):
    return [(match.start(), match.end()) for match in re.finditer(r"=+", border.rstrip())]


def split_row(line, spans):
    cells = []
    for index, (start, end) in enumerate(spans):
        stop = len(line) if index == len(spans) - 1 else spans[index + 1][0]
        cells.append(line[start:stop].strip())
    return cells


def read(path):
    # returns the text before the table, the rows, the text after it and the waivers
    if not os.path.exists(path):
        return HEAD, [], WAIVER_HEAD + NO_WAIVERS, {}
    with open(path) as handle:
        lines = handle.read().splitlines(keepends=True)
    borders = [index for index, line in enumerate(lines) if is_border(line)]
    if len(borders) < 3:
        raise ValueError(f"{path}: no table of mutants (three border lines) found")
    first, second, last = borders[0], borders[1], borders[-1]
    spans = column_spans(lines[first])
    header = split_row(lines[first + 1], spans)
    if tuple(header) != COLUMNS:
        raise ValueError(f"{path}: table columns are {header}, expected {list(COLUMNS)}")
    rows = []
    for number in range(second + 1, last):
        line = lines[number]
        if not line.strip():
            continue
        cells = split_row(line, spans)
        if not cells[0]:
            raise ValueError(f"{path}:{number + 1}: a row continues on a second line")
        ident_number(cells[0])
        if not cells[3].isdigit():
            raise ValueError(f"{path}:{number + 1}: line number {cells[3]} is not a number")
        cells[5] = unliteral(cells[5])
        cells[6] = unliteral(cells[6])
        rows.append(Row(*cells))
    before = "".join(lines[:first])
    after = "".join(lines[last + 1:])
    return before, rows, after, read_waivers(after, path)


def section(text, title):
    # the body of one titled section of the text after the table
    lines = text.splitlines()
    body = []
    inside = False
    for index, line in enumerate(lines):
        underlined = index + 1 < len(lines) and re.match(r"^-{3,}\s*$", lines[index + 1])
        if underlined:
            inside = line.strip() == title
            continue
        if inside:
            body.append(line)
    return "\n".join(body)


def read_proved(text, path):
    # rows shown equivalent by a committed proof, each naming it
    proved = read_items(section(text, PROVED_TITLE), path, "proof")
    for ident in proved:
        script = os.path.join(os.path.dirname(path), "eqy", f"{ident}.eqy")
        if not os.path.exists(script):
            raise ValueError(f"{path}: {ident} is listed as proved equivalent, but {script} does not exist")
    return proved


def read_waivers(text, path):
    return read_items(section(text, WAIVER_TITLE), path, "waiver")


def read_items(text, path, kind):
    waivers = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"^\*\s+``(M\d+)``:\s*(.*)$", line)
        if match:
            current = match.group(1)
            waivers[current] = match.group(2).strip()
        elif current and line.startswith("  ") and line.strip():
            waivers[current] += " " + line.strip()
        else:
            current = None
    for ident, reason in waivers.items():
        if not reason:
            raise ValueError(f"{path}: {kind} of {ident} has no reason")
    return waivers


def write(path, before, rows, after):
    table = [COLUMNS] + [row.cells() for row in rows]
    widths = [max(len(cells[index]) for cells in table) for index in range(len(COLUMNS))]
    border = "  ".join("=" * width for width in widths)

    def render(cells):
        return "  ".join(cell.ljust(width) for cell, width in zip(cells, widths)).rstrip()

    text = [border, render(COLUMNS), border]
    text += [render(cells) for cells in table[1:]]
    text.append(border)
    with open(path, "w") as handle:
        handle.write(before + "\n".join(text) + "\n" + after)
