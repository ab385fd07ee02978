"""Encoder against galois: every codeword satisfies H c = 0 over GF(64)."""

import galois
import numpy as np
import pytest

from klmodel import code as codes
from klmodel.code import Code
from klmodel.encoder import encode

GF64 = galois.GF(2**6, irreducible_poly="x^6+x+1")


def random_code(rng, z, nb, mb, punct=0, shorten=0):
    """A valid code with random shifts and coefficients, drawn until the commit accepts it."""
    first_parity = nb - mb
    while True:
        entries = []
        for col in range(first_parity):
            for row in sorted(rng.choice(mb, size=2, replace=False)):
                entries.append((int(row), col, int(rng.integers(z)), int(rng.integers(1, 64))))
        for j in range(mb):
            for row in sorted({j, (j + 1) % mb}):
                entries.append((row, first_parity + j, 0, int(rng.integers(1, 64))))
        entries.sort(key=lambda entry: (entry[0], entry[1]))
        code = Code(z, nb, mb, entries, punct=punct, shorten=shorten)
        if code.check() == codes.ACCEPTED:
            return code


def galois_syndrome(code, word):
    return GF64(code.H()) @ GF64(np.asarray(word))


def test_field_matches_galois():
    from klmodel import gf

    a = GF64(np.arange(64))
    assert np.array_equal(np.array(a[:, None] * a[None, :]), gf.MUL)
    assert int(GF64(2) ** 6) == 3
    assert int(GF64(2) ** -1) == 33


SHAPES = [(16, 24, 12), (16, 12, 2), (32, 6, 3), (32, 12, 4), (48, 8, 4), (64, 6, 4), (64, 3, 2)]


@pytest.mark.parametrize("shape", SHAPES, ids=[f"z{z}_nb{nb}_mb{mb}" for z, nb, mb in SHAPES])
def test_random_codes_encode_to_codewords(shape):
    z, nb, mb = shape
    rng = np.random.default_rng(z * nb * mb)
    code = random_code(rng, z, nb, mb, punct=int(rng.integers(z)), shorten=int(rng.integers(z)))
    for _ in range(5):
        info = rng.integers(0, 64, size=code.info_symbols)
        word = encode(code, info)
        assert not np.any(galois_syndrome(code, word))
        assert np.array_equal(word[code.info_index()], info)
        assert not np.any(word[code.shortened_mask()])


def test_unequal_parity_coefficients():
    # a_j differs from b_(j+1) for every j, so w_i is not 1 anywhere but row 0
    z, nb, mb = 16, 8, 4
    a = [3, 17, 40, 9]
    b = [5, 22, 61, 30]
    rng = np.random.default_rng(7)
    entries = []
    for col in range(nb - mb):
        rows = [(col % mb), (col + 2) % mb]
        for row in sorted(rows):
            entries.append((row, col, int(rng.integers(z)), int(rng.integers(1, 64))))
    for j in range(mb):
        entries.append((j, nb - mb + j, 0, a[j]))
        entries.append(((j + 1) % mb, nb - mb + j, 0, b[(j + 1) % mb]))
    entries.sort(key=lambda entry: (entry[0], entry[1]))
    code = Code(z, nb, mb, entries)
    assert code.check() == codes.ACCEPTED
    assert len(set(code.weights)) == mb
    for _ in range(20):
        word = encode(code, rng.integers(0, 64, size=code.info_symbols))
        assert not np.any(galois_syndrome(code, word))


def test_project_codes_encode_to_codewords():
    names = [name for name in codes.names() if codes.expected_reason(name) == codes.ACCEPTED]
    if not names:
        pytest.fail("no accepted test codes found")
    rng = np.random.default_rng(1)
    for name in names:
        code = codes.load(name)
        for _ in range(10):
            word = encode(code, rng.integers(0, 64, size=code.info_symbols))
            assert not np.any(galois_syndrome(code, word)), name


def test_zero_information_gives_zero_codeword():
    rng = np.random.default_rng(3)
    code = random_code(rng, 32, 6, 3)
    assert not np.any(encode(code, np.zeros(code.info_symbols, dtype=np.int64)))


def test_matches_inverse_of_parity_part():
    # parity from H_p^-1 H_u through galois, an encoder that shares nothing with ours
    from klmodel import galois_ref

    rng = np.random.default_rng(9)
    for name in ("n192_r12", "n384_r13", "n384_r56"):
        code = codes.load(name)
        info = rng.integers(0, 64, size=(4, code.info_symbols))
        words = np.stack([encode(code, row) for row in info])
        assert np.array_equal(galois_ref.codewords(code, words[:, : code.k]), words), name
