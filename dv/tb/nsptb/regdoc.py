"""Register reset values from the specification"""

import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[3]
REGISTER_DOC = ROOT / "doc" / "registers.rst"


def _list_tables(text):
    """Yield each list-table as a list of rows, each a list of cell texts."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
                line = lines[index].strip()
                if line.startswith("* - "):
                    rows.append([line[4:]])
                elif line.startswith("- ") and rows:
                    rows[-1].append(line[2:])
                elif line and rows and not line.startswith(":"):
                    rows[-1][-1] += " " + line
                index += 1
            yield rows
        else:
            index += 1


def parse_value(text):
    text = text.strip().strip("`").replace("_", "").replace(",", "")
    match = re.fullmatch(r"(?:32')?(?:h|0x)([0-9a-fA-F]+)|(\d+)", text)
    if not match:
        return None
    return int(match.group(1), 16) if match.group(1) else int(match.group(2))


def reset_values(path=REGISTER_DOC):
    """Return {register name: reset value} from every table with a name and a reset column."""
    values = {}
    for rows in _list_tables(pathlib.Path(path).read_text()):
        if len(rows) < 2:
            continue
        header = [cell.strip().lower() for cell in rows[0]]
        name_column = next((i for i, cell in enumerate(header) if cell in ("register", "name")), None)
        reset_column = next((i for i, cell in enumerate(header) if cell.startswith("reset")), None)
        if name_column is None or reset_column is None:
            continue
        for row in rows[1:]:
            if len(row) <= max(name_column, reset_column):
                continue
            name = row[name_column].strip().strip("`").upper()
            value = parse_value(row[reset_column])
            if value is not None and re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                values[name] = value
    return values
