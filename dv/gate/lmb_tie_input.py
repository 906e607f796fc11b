#!/usr/bin/env python3
"""Copy a synthesized netlist with the data input of one flop tied to a constant."""

import re
import sys

from lmb_netlist_copy import arguments, one_flop, write_copy


def main():
    args = arguments(__doc__, lambda parser: parser.add_argument("--level", type=int, choices=(0, 1), default=1))
    text = args.netlist.read_text()
    flop = one_flop(text, args, r"DFF\w+_ASAP7_75t_R", "tie-input")

    found = re.compile(r"\.D\s*\(([^()]*)\)").search(text, flop.start(4), flop.end(4))
    if found is None:
        sys.exit(f"tie-input: no D pin on {flop.group(3)}")
    write_copy(args.out, text[:found.start()] + f".D(1'b{args.level})" + text[found.end():])
    print(f"tie-input: {args.module} {flop.group(3).strip()} ({flop.group(2)}) has D tied to {args.level}, "
          f"was {found.group(1).strip()}, copy in {args.out}")


if __name__ == "__main__":
    main()
