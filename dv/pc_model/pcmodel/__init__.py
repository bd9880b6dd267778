"""Bit-accurate and double-precision models of the downlink precoder."""
