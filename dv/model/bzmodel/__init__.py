"""Bit-accurate and double-precision reference models of Bronzite-IBDFE."""
