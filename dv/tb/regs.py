# ============================================================================
# regs.py : register map from the C header
# ============================================================================
"""Register addresses and fields from sw/epc_regs.h.

Every ``#define EPC_...`` line becomes an attribute, with and without the
``EPC_`` prefix. Function-like macros become Python functions. A name that the
header does not define raises AttributeError naming the header.
"""

from __future__ import annotations

import ast
import operator
import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "epc_regs.h"

_DEFINE = re.compile(r"^\s*#\s*define\s+(EPC_\w+)(\(([^)]*)\))?\s*(.*)$")
_CAST = re.compile(r"\(\s*(?:const\s+)?(?:unsigned|signed|int|long|short|char|u?int\d+_t|size_t)"
                   r"(?:\s+(?:int|long))*\s*\)")
_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")

_BINARY = {ast.Add: operator.add, ast.Sub: operator.sub, ast.Mult: operator.mul,
           ast.FloorDiv: operator.floordiv, ast.Mod: operator.mod, ast.LShift: operator.lshift,
           ast.RShift: operator.rshift, ast.BitOr: operator.or_, ast.BitAnd: operator.and_,
           ast.BitXor: operator.xor}
_UNARY = {ast.USub: operator.neg, ast.UAdd: operator.pos, ast.Invert: operator.invert}


def _to_python(text: str) -> str:
    text = re.sub(r"/\*.*?\*/", " ", text)
    text = text.split("//")[0]
    text = _CAST.sub(" ", text)
    text = _SUFFIX.sub(r"\1", text)
    return re.sub(r"(?<![/])/(?![/])", "//", text).strip()


def _evaluate(node, names: dict):
    if isinstance(node, ast.Expression):
        return _evaluate(node.body, names)
    if isinstance(node, ast.Constant) and isinstance(node.value, int):
        return node.value
    if isinstance(node, ast.Name):
        if node.id not in names:
            raise KeyError(node.id)
        return names[node.id]
    if isinstance(node, ast.BinOp) and type(node.op) in _BINARY:
        return _BINARY[type(node.op)](_evaluate(node.left, names), _evaluate(node.right, names))
    if isinstance(node, ast.UnaryOp) and type(node.op) in _UNARY:
        return _UNARY[type(node.op)](_evaluate(node.operand, names))
    if isinstance(node, ast.Call) and isinstance(node.func, ast.Name) and node.func.id in names:
        return names[node.func.id](*(_evaluate(argument, names) for argument in node.args))
    raise ValueError(f"unsupported expression {ast.dump(node)}")


class Regs:
    """Names of the register header as attributes."""

    def __init__(self, header: Path = HEADER):
        self._header = Path(header)
        if not self._header.is_file():
            raise FileNotFoundError(f"register header {self._header} does not exist")
        self._names = {}
        self._skipped = {}

        lines = self._header.read_text().replace("\\\n", " ").splitlines()
        for line in lines:
            match = _DEFINE.match(line)
            if not match:
                continue
            name, is_function, arguments, body = match.groups()
            expression = _to_python(body)
            if not expression:
                continue
            try:
                if is_function:
                    self._names[name] = self._function(name, arguments, expression)
                else:
                    self._names[name] = _evaluate(ast.parse(expression, mode="eval"), self._names)
            except (SyntaxError, KeyError, ValueError) as error:
                self._skipped[name] = f"{body.strip()} ({error})"

    def _function(self, name: str, arguments: str, expression: str):
        parameters = [parameter.strip() for parameter in arguments.split(",") if parameter.strip()]
        tree = ast.parse(expression, mode="eval")

        def macro(*values):
            if len(values) != len(parameters):
                raise TypeError(f"{name} takes {len(parameters)} arguments")
            return _evaluate(tree, {**self._names, **dict(zip(parameters, values))})

        macro.__name__ = name
        return macro

    def __getattr__(self, name: str):
        if name.startswith("_"):
            raise AttributeError(name)
        for key in (name, f"EPC_{name}"):
            if key in self._names:
                return self._names[key]
        skipped = [self._skipped[key] for key in (name, f"EPC_{name}") if key in self._skipped]
        note = f" (not evaluated: {skipped[0]})" if skipped else ""
        raise AttributeError(f"{name} is not defined in {self._header}{note}")

    def __contains__(self, name: str) -> bool:
        return name in self._names or f"EPC_{name}" in self._names

    def names(self) -> list:
        return sorted(self._names)


_cache = {}


def load(header: Path | None = None) -> Regs:
    """Parsed header, read once per process."""
    key = Path(header or HEADER).resolve()
    if key not in _cache:
        _cache[key] = Regs(key)
    return _cache[key]
