#!/usr/bin/env python3
"""Copy a synthesized netlist with one reset flop swapped for a flop without reset."""

import re
import sys

from lmb_netlist_copy import arguments, one_flop, write_copy

RESET_FLOP = "DFFASRHQNx1_ASAP7_75t_R"
PLAIN_FLOP = "DFFHQNx1_ASAP7_75t_R"
KEPT_PINS = ("CLK", "D", "QN")


def main():
    args = arguments(__doc__)
    text = args.netlist.read_text()
    flop = one_flop(text, args, re.escape(RESET_FLOP), "drop-reset")

    pins = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", flop.group(4)))
    if sorted(pins) != sorted(KEPT_PINS + ("RESETN", "SETN")):
        sys.exit(f"drop-reset: unexpected pins {sorted(pins)} on {flop.group(3)}")
    indent = flop.group(1)
    connections = ",\n".join(f"{indent}  .{pin}({pins[pin]})" for pin in KEPT_PINS)
    swapped = f"{indent}{PLAIN_FLOP} {flop.group(3)} (\n{connections}\n{indent});"
    write_copy(args.out, text[:flop.start()] + swapped + text[flop.end():])
    print(f"drop-reset: {args.module} {flop.group(3).strip()} is now {PLAIN_FLOP}, "
          f"RESETN was {pins['RESETN'].strip()}, SETN was {pins['SETN'].strip()}, copy in {args.out}")


if __name__ == "__main__":
    main()
