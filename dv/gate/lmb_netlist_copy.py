"""Shared steps of the netlist editors: the arguments, the one flop to change and the copy."""

import argparse
import re
import sys
from pathlib import Path


def arguments(description, extra=None):
    """Netlist, copy, module and register, plus whatever extra adds to the parser."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--module", required=True, help="module of the flop, as in the RTL")
    parser.add_argument("--register", required=True,
                        help="one-bit register of that module, by the name of its flop in the netlist")
    if extra:
        extra(parser)
    return parser.parse_args()


def module_bodies(text, module, tool):
    """Start and end of each module whose name is the given one, or a parameterized copy of it."""
    name = re.compile(rf"^module\s+\\?(\$paramod\S*\\)?{re.escape(module)}(\W|$)", re.M)
    for match in name.finditer(text):
        end = text.find("\nendmodule", match.end())
        if end < 0:
            sys.exit(f"{tool}: module {module} has no end")
        yield match.start(), end


def one_flop(text, args, cell, tool):
    """The only instance of a flop cell matching cell named after the register, in the one module.

    Yosys names a flop after its register, or after the output port that the register
    drives, with the bit index if any and the kind of flop. Groups: indent, cell, name, pins.
    """
    bodies = list(module_bodies(text, args.module, tool))
    if len(bodies) != 1:
        sys.exit(f"{tool}: {len(bodies)} modules named {args.module} in {args.netlist}, expected one")
    start, end = bodies[0]
    instance = re.compile(
        rf"^(\s*)({cell})\s+(\\{re.escape(args.register)}(?:\$\S*)?)\s+\((.*?)\);", re.M | re.S)
    flops = list(instance.finditer(text, start, end))
    if len(flops) != 1:
        sys.exit(f"{tool}: {len(flops)} flops of {args.register} in {args.module}, expected one")
    return flops[0]


def write_copy(out, copy):
    """An unchanged copy keeps its time, so make does not compile it again."""
    out.parent.mkdir(parents=True, exist_ok=True)
    if not out.is_file() or out.read_text() != copy:
        out.write_text(copy)
