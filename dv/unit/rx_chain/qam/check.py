#!/usr/bin/env python3
"""Checks of the equalizer to LLR chain test rx_chain_qam."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import rx_check  # noqa: E402

rx_check.main()
