# Register map from the C header

import os
import re

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "sw", "ins_regs.h")
PREFIX = "INS_"


def _load(path=HEADER):
    """Plain constants and one-argument macros of the header, by name without the prefix."""
    constants = {}
    macros = {}
    with open(path) as header:
        for line in header:
            match = re.match(r"#define\s+" + PREFIX + r"(\w+)(\((\w+)\))?\s+(.+?)\s*$", line)
            if not match:
                continue
            name, _, argument, body = match.groups()
            body = re.sub(r"(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
            body = re.sub(PREFIX + r"(\w+)", r"\1", body)
            if argument:
                macros[name] = (argument, body)
            else:
                constants[name] = body

    # Resolve constants that name other constants
    values = {}

    def value(name):
        if name not in values:
            values[name] = eval(constants[name], {"__builtins__": {}}, _Scope(value, macros))
        return values[name]
    for name in constants:
        value(name)
    return values, macros


class _Scope(dict):
    def __init__(self, value, macros):
        super().__init__()
        self.value = value
        self.macros = macros

    def __missing__(self, name):
        if name in self.macros:
            argument, body = self.macros[name]
            return lambda x: eval(body, {"__builtins__": {}}, _Bound(self, argument, x))
        return self.value(name)


class _Bound(dict):
    def __init__(self, scope, argument, x):
        super().__init__({argument: x})
        self.scope = scope

    def __missing__(self, name):
        return self.scope[name]


_VALUES, _MACROS = _load()
_SCOPE = _Scope(lambda name: _VALUES[name], _MACROS)


def reg(name, *arguments):
    """Offset, mask or value named NAME in the header (without INS_), with macro arguments."""
    if arguments:
        return _SCOPE[name](*arguments)
    return _VALUES[name]


def field(value, name, *arguments):
    """Field NAME_MASK of a register value, shifted down."""
    mask = reg(name + "_MASK", *arguments)
    return (value & mask) >> ((mask & -mask).bit_length() - 1)


def stats(port, counter):
    """Offset of one statistics word, for example stats(3, "RX_TLPS")."""
    return reg("STATS", port) + reg("STATS_" + counter)
