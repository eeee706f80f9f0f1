#!/usr/bin/env python3
# ============================================================================
# lnt_dedup.py : find modules with equal bodies in an RTLIL file
# ============================================================================

import re
import sys

MODULE = re.compile(r"^module (\S+)\n(.*?)^end$", re.S | re.M)
COUNTER = re.compile(r"\$\d+")
HDLNAME = re.compile(r"^\s*attribute \\hdlname .*\n", re.M)


def normalize(body):
    # Yosys numbers internal names from one design-wide counter, so equal
    # bodies differ only in those numbers until they are renumbered in order.
    numbers = {}

    def renumber(match):
        return "$#" + str(numbers.setdefault(match.group(0), len(numbers)))

    return COUNTER.sub(renumber, HDLNAME.sub("", body))


def main():
    keepers = {}
    for name, body in MODULE.findall(open(sys.argv[1]).read()):
        key = (name.split("$")[0], normalize(body))
        if key in keepers:
            print(name[1:], keepers[key][1:])
        else:
            keepers[key] = name


if __name__ == "__main__":
    main()
