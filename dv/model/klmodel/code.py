"""Quasi-cyclic GF(64) codes, their commit checks and the code files of the test cases."""

import json
from pathlib import Path

import numpy as np

from . import gf

ACCEPTED = 0
DIMENSIONS = 1
ORDER = 2
SAME_ROW = 3
COLUMN_WEIGHT = 4
ROW_WEIGHT = 5
ENTRY = 6
PARITY = 7
SINGULAR = 8
RATE_MATCH = 9
BUSY = 10
CHECK_NODE = 11

REASON_NAMES = {
    ACCEPTED: "ACCEPTED",
    DIMENSIONS: "DIMENSIONS",
    ORDER: "ORDER",
    SAME_ROW: "SAME_ROW",
    COLUMN_WEIGHT: "COLUMN_WEIGHT",
    ROW_WEIGHT: "ROW_WEIGHT",
    ENTRY: "ENTRY",
    PARITY: "PARITY",
    SINGULAR: "SINGULAR",
    RATE_MATCH: "RATE_MATCH",
    BUSY: "BUSY",
    CHECK_NODE: "CHECK_NODE",
}

# check-node kinds, as the code files name them and as CODE_CNP.KIND encodes them
EMS = "ems"
TEMS = "tems"
KINDS = (EMS, TEMS)
CNP_OFFSET_EN = 1 << 8
CNP_OFFSET_SHIFT = 16

CIRCULANTS = (16, 32, 48, 64)
MAX_NB = 24
MAX_MB = 12
MAX_N = 384
MIN_ROW_WEIGHT = 3
MAX_ROW_WEIGHT = 24
EMS_MAX_ROW_WEIGHT = 12
MAX_OFFSET = 255
MAX_COLUMN_WEIGHT = 3
TABLE_ENTRIES = MAX_COLUMN_WEIGHT * MAX_NB

# widths of the register fields that hold a code
_FIELD_LIMITS = {"z": 127, "nb": 31, "mb": 15, "punct": 511, "shorten": 511, "k0": 4095, "count": 127}
_ENTRY_LIMITS = (15, 31, 63, 63)

CODE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "codes"


class Code:
    def __init__(
        self, z, nb, mb, entries, punct=0, shorten=0, k0=(0, 0, 0, 0), name=None, count=None, kind=EMS, offset=None
    ):
        self.z = int(z)
        self.nb = int(nb)
        self.mb = int(mb)
        self.punct = int(punct)
        self.shorten = int(shorten)
        self.k0 = tuple(int(value) for value in k0)
        self.entries = [tuple(int(field) for field in entry) for entry in entries]
        self.name = name
        self.kind = kind
        self.offset = None if offset is None else int(offset)
        if kind not in KINDS:
            raise ValueError(f"kind must be one of {KINDS}, got {kind!r}")
        if self.offset is not None and not 0 <= self.offset <= MAX_OFFSET:
            raise ValueError(f"offset = {self.offset} does not fit CODE_CNP.OFFSET")

        # CODE_COUNT as software writes it. Without one, more than 2 nb entries give their number
        # and fewer are an error, as they were when every code had 2 nb entries.
        if count is None:
            count = len(self.entries) if len(self.entries) > 2 * self.nb else 0
        self.count = int(count)

        values = {
            "z": self.z,
            "nb": self.nb,
            "mb": self.mb,
            "punct": self.punct,
            "shorten": self.shorten,
            "count": self.count,
        }
        for field, value in values.items():
            if not 0 <= value <= _FIELD_LIMITS[field]:
                raise ValueError(f"{field} = {value} does not fit its register field")
        if len(self.k0) != 4 or not all(0 <= value <= _FIELD_LIMITS["k0"] for value in self.k0):
            raise ValueError("k0 needs four offsets that fit their register fields")
        for entry in self.entries:
            if len(entry) != 4 or not all(0 <= f <= top for f, top in zip(entry, _ENTRY_LIMITS)):
                raise ValueError(f"entry {entry} does not fit the CODE_ENTRY fields")
        read = min(self.entry_count, TABLE_ENTRIES)
        if len(self.entries) != read:
            raise ValueError(f"the commit reads {read} entries, got {len(self.entries)}")

        self._derived = None

    @property
    def entry_count(self):
        return self.count or 2 * self.nb

    @property
    def cnp(self):
        """The CODE_CNP word: KIND, OFFSET_EN and OFFSET."""
        word = int(self.kind == TEMS)
        if self.offset is not None:
            word |= CNP_OFFSET_EN | self.offset << CNP_OFFSET_SHIFT
        return word

    def job_offset(self, cnp_offset):
        """The offset a decode of this code takes at descriptor read."""
        return cnp_offset if self.offset is None else self.offset

    # sizes
    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return (self.nb - self.mb) * self.z

    @property
    def buf_len(self):
        return 6 * (self.n - self.punct - self.shorten)

    @property
    def info_symbols(self):
        return self.k - self.shorten

    def shortened_mask(self):
        mask = np.zeros(self.n, dtype=bool)
        mask[self.k - self.shorten : self.k] = True
        return mask

    def punctured_mask(self):
        mask = np.zeros(self.n, dtype=bool)
        mask[: self.punct] = True
        return mask

    def info_index(self):
        return np.flatnonzero(~self.shortened_mask()[: self.k])

    # commit checks
    def check(self):
        z, nb, mb = self.z, self.nb, self.mb
        if (
            z not in CIRCULANTS
            or mb < 2
            or mb >= nb
            or nb > MAX_NB
            or mb > MAX_MB
            or nb * z > MAX_N
            or 3 * (nb - mb) < nb
            or 6 * (nb - mb) > 5 * nb
            or self.entry_count > TABLE_ENTRIES
        ):
            return DIMENSIONS

        keys = [(row, col) for row, col, _, _ in self.entries]
        if any(a > b for a, b in zip(keys, keys[1:])):
            return ORDER
        if any(row >= mb or col >= nb for row, col in keys):
            return ORDER

        if len(set(keys)) != len(keys):
            return SAME_ROW

        # parity columns off the dual-diagonal pattern are PARITY, whatever their weight
        column_weight = np.bincount([col for _, col in keys], minlength=nb)[: nb - mb]
        if np.any(column_weight < 2) or np.any(column_weight > MAX_COLUMN_WEIGHT):
            return COLUMN_WEIGHT

        row_weight = np.bincount([row for row, _ in keys], minlength=mb)
        if np.any(row_weight < MIN_ROW_WEIGHT) or np.any(row_weight > MAX_ROW_WEIGHT):
            return ROW_WEIGHT

        if any(coef == 0 or shift >= z for _, _, shift, coef in self.entries):
            return ENTRY

        if self._parity() is None:
            return PARITY

        if self.closing == 0:
            return SINGULAR

        if self.punct + self.shorten >= self.k or any(value >= self.buf_len for value in self.k0):
            return RATE_MATCH

        if self.kind == EMS and np.any(row_weight > EMS_MAX_ROW_WEIGHT):
            return CHECK_NODE

        return ACCEPTED

    def _parity(self):
        """a_j and b_j of the parity part, or None when it is not dual-diagonal with wrap."""
        mb, first = self.mb, self.nb - self.mb
        coef = {}
        for row, col, shift, value in self.entries:
            if col >= first:
                if shift != 0:
                    return None
                coef[(row, col - first)] = value
        a, b = [], []
        for j in range(mb):
            rows = sorted(row for row, col in coef if col == j)
            expected = sorted({j, (j + 1) % mb})
            if rows != expected:
                return None
        for j in range(mb):
            a.append(coef[(j, j)])
            b.append(coef[(j, (j - 1) % mb)])
        return a, b

    @property
    def weights(self):
        parity = self._parity()
        if parity is None:
            return None
        a, b = parity
        w = [1]
        for j in range(self.mb - 1):
            w.append(int(gf.div(gf.mul(w[j], a[j]), b[j + 1])))
        return w

    @property
    def closing(self):
        parity = self._parity()
        if parity is None:
            return None
        a, b = parity
        return int(gf.mul(self.weights[-1], a[-1]) ^ b[0])

    # expanded structure
    def _derive(self):
        if self._derived is not None:
            return self._derived
        z, n = self.z, self.n
        entry = np.array(self.entries, dtype=np.int64)
        rows, cols, shifts, coefs = entry.T
        position = np.arange(z)

        # half A holds the edge in the column's lowest block row, B the next and C a third
        half = np.zeros(len(entry), dtype=np.int64)
        other_half = np.zeros((len(entry), 2), dtype=np.int64)
        other_rows = np.zeros((len(entry), 2), dtype=np.int64)
        other_present = np.zeros((len(entry), 2), dtype=bool)
        for col in range(self.nb):
            index = np.flatnonzero(cols == col)
            if not 2 <= len(index) <= MAX_COLUMN_WEIGHT:
                raise ValueError(f"column {col} has {len(index)} entries, the decoder takes 2 or 3")
            index = index[np.argsort(rows[index], kind="stable")]
            half[index] = np.arange(len(index))
            for own in range(len(index)):
                others = [other for other in range(len(index)) if other != own]
                # a weight-2 column repeats its one other half, marked absent
                others = (others + others)[:2]
                other_half[index[own]] = others
                other_rows[index[own]] = rows[index[others]]
                other_present[index[own]] = [True, len(index) == MAX_COLUMN_WEIGHT]

        layers = []
        for row in range(self.mb):
            index = np.flatnonzero(rows == row)
            vn_offset = (position[:, None] + shifts[index][None, :]) % z
            vn = cols[index][None, :] * z + vn_offset
            layers.append(
                {
                    "entries": index,
                    "vn": vn,
                    "slot": half[index][None, :] * n + vn,
                    "other_slots": other_half[index][None, :, :] * n + vn[:, :, None],
                    "other_rows": other_rows[index],
                    "other_present": other_present[index],
                    "coef": coefs[index],
                }
            )

        # every VN's halves in order, for the decision
        weight = np.bincount(cols, minlength=self.nb)
        column_rows = [np.sort(rows[cols == col]) for col in range(self.nb)]
        vn_all = np.arange(n)
        vn_halves = {
            "slot": np.arange(MAX_COLUMN_WEIGHT)[:, None] * n + vn_all[None, :],
            "present": np.repeat(np.arange(MAX_COLUMN_WEIGHT)[:, None] < weight[None, :], z, axis=1),
            "row": np.repeat(
                np.array([[r[min(h, len(r) - 1)] for r in column_rows] for h in range(MAX_COLUMN_WEIGHT)]), z, axis=1
            ),
        }
        self._derived = layers, vn_halves
        return self._derived

    def layers(self):
        return self._derive()[0]

    def vn_halves(self):
        """Message slot, block row and presence of halves A, B and C of every VN, each (3, N)."""
        return self._derive()[1]

    @property
    def slots(self):
        return MAX_COLUMN_WEIGHT * self.n

    def H(self):
        h = np.zeros((self.mb * self.z, self.n), dtype=np.int64)
        position = np.arange(self.z)
        for row, col, shift, coef in self.entries:
            h[row * self.z + position, col * self.z + (position + shift) % self.z] = coef
        return h

    def syndrome(self, words):
        words = np.asarray(words)
        position = np.arange(self.z)
        checks = []
        for row in range(self.mb):
            entries = [entry for entry in self.entries if entry[0] == row]
            cols = np.array([col for _, col, _, _ in entries], dtype=np.int64)
            shifts = np.array([shift for _, _, shift, _ in entries], dtype=np.int64)
            coefs = np.array([coef for _, _, _, coef in entries], dtype=np.int64)
            vn = cols[None, :] * self.z + (position[:, None] + shifts[None, :]) % self.z
            products = gf.MUL[coefs[None, None, :], words[..., vn]]
            checks.append(np.bitwise_xor.reduce(products, axis=-1))
        return np.concatenate(checks, axis=-1)

    def syndrome_weight(self, words):
        return np.count_nonzero(self.syndrome(words), axis=-1)

    # files
    def to_dict(self):
        return {
            "name": self.name,
            "z": self.z,
            "nb": self.nb,
            "mb": self.mb,
            "punct": self.punct,
            "shorten": self.shorten,
            "k0": list(self.k0),
            **({"count": self.count} if self.count else {}),
            **({"kind": self.kind} if self.kind != EMS else {}),
            **({"offset": self.offset} if self.offset is not None else {}),
            "entries": [list(entry) for entry in self.entries],
        }

    @classmethod
    def from_dict(cls, data):
        return cls(
            data["z"],
            data["nb"],
            data["mb"],
            data["entries"],
            punct=data.get("punct", 0),
            shorten=data.get("shorten", 0),
            k0=data.get("k0", (0, 0, 0, 0)),
            name=data.get("name"),
            count=data.get("count"),
            kind=data.get("kind", EMS),
            offset=data.get("offset"),
        )

    def __repr__(self):
        return (
            f"Code({self.name or ''} Z={self.z} nb={self.nb} mb={self.mb} P={self.punct} S={self.shorten} "
            f"entries={len(self.entries)}{' T-EMS' if self.kind == TEMS else ''}"
            f"{'' if self.offset is None else f' offset={self.offset}'})"
        )


def load(name, directory=None):
    path = Path(directory or CODE_DIR) / f"{name}.json"
    with open(path) as handle:
        data = json.load(handle)
    data.setdefault("name", name)
    return Code.from_dict(data)


def expected_reason(name, directory=None):
    path = Path(directory or CODE_DIR) / f"{name}.json"
    with open(path) as handle:
        return json.load(handle).get("refuse", ACCEPTED)


def names(directory=None):
    return sorted(path.stem for path in Path(directory or CODE_DIR).glob("*.json"))
