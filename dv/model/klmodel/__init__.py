"""Bit-exact model of Klatovy-LDPC."""

from . import channel, code, decoder, ems, fft_spa, gf  # noqa: F401
