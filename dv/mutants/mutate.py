#!/usr/bin/env python3
"""Mutation operators"""

import re

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|state|count|enable|lock|pending|busy|ready|slip|step|timeout|"
    r"flag|clear|commit|sticky|overflow|found|request|load|start|done|last|hit")


def mutate(text):
    """Return the mutated line, or None when no operator applies."""
    code = text.split("//", 1)[0]
    for old, new in OPERATORS:
        position = code.find(old)
        if position >= 0:
            return text[:position] + new + text[position + len(old):]
    return None


def line_class(text):
    return "control" if CONTROL_WORDS.search(text) else "datapath"


# Reset and clear values, and loop headers, which only restructure the build
CONSTANT_LOAD = re.compile(r"^[\w.\[\]]+\s*<=\s*(\d*'[bdh]?[0-9a-fA-F]+|'[01])\s*;$")


def is_candidate(text):
    code = text.split("//", 1)[0].strip()
    if not code or code.startswith(("import", "module", "endmodule", "parameter",
                                     "localparam", "typedef", "`", "for ", "for(")):
        return False
    if CONSTANT_LOAD.match(code):
        return False
    return mutate(text) is not None
