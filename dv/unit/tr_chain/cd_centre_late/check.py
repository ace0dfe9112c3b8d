#!/usr/bin/env python3
"""Checks of the timing recovery chain test tr_chain_cd_centre_late."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import chain_check  # noqa: E402

chain_check.main()
