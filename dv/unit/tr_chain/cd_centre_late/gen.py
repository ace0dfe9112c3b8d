#!/usr/bin/env python3
"""Timing recovery chain test tr_chain_cd_centre_late."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import chain_gen  # noqa: E402

chain_gen.main("tr_chain_cd_centre_late")
