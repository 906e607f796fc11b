#!/usr/bin/env python3
"""Copy a synthesized netlist with one reset flop swapped for a flop without reset."""

import argparse
import re
import sys
from pathlib import Path

RESET_FLOP = "DFFASRHQNx1_ASAP7_75t_R"
PLAIN_FLOP = "DFFHQNx1_ASAP7_75t_R"
KEPT_PINS = ("CLK", "D", "QN")


def module_bodies(text, module):
    """Start and end of each module whose name is the given one, or a parameterized copy of it."""
    name = re.compile(rf"^module\s+\\?(\$paramod\S*\\)?{re.escape(module)}(\W|$)", re.M)
    for match in name.finditer(text):
        end = text.find("\nendmodule", match.end())
        if end < 0:
            sys.exit(f"drop-reset: module {module} has no end")
        yield match.start(), end


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--module", required=True, help="module of the flop, as in the RTL")
    parser.add_argument("--register", required=True,
                        help="one-bit register of that module, by the name of its flop in the netlist")
    args = parser.parse_args()

    text = args.netlist.read_text()
    bodies = list(module_bodies(text, args.module))
    if len(bodies) != 1:
        sys.exit(f"drop-reset: {len(bodies)} modules named {args.module} in {args.netlist}, expected one")
    start, end = bodies[0]

    # Yosys names a flop after its register, or after the output port that the register
    # drives, with the bit index if any and the kind of flop
    instance = re.compile(
        rf"^(\s*){RESET_FLOP}\s+(\\{re.escape(args.register)}(?:\$\S*)?)\s+\((.*?)\);", re.M | re.S)
    flops = list(instance.finditer(text, start, end))
    if len(flops) != 1:
        sys.exit(f"drop-reset: {len(flops)} reset flops of {args.register} in {args.module}, expected one")
    flop = flops[0]

    pins = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", flop.group(3)))
    if sorted(pins) != sorted(KEPT_PINS + ("RESETN", "SETN")):
        sys.exit(f"drop-reset: unexpected pins {sorted(pins)} on {flop.group(2)}")
    indent = flop.group(1)
    connections = ",\n".join(f"{indent}  .{pin}({pins[pin]})" for pin in KEPT_PINS)
    swapped = f"{indent}{PLAIN_FLOP} {flop.group(2)} (\n{connections}\n{indent});"
    copy = text[:flop.start()] + swapped + text[flop.end():]

    # An unchanged copy keeps its time, so make does not compile it again
    args.out.parent.mkdir(parents=True, exist_ok=True)
    if not args.out.is_file() or args.out.read_text() != copy:
        args.out.write_text(copy)
    print(f"drop-reset: {args.module} {flop.group(2).strip()} is now {PLAIN_FLOP}, "
          f"RESETN was {pins['RESETN'].strip()}, SETN was {pins['SETN'].strip()}, copy in {args.out}")


if __name__ == "__main__":
    main()
