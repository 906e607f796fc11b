#!/usr/bin/env python3
"""Copy a synthesized netlist with the data input of one flop tied to a constant."""

import argparse
import re
import sys
from pathlib import Path

from lmb_drop_reset import module_bodies


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--module", required=True, help="module of the flop, as in the RTL")
    parser.add_argument("--register", required=True,
                        help="one-bit register of that module, by the name of its flop in the netlist")
    parser.add_argument("--level", type=int, choices=(0, 1), default=1)
    args = parser.parse_args()

    text = args.netlist.read_text()
    bodies = list(module_bodies(text, args.module))
    if len(bodies) != 1:
        sys.exit(f"tie-input: {len(bodies)} modules named {args.module} in {args.netlist}, expected one")
    start, end = bodies[0]

    # Any flop cell, named as lmb_drop_reset.py expects
    instance = re.compile(
        rf"^\s*(DFF\w+_ASAP7_75t_R)\s+(\\{re.escape(args.register)}(?:\$\S*)?)\s+\((.*?)\);", re.M | re.S)
    flops = list(instance.finditer(text, start, end))
    if len(flops) != 1:
        sys.exit(f"tie-input: {len(flops)} flops of {args.register} in {args.module}, expected one")
    flop = flops[0]
    pin = re.compile(r"\.D\s*\(([^()]*)\)")
    found = pin.search(text, flop.start(3), flop.end(3))
    if found is None:
        sys.exit(f"tie-input: no D pin on {flop.group(2)}")
    copy = text[:found.start()] + f".D(1'b{args.level})" + text[found.end():]

    # An unchanged copy keeps its time, so the simulation is not compiled again
    args.out.parent.mkdir(parents=True, exist_ok=True)
    if not args.out.is_file() or args.out.read_text() != copy:
        args.out.write_text(copy)
    print(f"tie-input: {args.module} {flop.group(2).strip()} ({flop.group(1)}) has D tied to {args.level}, "
          f"was {found.group(1).strip()}, copy in {args.out}")


if __name__ == "__main__":
    main()
