"""Novara-SPS testbench components"""
