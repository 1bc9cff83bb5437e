#!/usr/bin/env python3
# ============================================================================
# stat_taps.py
# Decision report taps of the netlist shell
# ============================================================================

"""Writes the assignments that read the decision report from the register
unit's ports in a synthesized top netlist. Synthesis either keeps the port
whole or splits it into one port a bit, leaving out the bits no logic reads."""

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="register unit's module in the netlist")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Declarations of the module, up to its end
    inside = False
    whole = False
    bits = []
    with open(args.netlist) as netlist:
        for line in netlist:
            if not inside:
                inside = re.match(r"module\s+%s\s*\(" % re.escape(args.module), line) is not None
                continue
            if line.startswith("endmodule"):
                break
            if re.match(r"\s*input\s+(\[\d+:\d+\]\s+)?in_stat\s*;", line):
                whole = True
            match = re.match(r"\s*input\s+\\in_stat\[(\d+)\]\s*;", line)
            if match:
                bits.append(int(match.group(1)))

    if not inside:
        sys.exit("stat_taps: no module %s in %s" % (args.module, args.netlist))
    if not whole and not bits:
        sys.exit("stat_taps: %s has no in_stat port" % args.module)

    with open(args.out, "w") as out:
        out.write("// Written by dv/gate/stat_taps.py from %s\n" % args.netlist)
        if whole:
            out.write("assign stat_bits = u_gate.u_regs.in_stat;\n")
        for bit in sorted(bits):
            out.write("assign stat_bits[%d] = u_gate.u_regs.\\in_stat[%d] ;\n" % (bit, bit))


if __name__ == "__main__":
    main()
