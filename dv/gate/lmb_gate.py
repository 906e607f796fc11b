#!/usr/bin/env python3
"""Run one top-level test of dv/top on the synthesized netlist of lmb_top."""

import argparse
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv" / "common", ROOT / "dv" / "top"):
    sys.path.insert(0, str(folder))

from lmb_runner import run_sim  # noqa: E402
from lmb_top_common import seeds, top_env  # noqa: E402

CELL_MODELS = (
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
)

# Verilator ignores the specify blocks of the cell models, and only the cell models have a
# timescale. Wide ports between the kept modules look like combinational loops to it,
# which costs speed only. The flops are the platform's own UDPs, simulated in two states,
# so a flop without reset starts from a random value as in the RTL tests.
VERILATOR_ARGS = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "-Wno-UNOPTFLAT"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cells", type=Path, required=True, help="folder of the ASAP7 Verilog cell models")
    parser.add_argument("--module", default="data", help="dv/top/test_<module>.py")
    parser.add_argument("--testcase", default="random_data")
    parser.add_argument("--seed", type=int, help="the first seed of the test in seeds.txt by default")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1", help="compiler optimization of the model")
    args = parser.parse_args()

    missing = [path for path in [args.netlist] + [args.cells / name for name in CELL_MODELS]
               if not path.is_file()]
    if missing:
        sys.exit(f"gls: missing {', '.join(str(path) for path in missing)}")

    seed = args.seed if args.seed is not None else seeds(args.testcase)[0]
    sources = [args.cells / name for name in CELL_MODELS] + [args.netlist.resolve()]
    start = time.monotonic()
    run_sim("gate_lmb", "lmb_top", f"test_{args.module}", ROOT / "dv" / "top",
            filelists=["sim_models.f"], sources=sources, seed=seed, testcase=args.testcase,
            extra_env=top_env(), build_args=VERILATOR_ARGS + ["-CFLAGS", args.opt],
            build_jobs=args.build_jobs)
    print(f"gls: test_{args.module} {args.testcase} seed {seed} passed on {args.netlist} "
          f"in {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
