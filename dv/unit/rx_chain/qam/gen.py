#!/usr/bin/env python3
"""Equalizer to LLR chain test rx_chain_qam."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import rx_gen  # noqa: E402

rx_gen.main("rx_chain_qam")
