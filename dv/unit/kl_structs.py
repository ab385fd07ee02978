# Packed layouts of the kl_pkg structs that the unit testbenches drive and read
import numpy as np

MAX_MB = 12
RW_BITS = 5


class Fields:
    """A packed struct as (name, width) fields, the most significant first."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        word = int(word)
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


def array(values, width):
    """Elements packed from the least significant end, element 0 first."""
    word = 0
    for index, value in enumerate(values):
        value = int(value)
        assert 0 <= value < (1 << width), f"element {index} = {value} does not fit {width} bits"
        word |= value << (index * width)
    return word


def elements(word, width, count):
    return [(int(word) >> (index * width)) & ((1 << width) - 1) for index in range(count)]


# kl_lane_ctl_t
CTL = Fields(("valid", 1), ("beat", 4), ("edge_idx", RW_BITS), ("dc", RW_BITS), ("tag", 4))


def pack_ctl(valid, beat, edge_idx=0, dc=0, tag=0):
    return CTL.pack(valid=valid, beat=beat, edge_idx=edge_idx, dc=dc, tag=tag)


def random_ctl(rng, valid, beat):
    """A control word with random edge, weight and tag fields."""
    return pack_ctl(valid, beat, rng.randrange(1 << RW_BITS), rng.randrange(1 << RW_BITS), rng.randrange(16))


def ctl_valid(word):
    return CTL.unpack(word)["valid"]


def ctl_beat(word):
    return CTL.unpack(word)["beat"]


# kl_code_t
CODE = Fields(
    ("valid", 1), ("z", 7), ("nb", 6), ("mb", 5), ("entries", 8), ("punct", 9), ("shorten", 9), ("k0", 48),
    ("buf_len", 13), ("row_weight", MAX_MB * RW_BITS), ("weight", MAX_MB * 6), ("closing", 6),
    ("cnp_kind", 1), ("offset_en", 1), ("offset", 8), ("k0_aligned", 4), ("k0_sym", 36),
)
CNP_EMS = 0
CNP_TEMS = 1


def code_kind(code):
    """CODE_CNP.KIND of a code: 1 for a T-EMS code, 0 otherwise."""
    kind = getattr(code, "kind", None)
    if isinstance(kind, str):
        return CNP_TEMS if kind.lower() == "tems" else CNP_EMS
    return int(kind or 0)


def code_offset(code):
    """(OFFSET_EN, OFFSET) of a code, (0, 0) when it has no offset of its own."""
    offset = getattr(code, "offset", None)
    return (0, 0) if offset is None else (1, int(offset))


def code_fields(code, weights=None, closing=None):
    """Every field of a committed code as kl_regs presents it, with per-row arrays as lists."""
    weights = list(code.weights if weights is None else weights)
    rows = np.bincount([row for row, _, _, _ in code.entries], minlength=MAX_MB)
    offset_en, offset = code_offset(code)
    return {
        "valid": 1, "z": code.z, "nb": code.nb, "mb": code.mb, "entries": len(code.entries),
        "punct": code.punct, "shorten": code.shorten, "k0": list(code.k0), "buf_len": code.buf_len,
        "row_weight": [int(value) for value in rows], "weight": weights + [0] * (MAX_MB - len(weights)),
        "closing": code.closing if closing is None else closing,
        "cnp_kind": code_kind(code), "offset_en": offset_en, "offset": offset,
        "k0_aligned": sum(1 << rv for rv, k0 in enumerate(code.k0) if k0 % 6 == 0),
        "k0_sym": [k0 // 6 for k0 in code.k0],
    }


def pack_code(code, **changes):
    """kl_code_t of a committed code, with any field replaced by changes."""
    fields = code_fields(code)
    fields.update(changes)
    for name, width in (("k0", 12), ("row_weight", RW_BITS), ("weight", 6), ("k0_sym", 9)):
        if isinstance(fields[name], (list, tuple)):
            fields[name] = array(fields[name], width)
    return CODE.pack(**fields)


def unpack_code(word):
    fields = CODE.unpack(word)
    fields["k0"] = elements(fields["k0"], 12, 4)
    fields["row_weight"] = elements(fields["row_weight"], RW_BITS, MAX_MB)
    fields["weight"] = elements(fields["weight"], 6, MAX_MB)
    fields["k0_sym"] = elements(fields["k0_sym"], 9, 4)
    return fields


def pack_table(words):
    """kl_code_table_t from the words of codes 0 up."""
    return array(words, CODE.width)


def table_code(word, index):
    return unpack_code((int(word) >> (CODE.width * index)) & ((1 << CODE.width) - 1))
