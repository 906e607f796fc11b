"""Build and run one cocotb testbench on Verilator."""

import contextlib
import fcntl
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results
from lmb_budget import bound as sim_bound
from lmb_run_times import longest_seconds

ROOT = Path(__file__).resolve().parents[2]
# make exports LMB_BUILD as its BUILD, and every model, log and data file goes under it
BUILD = Path(os.path.abspath(os.environ.get("LMB_BUILD", ROOT / "build")))

# Verilator writes functions of up to about 40,000 lines for the clocked logic of a large
# model when only its ports are public, and gcc takes minutes on each of them at -O2.
# Splitting them at this many statements cuts the CPU time of the lmb_top build by about a
# quarter, and the run time does not change measurably.
SPLIT_STATEMENTS = 2000

# The model code is compiled with -O2, and the code that runs once at start-up
# (constructors, initial values) with -O0, where -O2 costs minutes on the top level.
# At -O1 the lmb_top model built in 60% of the CPU time of -O2 without the split, but a
# top-level test ran 40% longer, so -O2 costs less in all. MAKEFLAGS is set whole, so that
# no jobserver of an outer make leaks into the build.
MAKE_FLAGS = "OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0"
BUILD_JOBS = int(os.environ.get("LMB_BUILD_JOBS", "4"))
LOGS = BUILD / "logs"

# make test and make regress set LMB_COVERAGE, and every simulation then leaves its own data
# file. A model built with and then without it is built again, mostly from the cache.
COVERAGE = bool(os.environ.get("LMB_COVERAGE"))
COVERAGE_DATA = Path(os.environ.get("LMB_COVERAGE_DATA", BUILD / "coverage" / "data"))


# cocotb builds with --public-flat-rw, which makes every signal of the design public and
# writable. Verilator must then assume that any of them can change between two evaluations,
# so it cannot fold them and evaluates all the logic that reads them on every call of the
# model, which is once per clock edge and per write from Python. We build without it: the
# inputs of the top module (ports ending in _i or _ni) are public and writable, its outputs
# public and read-only, and the other signals a testbench reads are listed here per top level
# as (module, signal), read-only. LMB_PUBLIC_ALL=1 builds with every signal public and
# writable, for probing by hand.
INPUTS = ("*_i", "*_ni")
OUTPUTS = ("*_o", "*_no")
READ_SIGNALS = {
    "tb_sched": [("lmb_sched_cand", "drain_q"), ("lmb_refresh_sc", "offer")],
    "lmb_cfg_seq_formal": [("lmb_cfg_seq_formal", name) for name in ("open_q", "hold_q", "held_q", "boot_q", "copy_seq_q", "copy_wanted_q")],
    "lmb_link_tx_formal": [("lmb_link_tx_formal", name) for name in ("replayed", "resp_out", "seq")]
    + [("lmb_link_tx", "stored")],
}
PUBLIC_ALL = bool(os.environ.get("LMB_PUBLIC_ALL"))

# Each simulation of a pytest node may take LMB_CPU_FACTOR times the longest CPU seconds that
# dv/common/lmb_run_times.py gives for the node's test file, and at least LMB_CPU_FLOOR
# seconds. The factor leaves room for a loaded or small machine, where the CPU time of a run
# grows too, so the bound only stops a hung or runaway simulation. LMB_CPU_FACTOR=0 turns it
# off. A CPU limit that the caller has already set on pytest, as the planted-fault runs do,
# takes its place if it is lower. A simulation outside pytest (make gls) has no bound here.
CPU_FACTOR = float(os.environ.get("LMB_CPU_FACTOR", "5"))
CPU_FLOOR = float(os.environ.get("LMB_CPU_FLOOR", "300"))
# Seconds between SIGXCPU and SIGKILL, for a simulator that does not die of the first
CPU_GRACE = 10


class CpuBoundExceeded(RuntimeError):
    """A simulation reached its CPU bound. dv/conftest.py fails the test even where it is an
    expected failure."""


class SimBoundExceeded(RuntimeError):
    """A cocotb test ran to its simulated-time bound (lmb_budget). dv/conftest.py fails the test
    even where it is an expected failure."""


def bound_stops(results, toplevel):
    """The cocotb tests of a results file that failed at their simulated-time bound, each as
    a line that names the bound. A failed test that ran as long as its bound was stopped there,
    because the bound ends it at that time, while a shorter timeout of its own ends it sooner."""
    stops = []
    try:
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return stops
    for case in cases:
        if case.find("failure") is None and case.find("error") is None:
            continue
        fullname = f"{case.get('classname')}.{case.get('name')}"
        bound = sim_bound(fullname, toplevel)
        values = {item.get("name"): item.get("value") for item in case.iter("property")}
        ran = float(values.get("sim_time_duration") or 0.0)
        if bound is not None and ran >= bound.ns - 1.0:
            stops.append(f"{fullname} was stopped at its simulated-time bound of {bound} after "
                         f"{ran / 1000:g} us")
    return stops


class CpuBound:
    """CPU seconds that each simulation process may take, and where the figure comes from.
    own is False for a limit the process inherits, which needs no setting."""

    def __init__(self, seconds, origin, own=True):
        self.seconds, self.origin, self.own = seconds, origin, own

    def __str__(self):
        return f"{self.seconds} s ({self.origin})"


def current_node():
    return os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0] or None


def cpu_bound(node=None):
    """Bound of the simulations of a pytest node, by default the one that is running, or None."""
    node = node or current_node()
    bound = None
    if node and CPU_FACTOR > 0:
        seconds = longest_seconds(node)
        bound = CpuBound(int(max(CPU_FLOOR, CPU_FACTOR * seconds)),
                         f"LMB_CPU_FACTOR {CPU_FACTOR:g} times {seconds} s of {node.split('::')[0]} "
                         f"in dv/common/lmb_run_times.py, at least LMB_CPU_FLOOR {CPU_FLOOR:g} s")
    inherited, _ = resource.getrlimit(resource.RLIMIT_CPU)
    if inherited != resource.RLIM_INFINITY and (bound is None or inherited <= bound.seconds):
        bound = CpuBound(inherited, "the CPU limit of the pytest process", own=False)
    return bound


def run_bounded(command, cwd, env, stdout, bound):
    """Run one simulator command with its CPU time held to the bound. Raises CpuBoundExceeded
    when the limit stopped it, and RuntimeError on any other failure, as cocotb does."""
    start = cpu_seconds()
    stderr = None if stdout is None else subprocess.STDOUT
    with subprocess.Popen(command, cwd=cwd, env=env, stdout=stdout, stderr=stderr) as process:
        try:
            # The limit is set from here rather than in the child before exec, because the
            # pytest-xdist worker runs threads, and the simulator's first microseconds count
            # against it all the same
            if bound.own:
                _, hard = resource.getrlimit(resource.RLIMIT_CPU)
                ceiling = bound.seconds + CPU_GRACE
                if hard != resource.RLIM_INFINITY:
                    ceiling = min(ceiling, hard)
                with contextlib.suppress(ProcessLookupError):
                    resource.prlimit(process.pid, resource.RLIMIT_CPU, (min(bound.seconds, ceiling), ceiling))
            code = process.wait()
        except BaseException:
            process.kill()
            raise
    used = cpu_seconds() - start
    if code == -signal.SIGXCPU or (code == -signal.SIGKILL and used >= bound.seconds):
        raise CpuBoundExceeded(f"the simulator was stopped at its CPU bound of {bound} after "
                               f"{used:.0f} CPU s (exit {code})")
    if code != 0:
        raise RuntimeError(f"Command failed with return code: {code}")


class Verilator(cocotb_runner.Verilator):
    # Set by run_sim for the simulation, and None for the build
    cpu_bound = None

    def _build_command(self):
        commands = super()._build_command()
        if not PUBLIC_ALL:
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands

    def _execute_cmds(self, cmds, cwd, stdout=None):
        if self.cpu_bound is None:
            return super()._execute_cmds(cmds, cwd, stdout)
        for cmd in cmds:
            self.log.info("Running command %s in directory %s with a CPU bound of %s",
                          " ".join(str(arg) for arg in cmd), cwd, self.cpu_bound)
            run_bounded(cmd, cwd, self.env, stdout, self.cpu_bound)
        return None


def public_control(toplevel):
    """Verilator control file that makes the ports of the top module and the listed signals
    public."""
    lines = ["`verilator_config"]
    lines += [f'public_flat_rw -module "{toplevel}" -var "{pattern}"' for pattern in INPUTS]
    lines += [f'public_flat_rd -module "{toplevel}" -var "{pattern}"' for pattern in OUTPUTS]
    lines += [f'public_flat_rd -module "{module}" -var "{signal}"'
              for module, signal in READ_SIGNALS.get(toplevel, [])]
    return "\n".join(lines) + "\n"


def build_env(jobs=None):
    """Compiler settings of every build: optimisation levels and the shared compiler cache."""
    os.environ["MAKEFLAGS"] = MAKE_FLAGS
    if shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
        os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs or BUILD_JOBS


def cpu_seconds():
    """User and system seconds of the processes this one has waited for: Verilator, make and
    the compilers of a build."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def node_name():
    """File name of the pytest node that is running, or None outside pytest."""
    node = os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" (", 1)[0]
    if not node:
        return None
    return re.sub(r"[^A-Za-z0-9_.\[\]-]+", "_", node.replace("::", "__").replace("/", "."))


def node_log():
    """Log file of the pytest node that is running, or None outside pytest."""
    name = node_name()
    return LOGS / f"{name}.log" if name else None


# Nodes whose log this process has started, so that a node's first run empties its log
_started_logs = set()


def keep_log(part, log):
    """Append one simulation log to the node's log and repeat it on stdout, where pytest and
    the capfd checks of the tests read it."""
    text = part.read_text(errors="replace") if part.exists() else ""
    if log is not None:
        with open(log, "a" if log in _started_logs else "w") as out:
            out.write(text)
        _started_logs.add(log)
    sys.stdout.write(text)
    sys.stdout.flush()


def read_filelist(name):
    """Expand an rtl/*.f list into include folders and source files."""
    includes, sources = [], []
    for raw in (ROOT / "rtl" / name).read_text().splitlines():
        line = raw.split("//")[0].strip().replace("${LMB_ROOT}", str(ROOT))
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.append(line[len("+incdir+"):])
        else:
            sources.append(line)
    return includes, sources


def make_defines(variable):
    """The LMB_LAYOUT_* defines of a size variable of the Makefile, such as GATE_SIZES."""
    text = (ROOT / "Makefile").read_text().replace("\\\n", " ")
    found = re.search(rf"^{variable}\s*:=(.*)$", text, re.MULTILINE)
    assert found, f"no {variable} in the Makefile"
    return dict(item.split("=", 1) for item in found.group(1).split())


def layout_defines(top):
    """The defines that make pnr builds top with, PNR_SIZES_<top> of the Makefile."""
    return make_defines(f"PNR_SIZES_{top}")


def case_filter(testcase):
    """A filter of cocotb test names that matches each name of testcase whole. The runner's own
    testcase argument matches any name that ends in one of them."""
    if testcase is None:
        return None
    return r"\.(" + "|".join(re.escape(name) for name in case_names(testcase)) + ")$"


def case_names(testcase):
    if testcase is None:
        return []
    names = testcase.split(",") if isinstance(testcase, str) else list(testcase)
    return [name.strip() for name in names if name.strip()]


def run_sim(name, toplevel, test_module, test_dir, sources=(), filelists=(),
            includes=(), parameters=None, defines=None, seed=1, testcase=None,
            extra_env=None, build_args=(), timeout_s=None, waves=False, coverage=False,
            build_jobs=None, run_in_build_pass=False, plusargs=()):
    """Build toplevel from sources and file lists, run test_module, and assert that
    every cocotb test passed. Returns the results file. build_jobs overrides
    LMB_BUILD_JOBS for the C++ build, and plusargs go on the simulator's command line.
    Under LMB_BUILD_ONLY the test is skipped once its model is built, unless
    run_in_build_pass is set."""
    all_includes = [str(ROOT / "rtl" / "common")] + [str(i) for i in includes]
    all_sources = []
    for flist in filelists:
        inc, src = read_filelist(flist)
        all_includes += inc
        all_sources += src
    all_sources += [str(s) for s in sources]
    build_dir = BUILD / name
    args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "--x-assign", "unique", "--x-initial", "unique",
            "--output-split-cfuncs", str(SPLIT_STATEMENTS), *build_args]
    if coverage or COVERAGE:
        args += ["--coverage-line", "--coverage-user"]
    build_env(build_jobs)
    runner = Verilator()
    # Tests that share a build run in parallel under pytest-xdist, so the build is locked
    build_dir.mkdir(parents=True, exist_ok=True)
    if not PUBLIC_ALL:
        args.append("public_ports.vlt")
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        start, start_cpu = time.monotonic(), cpu_seconds()
        # Written only when it changes, because a newer control file makes Verilator
        # generate the model again
        if not PUBLIC_ALL:
            control = build_dir / "public_ports.vlt"
            text = public_control(toplevel)
            if not control.exists() or control.read_text() != text:
                control.write_text(text)
        # Verilator runs in the build folder and gets every path relative to it, so that a
        # copy of the tree elsewhere (a planted fault) writes the same C++ and ccache serves
        # the objects of make test's build to it
        relative = [f"-I{os.path.relpath(path, build_dir)}" for path in sorted(set(all_includes))]
        relative += [os.path.relpath(path, build_dir) for path in all_sources]
        runner.build(sources=[], includes=[],
                     hdl_toplevel=toplevel, build_dir=build_dir, build_args=args + relative,
                     parameters=parameters or {}, defines=defines or {},
                     timescale=("1ps", "1ps"), waves=waves, always=False)
        seconds, cpu = time.monotonic() - start, cpu_seconds() - start_cpu
    # Only a build that did work is worth a line, and Verilator skips an unchanged model
    if seconds > 5:
        LOGS.mkdir(parents=True, exist_ok=True)
        with open(LOGS / "builds.txt", "a") as out:
            out.write(f"{name} {seconds:.0f} {cpu:.0f}\n")
    if os.environ.get("LMB_BUILD_ONLY") and not run_in_build_pass:
        import pytest
        pytest.skip(f"{name} built, run left out (LMB_BUILD_ONLY)")
    env = {"PYTHONPATH": os.pathsep.join([str(test_dir), str(ROOT / "dv" / "common"),
                                          str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    tag = f"{re.sub(r'[^A-Za-z0-9_]', '_', str(testcase or 'all'))}_{seed}"
    part = build_dir / f"run_{tag}_{os.getpid()}.log"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DATA / f"{node_name() or 'run'}_{name.replace('/', '.')}_{tag[:60]}_{os.getpid()}.dat"
        plusargs.append(f"+verilator+coverage+file+{data}")
    runner.cpu_bound = cpu_bound()
    results_file = build_dir / f"results_{tag}_{os.getpid()}.xml"
    try:
        # lmb_budget goes first, so that it bounds the tests before cocotb collects them
        results = runner.test(test_module=["lmb_budget", test_module], hdl_toplevel=toplevel,
                              hdl_toplevel_lang="verilog",
                              test_dir=test_dir, build_dir=build_dir, seed=seed,
                              test_filter=case_filter(testcase), extra_env=env, waves=waves,
                              log_file=part,
                              plusargs=plusargs, results_xml=str(results_file))
    except CpuBoundExceeded as stop:
        raise CpuBoundExceeded(f"{name}: {stop}") from None
    except SystemExit:
        # Under pytest cocotb exits when a test failed, and a stop at a bound is told apart here
        stops = bound_stops(results_file, toplevel)
        if stops:
            raise SimBoundExceeded(f"{name}: " + "; ".join(stops)) from None
        raise
    finally:
        LOGS.mkdir(parents=True, exist_ok=True)
        keep_log(part, node_log())
        part.unlink(missing_ok=True)
    total, failed = get_results(results)
    stops = bound_stops(results, toplevel)
    if stops:
        raise SimBoundExceeded(f"{name}: " + "; ".join(stops))
    assert total > 0, f"{name}: no cocotb test ran"
    missing = set(case_names(testcase)) - {case.get("name") for case in
                                           ElementTree.parse(results).getroot().iter("testcase")}
    assert not missing, f"{name}: named cocotb tests did not run: {', '.join(sorted(missing))}"
    assert failed == 0, f"{name}: {failed} of {total} cocotb tests failed"
    return results
