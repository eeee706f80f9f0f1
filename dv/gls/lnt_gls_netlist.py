#!/usr/bin/env python3
# ============================================================================
# lnt_gls_netlist.py : prepare the synthesized top for the testbenches
# ============================================================================

import argparse
import re
import sys

TOP_HEADER = re.compile(r"^module lnt_prach_top\(", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--vector", action="append", default=[],
                        help="top-level signal the testbench reads as one vector")
    args = parser.parse_args()

    text = open(args.netlist).read()
    header = TOP_HEADER.search(text)
    if not header:
        sys.exit(f"{args.netlist}: no module lnt_prach_top")
    end = text.index("\nendmodule", header.start())
    top = text[header.start():end]

    # Synthesis drops the parameters, which the testbenches still set
    params = ", ".join(f"parameter {item.replace('=', ' = ')}" for item in args.param)
    top = top.replace("module lnt_prach_top(", f"module lnt_prach_top #({params}) (", 1)

    # Synthesis splits a vector whose bits go to different units into one
    # wire per bit, and the testbench reads it whole
    for name in args.vector:
        bits = sorted(int(bit) for bit in re.findall(rf"wire \\{name}\[(\d+)\] ;", top))
        if not bits or bits != list(range(len(bits))):
            sys.exit(f"{args.netlist}: no bits 0 to n of {name} in lnt_prach_top")
        parts = ", ".join(f"\\{name}[{bit}] " for bit in reversed(bits))
        top += f"\n  wire [{len(bits) - 1}:0] {name};\n  assign {name} = {{{parts}}};"

    open(args.out, "w").write(text[:header.start()] + top + text[end:])


if __name__ == "__main__":
    main()
