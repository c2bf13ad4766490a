"""SystemVerilog package reader"""

import math
import pathlib
import re

ROOT = pathlib.Path(__file__).resolve().parents[3]
PACKAGE_DIR = ROOT / "rtl" / "pkg"


def clog2(value):
    return 0 if value <= 1 else math.ceil(math.log2(value))


def _preprocess(text, defines):
    # Drop comments
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)

    # Resolve ifdef blocks
    kept = []
    stack = []
    for line in text.splitlines():
        words = line.split()
        if words and words[0] in ("`ifdef", "`ifndef"):
            active = (words[1] in defines) == (words[0] == "`ifdef")
            stack.append([active, active])
            continue
        if words and words[0] == "`else":
            stack[-1][0] = not stack[-1][1]
            continue
        if words and words[0] == "`endif":
            stack.pop()
            continue
        if all(level[0] for level in stack):
            kept.append(line)
    return "\n".join(kept)


def _literal(match):
    size, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
    radix = {"h": 16, "d": 10, "b": 2, "o": 8}[base]
    return str(int(digits, radix))


class SvPackage:
    """Constants, enums and packed struct layouts of one package file."""

    def __init__(self, path, defines=("NSP_REDUCED",), known=None):
        self.path = pathlib.Path(path)
        self.defines = set(defines)
        self.constants = dict(known.constants) if known else {}
        self.enums = dict(known.enums) if known else {}
        self.structs = dict(known.structs) if known else {}
        self.widths = dict(known.widths) if known else {}
        self._parse(_preprocess(self.path.read_text(), self.defines))

    # Evaluate constant expressions
    def evaluate(self, expression):
        text = expression.strip()
        text = re.sub(r"(\d*)'([hHdDbBoO])([0-9a-fA-F_xXzZ]+)", _literal, text)
        text = text.replace("$clog2", "clog2").replace("$bits", "bits").replace("nsp_pkg::", "")
        ternary = re.fullmatch(r"(.+?)\?(.+):(.+)", text)
        if ternary:
            text = f"(({ternary.group(2)}) if ({ternary.group(1)}) else ({ternary.group(3)}))"
        text = re.sub(r"(?<![\w.])(\d+)(?![\w.])", r"\1", text).replace("/", "//")
        scope = dict(self.constants)
        scope.update(clog2=clog2, bits=lambda name: name)
        return int(eval(text, {"__builtins__": {}}, scope))

    def _type_width(self, type_text):
        type_text = type_text.strip()
        base = re.match(r"(logic|bit|[A-Za-z_]\w*)\s*(.*)", type_text, flags=re.S)
        name, rest = base.group(1), base.group(2)
        dims = [self._range(text) for text in re.findall(r"\[([^\]]+)\]", rest)]
        element = 1 if name in ("logic", "bit") else self.widths[name]
        return name, dims, element * math.prod(dims)

    def _range(self, text):
        high, low = text.split(":")
        return self.evaluate(high) - self.evaluate(low) + 1

    def _parse(self, text):
        for statement in re.split(r";", text):
            statement = " ".join(statement.split())
            self._statement(statement)

    def _statement(self, statement):
        enum = re.search(r"typedef enum (.*?)\{(.*)\}\s*(\w+)$", statement)
        if enum:
            _, _, width = self._type_width(enum.group(1))
            members = {}
            for item in enum.group(2).split(","):
                member, value = item.split("=")
                members[member.strip()] = self.evaluate(value)
            self.enums[enum.group(3)] = members
            self.widths[enum.group(3)] = width
            self.constants.update(members)
            return
        if statement.startswith("typedef struct packed"):
            self._struct_start = statement
            self._struct_fields = []
            body = statement.split("{", 1)[1]
            self._struct_field(body)
            return
        if getattr(self, "_struct_fields", None) is not None:
            closing = re.match(r"\}\s*(\w+)\s*(.*)$", statement)
            if closing:
                name = closing.group(1)
                self.structs[name] = self._struct_fields
                self.widths[name] = sum(field[3] for field in self._struct_fields)
                self._struct_fields = None
                self._statement(closing.group(2))
                return
            self._struct_field(statement)
            return
        param = re.match(r"localparam\s+(.*?)\s*(\w+)\s*=\s*(.+)$", statement)
        if param:
            value_text = param.group(3)
            bits_of = re.fullmatch(r"\$bits\((\w+)\)", value_text.strip())
            if bits_of:
                self.constants[param.group(2)] = self.widths[bits_of.group(1)]
                return

            # Keep aggregate constants out, since only numbers are needed
            if "'{" in value_text:
                return
            self.constants[param.group(2)] = self.evaluate(value_text)

    def _struct_field(self, text):
        text = text.strip()
        if not text:
            return
        match = re.match(r"(.*?)\s*(\w+)$", text)
        kind, dims, width = self._type_width(match.group(1))
        self._struct_fields.append((match.group(2), kind, dims, width))

    # Decode a packed struct, first field at the top
    def decode(self, struct, value):
        fields = {}
        position = self.widths[struct]
        for name, kind, dims, width in self.structs[struct]:
            position -= width
            raw = (value >> position) & ((1 << width) - 1)
            if kind in self.structs:
                fields[name] = self.decode(kind, raw)
            elif len(dims) == 2:
                element = width // dims[0]
                fields[name] = [(raw >> (element * i)) & ((1 << element) - 1) for i in range(dims[0])]
            else:
                fields[name] = raw
        return fields

    # Encode a packed struct from a field dictionary
    def encode(self, struct, fields):
        value = 0
        for name, kind, dims, width in self.structs[struct]:
            item = fields.get(name, 0)
            if kind in self.structs:
                raw = self.encode(kind, item) if isinstance(item, dict) else item
            elif len(dims) == 2:
                element = width // dims[0]
                raw = sum((word & ((1 << element) - 1)) << (element * i) for i, word in enumerate(item)) \
                    if isinstance(item, (list, tuple)) else item
            else:
                raw = item
            value = (value << width) | (raw & ((1 << width) - 1))
        return value


_cache = {}


def nsp_pkg(reduced=True):
    key = ("nsp_pkg", reduced)
    if key not in _cache:
        defines = ("NSP_REDUCED",) if reduced else ()
        _cache[key] = SvPackage(PACKAGE_DIR / "nsp_pkg.sv", defines)
    return _cache[key]


def nsp_reg_pkg():
    if "nsp_reg_pkg" not in _cache:
        _cache["nsp_reg_pkg"] = SvPackage(PACKAGE_DIR / "nsp_reg_pkg.sv", known=nsp_pkg())
    return _cache["nsp_reg_pkg"]
