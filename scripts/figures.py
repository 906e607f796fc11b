#!/usr/bin/env python3
"""Collect the FIGURE lines of the test logs under build/logs into build/figures.txt."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# Figures a full make test must leave, with the test that prints each
EXPECTED = {
    "latency_32": "dv/top/test_perf.py latency",
    "latency_64": "dv/top/test_perf.py latency",
    "latency_128": "dv/top/test_perf.py latency",
    "latency_256": "dv/top/test_perf.py latency",
    "single_bank_read_stream": "dv/top/test_perf.py single_bank_stream",
    "read_bandwidth": "dv/top/test_perf.py bandwidth_read",
    "read_upstream_link": "dv/top/test_perf.py bandwidth_read",
    "mix_bandwidth": "dv/top/test_perf.py bandwidth_mix",
    "mix_upstream_link": "dv/top/test_perf.py bandwidth_mix",
    "link_bytes_per_read": "dv/top/test_perf.py link_overhead",
    "commit_latency": "dv/top/test_reconfig.py commit_latency",
    "long_delay_read_bandwidth": "dv/top/test_phy_delay.py longest_delay_read_bandwidth",
}

# FIGURE <name> <value> <unit> <op> <limit>, or none in place of op and limit, then any
# number of key=value details
NUMBER = r"[-+]?\d+(?:\.\d+)?"
FIGURE = re.compile(rf"^FIGURE (\w+) ({NUMBER}) (\S+) (?:none|(<=|>=) ({NUMBER}))((?: \w+=\S+)*)$")


def verdict(value, op, limit):
    if op is None:
        return "no target"
    met = float(value) <= float(limit) if op == "<=" else float(value) >= float(limit)
    return "met" if met else "missed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", type=Path, default=ROOT / "build" / "logs")
    parser.add_argument("--output", type=Path, default=ROOT / "build" / "figures.txt")
    args = parser.parse_args()

    rows, errors = [], []
    for log in sorted(args.logs.glob("*.log")):
        for number, line in enumerate(log.read_text(errors="replace").splitlines(), start=1):
            text = line.strip()
            if not text.startswith("FIGURE"):
                continue
            match = FIGURE.match(text)
            if not match:
                errors.append(f"{log.name}:{number}: unreadable figure line: {text}")
                continue
            name, value, unit, op, limit, details = match.groups()
            target = f"{op} {limit}" if op else "none"
            rows.append((name, value, unit, target, verdict(value, op, limit), log.stem, details.strip()))

    found = {row[0] for row in rows}
    for name, test in EXPECTED.items():
        if name not in found:
            errors.append(f"figure {name} missing, printed by {test}")

    header = ("Figure", "Value", "Unit", "Target", "Result", "Test", "Details")
    table = [header] + sorted(rows)
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in table]
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text("\n".join(lines + errors) + "\n")
    print("\n".join(lines))
    for error in errors:
        print(f"figures: {error}")
    if errors:
        return 1
    print(f"figures: {len(rows)} figures in {args.output.relative_to(ROOT) if args.output.is_relative_to(ROOT) else args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
