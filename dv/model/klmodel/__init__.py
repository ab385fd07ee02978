"""Bit-exact model of Klatovy-LDPC."""

from . import channel, code, decoder, ems, fft_spa, gf, qam, tems

__all__ = ["channel", "code", "decoder", "ems", "fft_spa", "gf", "qam", "tems"]
