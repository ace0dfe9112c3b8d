#!/usr/bin/env python3
"""Front-end test fe_saturate."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import fe_gen  # noqa: E402

fe_gen.main("fe_saturate")
