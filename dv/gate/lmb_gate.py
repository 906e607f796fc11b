#!/usr/bin/env python3
"""Run a cocotb test of the RTL suite on a synthesized netlist, lmb_top by default, or on
the RTL at the reduced sizes of that netlist."""

import argparse
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
for folder in (ROOT / "dv" / "common", ROOT / "dv" / "top"):
    sys.path.insert(0, str(folder))

from lmb_runner import BUILD, run_sim  # noqa: E402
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


def ports_only(top, folder):
    """Only the ports of the top public, through a control file of its own, because every
    signal public multiplies the generated code of a netlist about nine times."""
    folder.mkdir(parents=True, exist_ok=True)
    config = folder / "ports.vlt"
    lines = ["`verilator_config"]
    lines += [f'public_flat_rw -module "{top}" -var "*{suffix}"' for suffix in ("_i", "_ni", "_o")]
    text = "\n".join(lines) + "\n"
    # Verilator rebuilds the model when the file is newer than its output, so an
    # unchanged file is left alone
    if not config.is_file() or config.read_text() != text:
        config.write_text(text)
    return ["--no-public-flat-rw", str(config)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--rtl", action="store_true", help="run on rtl/<top>.f instead of a netlist")
    parser.add_argument("--define", action="append", default=[], help="NAME=VALUE for the RTL build")
    parser.add_argument("--cells", type=Path, required=True, help="folder of the ASAP7 Verilog cell models")
    parser.add_argument("--top", default="lmb_top")
    parser.add_argument("--tests", type=Path, default=ROOT / "dv" / "top", help="folder of the test module")
    parser.add_argument("--module", default="data", help="test_<module>.py in the tests folder")
    parser.add_argument("--testcase", default="random_data", help="one cocotb test, or several with commas")
    parser.add_argument("--seed", type=int, help="by default the first seed of seeds.txt, or 1")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1", help="compiler optimization of the model")
    args = parser.parse_args()

    if args.rtl == (args.netlist is not None):
        sys.exit("gls: give either --netlist or --rtl")
    wanted = [] if args.rtl else [args.netlist] + [args.cells / name for name in CELL_MODELS]
    missing = [path for path in wanted if not path.is_file()]
    if missing:
        sys.exit(f"gls: missing {', '.join(str(path) for path in missing)}")

    testcases = args.testcase.split(",")
    seed = args.seed
    if seed is None:
        try:
            seed = seeds(testcases[0])[0]
        except KeyError:
            seed = 1
    start = time.monotonic()
    if args.rtl:
        defines = dict(define.split("=", 1) for define in args.define)
        filelist = "lmb_top.f" if args.top == "lmb_top" else f"{args.top.removeprefix('lmb_')}.f"
        run_sim(f"gate_rtl_{args.top}", args.top, f"test_{args.module}", args.tests.resolve(),
                filelists=["sim_models.f", filelist], defines=defines, seed=seed, testcase=testcases,
                extra_env=top_env(), build_jobs=args.build_jobs)
        design = f"the RTL with {' '.join(args.define) or 'full sizes'}"
    else:
        name = f"gate_{args.top}"
        sources = [args.cells / cell for cell in CELL_MODELS] + [args.netlist.resolve()]
        build_args = ports_only(args.top, BUILD / name) + VERILATOR_ARGS + ["-CFLAGS", args.opt]
        run_sim(name, args.top, f"test_{args.module}", args.tests.resolve(), filelists=["sim_models.f"],
                sources=sources, seed=seed, testcase=testcases, extra_env=top_env(),
                build_args=build_args, build_jobs=args.build_jobs)
        design = args.netlist
    print(f"gls: test_{args.module} {args.testcase} seed {seed} passed on {design} "
          f"in {time.monotonic() - start:.0f} s")


if __name__ == "__main__":
    main()
