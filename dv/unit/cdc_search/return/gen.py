#!/usr/bin/env python3
"""Band centre search test cdc_search_return."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import search_gen  # noqa: E402

search_gen.main("cdc_search_return")
