"""Bit-accurate and floating-point reference models of Holyhead-BDM."""
