"""Mindelo-GNSS reference model: signal generator, codes, firmware helpers and the two model layers."""
