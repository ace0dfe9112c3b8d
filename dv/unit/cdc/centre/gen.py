#!/usr/bin/env python3
"""Dispersion compensator test cdc_centre."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import cdc_gen  # noqa: E402

cdc_gen.main("cdc_centre")
