#!/usr/bin/env python3
"""Checks of the band centre search test cdc_search_zero."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import search_check  # noqa: E402

search_check.main()
