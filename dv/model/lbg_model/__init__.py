"""Bit-exact transaction-level reference model of the Lubango-DPD transmit chain."""
