"""Packed SystemVerilog types read from the RTL packages, for packing and unpacking signals."""

import re
from pathlib import Path

RTL = Path(__file__).resolve().parents[3] / "rtl"


class Struct:
    """A packed struct, first field at the most significant end."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields  # list of (name, type) with type an int width or a Struct
        self.width = sum(width_of(t) for _, t in fields)

    def offsets(self):
        """Return {field: (lsb, type)}."""
        result = {}
        lsb = self.width
        for name, kind in self.fields:
            lsb -= width_of(kind)
            result[name] = (lsb, kind)
        return result

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        offsets = self.offsets()
        for name, value in values.items():
            lsb, kind = offsets[name]
            if isinstance(kind, Struct) and isinstance(value, dict):
                value = kind.pack(value)
            word |= (int(value) & ((1 << width_of(kind)) - 1)) << lsb
        return word

    def unpack(self, word):
        word = int(word)
        result = {}
        for name, (lsb, kind) in self.offsets().items():
            value = (word >> lsb) & ((1 << width_of(kind)) - 1)
            result[name] = kind.unpack(value) if isinstance(kind, Struct) else value
        return result

    def field_range(self, name):
        lsb, kind = self.offsets()[name]
        return lsb, width_of(kind)


def width_of(kind):
    return kind.width if isinstance(kind, Struct) else kind


class Package:
    """Localparams, enums and typedefs of the packages named, in order."""

    def __init__(self, *files):
        self.params = {}
        self.types = {}
        self.enums = {}
        for name in files:
            self._read((RTL / name).read_text())

    def _eval(self, text):
        text = text.replace("$bits(", "_bits(")
        return int(eval(text, {"_bits": lambda t: t}, dict(self.params, **self._bit_names())))

    def _bit_names(self):
        return {name: width_of(kind) for name, kind in self.types.items()}

    def _kind(self, text):
        text = text.strip()
        if text in ("int unsigned", "int"):
            return 32
        match = re.match(r"logic\s*(?:\[(.+?):0\])?$", text)
        if match:
            return self._eval(match.group(1)) + 1 if match.group(1) else 1
        match = re.match(r"(?:\w+::)?(\w+)\s*(?:\[(.+?):0\])?$", text)
        kind = self.types[match.group(1)]
        if match.group(2):
            return width_of(kind) * (self._eval(match.group(2)) + 1)
        return kind

    def _read(self, text):
        text = re.sub(r"//.*", "", text)
        for match in re.finditer(
            r"localparam\s+int\s+(\w+)\s*=\s*([^;{]+);|"
            r"typedef\s+logic\s*\[(.+?):0\]\s*(\w+);|"
            r"typedef\s+enum\s+(?:int|logic\s*(?:\[(.+?):0\])?)\s*\{(.*?)\}\s*(\w+);|"
            r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+);",
            text,
            re.S,
        ):
            if match.group(1):
                try:
                    self.params[match.group(1)] = self._eval(match.group(2))
                except (NameError, SyntaxError, KeyError, TypeError):
                    pass
            elif match.group(4):
                self.types[match.group(4)] = self._eval(match.group(3)) + 1
            elif match.group(7):
                width = self._eval(match.group(5)) + 1 if match.group(5) else 1
                if re.match(r"typedef\s+enum\s+int", match.group(0)):
                    width = 32
                self.types[match.group(7)] = width
                for item in match.group(6).split(","):
                    name, _, value = item.partition("=")
                    value = value.strip()
                    digits = value.split("'")[-1]
                    base = {"b": 2, "d": 10, "h": 16}.get(digits[0], 10) if "'" in value else 10
                    self.enums[name.strip()] = int(digits.lstrip("bdh"), base)
            else:
                fields = []
                for line in match.group(8).split(";"):
                    line = line.strip()
                    if not line:
                        continue
                    kind, name = line.rsplit(None, 1)
                    fields.append((name, self._kind(kind)))
                self.types[match.group(9)] = Struct(match.group(9), fields)
