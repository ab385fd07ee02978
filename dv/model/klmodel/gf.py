"""GF(64) arithmetic on the field polynomial x^6+x+1."""

import numpy as np

BITS = 6
SIZE = 1 << BITS
POLY = 0x43

EXP = np.zeros(SIZE - 1, dtype=np.int64)
LOG = np.zeros(SIZE, dtype=np.int64)

_value = 1
for _power in range(SIZE - 1):
    EXP[_power] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & SIZE:
        _value ^= POLY
del _value, _power

# full product and quotient tables, indexed [a, b]
_a = np.arange(SIZE)[:, None]
_b = np.arange(SIZE)[None, :]
MUL = np.where((_a == 0) | (_b == 0), 0, EXP[(LOG[_a] + LOG[_b]) % (SIZE - 1)]).astype(np.int64)
DIV = np.where(_a == 0, 0, EXP[(LOG[_a] - LOG[_b]) % (SIZE - 1)]).astype(np.int64)
DIV[:, 0] = 0
del _a, _b


def mul(a, b):
    return MUL[np.asarray(a), np.asarray(b)]


def div(a, h):
    h = np.asarray(h)
    if np.any(h == 0):
        raise ZeroDivisionError("division by 0 in GF(64)")
    return DIV[np.asarray(a), h]


def inv(h):
    return div(1, h)
