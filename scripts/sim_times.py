#!/usr/bin/env python3
"""Print the simulated time of every top-level test, for dv/common/lmb_sim_times.py."""

import argparse
import os
import re
import sys
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.path.abspath(os.environ.get("LMB_BUILD", ROOT / "build")))
# run_sim names each results file after the test case, the seed and the process
RESULTS = re.compile(r"^results_(.+)_(\d+)_(\d+)\.xml$")


def newest_results(folder):
    """The newest results file of each test case and seed in the model's folder, so that an
    older run of the same case does not count."""
    newest = {}
    for path in folder.glob("results_*.xml"):
        match = RESULTS.match(path.name)
        if not match:
            continue
        key = match.group(1, 2)
        if key not in newest or path.stat().st_mtime > newest[key].stat().st_mtime:
            newest[key] = path
    return sorted(newest.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", type=Path, default=BUILD / "top_lmb",
                        help="folder of the lmb_top model with the results files of its runs")
    args = parser.parse_args()

    times, failed = {}, []
    for path in newest_results(args.model):
        for case in ElementTree.parse(path).getroot().iter("testcase"):
            values = {item.get("name"): item.get("value") for item in case.iter("property")}
            if "sim_time_duration" not in values:
                continue
            module, name = case.get("classname"), case.get("name")
            # The run that builds the model is no test
            if not module.startswith("test_"):
                continue
            if case.find("failure") is not None or case.find("error") is not None:
                failed.append(f"{module}.{name} ({path.name})")
            us = float(values["sim_time_duration"]) / 1000.0
            tests = times.setdefault(module, {})
            tests[name] = max(us, tests.get(name, 0.0))
    if not times:
        print(f"sim_times: no results file in {args.model}", file=sys.stderr)
        return 1

    print("SIM_US = {")
    for module in sorted(times):
        print(f'    "{module}": {{')
        for name, us in sorted(times[module].items(), key=lambda item: -item[1]):
            print(f'        "{name}": {us:.1f},')
        print("    },")
    print("}")
    for case in failed:
        print(f"sim_times: {case} failed, so its time may be short", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
