"""Floating-point reference model of Flamingo-OFDMRX."""
