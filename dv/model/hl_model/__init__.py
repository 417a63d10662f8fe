"""Handloom-TDC transaction-level reference model."""
