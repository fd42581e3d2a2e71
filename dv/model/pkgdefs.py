"""Constants, enums and packed-struct layouts read from rtl/pkg/cps_pkg.sv."""

import math
import re
from functools import lru_cache
from pathlib import Path

PKG = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "cps_pkg.sv"


class Struct:
    """A packed struct: fields from the least significant bit up."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = {}
        self.order = []
        pos = 0
        for fname, width, sub in reversed(fields):
            self.fields[fname] = (pos, width, sub)
            self.order.append(fname)
            pos += width
        self.width = pos

    @property
    def nbytes(self):
        return (self.width + 7) // 8

    def pack(self, **values) -> int:
        word = 0
        for name, value in values.items():
            path = name.split("__")
            word |= self._place(path, value)
        return word

    def _place(self, path, value):
        pos, width, sub = self.fields[path[0]]
        if len(path) > 1:
            value = sub._place(path[1:], value)
        elif isinstance(value, dict):
            value = sub.pack(**value)
        if value < 0 or value >> width:
            raise ValueError(f"{self.name}.{path[0]}: {value:#x} does not fit {width} bits")
        return value << pos

    def unpack(self, word: int) -> dict:
        out = {}
        for name, (pos, width, sub) in self.fields.items():
            value = (word >> pos) & ((1 << width) - 1)
            out[name] = sub.unpack(value) if sub is not None else value
        return out

    def get(self, word: int, name: str) -> int:
        pos, width, _ = self.fields[name]
        return (word >> pos) & ((1 << width) - 1)

    def to_bytes(self, word: int, nbytes=None) -> bytes:
        return word.to_bytes(nbytes or self.nbytes, "little")

    def from_bytes(self, data: bytes) -> int:
        return int.from_bytes(data[: self.nbytes], "little") & ((1 << self.width) - 1)


class Package:
    def __init__(self, text: str):
        self.consts = {}
        self.enums = {}
        self.types = {}
        text = re.sub(r"//[^\n]*", "", text)
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        self._parse(text)

    def _eval(self, expr: str) -> int:
        expr = expr.strip()
        expr = re.sub(r"\b\d+'([bdh])([0-9a-fA-F_]+)", self._sized, expr)
        expr = re.sub(r"\$clog2\(", "_clog2(", expr)
        expr = re.sub(r"\b(\w+)'\(", r"(", expr)
        names = dict(self.consts)
        names["_clog2"] = lambda x: max(0, math.ceil(math.log2(x))) if x > 1 else 0
        expr = expr.replace("/", "//")
        return int(eval(expr, {"__builtins__": {}}, names))

    @staticmethod
    def _sized(match):
        base = {"b": 2, "d": 10, "h": 16}[match.group(1)]
        return str(int(match.group(2).replace("_", ""), base))

    def _width(self, typ: str):
        typ = typ.strip()
        m = re.match(r"logic\s*((?:\[[^\]]+\]\s*)*)$", typ)
        if m:
            width = 1
            for rng in re.findall(r"\[([^\]]+)\]", m.group(1)):
                hi, lo = rng.split(":")
                width *= self._eval(hi) - self._eval(lo) + 1
            return width, None
        if typ in self.types:
            return self.types[typ]
        raise KeyError(typ)

    def _parse(self, text):
        for stmt in re.finditer(
            r"localparam\s+(?:int\s+unsigned|int|logic\s*(?:\[[^\]]+\])?)\s*(\w+)\s*=\s*([^;]+);"
            r"|typedef\s+enum\s+(logic\s*(?:\[[^\]]+\])?)\s*\{([^}]*)\}\s*(\w+)\s*;"
            r"|typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;"
            r"|typedef\s+(logic\s*(?:\[[^\]]+\]\s*)*)\s*(\w+)\s*;",
            text,
        ):
            if stmt.group(1):
                try:
                    self.consts[stmt.group(1)] = self._eval(stmt.group(2))
                except Exception:
                    pass
            elif stmt.group(5):
                width, _ = self._width(stmt.group(3))
                members = {}
                for item in stmt.group(4).split(","):
                    name, value = item.split("=")
                    members[name.strip()] = self._eval(value)
                    self.consts[name.strip()] = members[name.strip()]
                self.enums[stmt.group(5)] = members
                self.types[stmt.group(5)] = (width, None)
            elif stmt.group(7):
                fields = []
                for decl in stmt.group(6).split(";"):
                    decl = decl.strip()
                    if not decl:
                        continue
                    m = re.match(r"(.*?)\s*(\w+)$", decl, re.S)
                    width, sub = self._width(m.group(1))
                    fields.append((m.group(2), width, sub))
                struct = Struct(stmt.group(7), fields)
                self.types[stmt.group(7)] = (struct.width, struct)
            elif stmt.group(9):
                self.types[stmt.group(9)] = self._width(stmt.group(8))

    def struct(self, name) -> Struct:
        return self.types[name][1]

    def __getattr__(self, name):
        try:
            return self.consts[name]
        except KeyError:
            raise AttributeError(name) from None


@lru_cache(maxsize=None)
def load(path: str = str(PKG)) -> Package:
    return Package(Path(path).read_text())


PKG_DEFS = load()
