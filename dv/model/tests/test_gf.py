# GF(64) tables and arithmetic against galois
import galois
import numpy as np
import pytest

from klmodel import gf

GF = galois.GF(2**6, irreducible_poly="x^6+x+1")


def test_tables_match_galois():
    alpha = GF(2)
    assert GF.irreducible_poly == galois.Poly.Str("x^6 + x + 1")
    assert alpha == GF.primitive_element
    for power in range(63):
        assert gf.EXP[power] == int(alpha**power)
        assert gf.LOG[gf.EXP[power]] == power


def test_every_product_and_quotient():
    a = np.repeat(np.arange(64), 64)
    b = np.tile(np.arange(64), 64)
    assert np.array_equal(gf.mul(a, b), np.asarray(GF(a) * GF(b)))
    nonzero = b != 0
    assert np.array_equal(gf.div(a[nonzero], b[nonzero]), np.asarray(GF(a[nonzero]) / GF(b[nonzero])))


def test_worked_examples():
    assert gf.EXP[6] == 3
    assert gf.inv(2) == 33
    assert gf.mul(2, 33) == 1
    assert gf.mul(0, 17) == 0 and gf.mul(17, 0) == 0


def test_division_by_zero_is_refused():
    with pytest.raises(ZeroDivisionError):
        gf.div([1, 2], [3, 0])
