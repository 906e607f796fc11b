"""Shared pieces of the top-level tests: the pytest runner and traffic generators."""

import contextlib
import fcntl
import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent
for folder in (DV / "env", DV / "model", DV / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from cocotb.triggers import ClockCycles  # noqa: E402

from lmb_link_host import Request  # noqa: E402


# The lmb_top build is the longest of make test's build pass, so it gets more compilers
TOP_BUILD_JOBS = int(os.environ.get("LMB_TOP_BUILD_JOBS", "8"))


def seeds(name, seed_file="seeds.txt"):
    for line in (DV / "tests" / "cases" / seed_file).read_text().splitlines():
        line = line.split("#")[0].strip()
        if line.startswith(name + ":"):
            return [int(value) for value in line.split(":", 1)[1].split()]
    raise KeyError(name)


def regress_cases(name, testcases, failing):
    """Every case with every seed of name in seeds.txt. Seeds past the first run in make
    regress only, and a case of failing is a strict expected failure with its reason."""
    import pytest

    for testcase in testcases:
        for index, seed in enumerate(seeds(name)):
            marks = [pytest.mark.xfail(strict=True, reason=failing[testcase])] if testcase in failing else []
            if index:
                marks.append(pytest.mark.regress)
            yield pytest.param(testcase, seed, marks=marks)


def newest_source():
    return max(path.stat().st_mtime for path in (ROOT / "rtl").rglob("*") if path.is_file())


@contextlib.contextmanager
def top_build(name="top_lmb", defines=None):
    """Build the shared lmb_top model unless it is newer than every RTL file, and hold it
    shared, so that no other process rebuilds it under a run. A model built with size
    defines has a name of its own."""
    from lmb_runner import BUILD, run_sim
    BUILD.mkdir(parents=True, exist_ok=True)
    stamp = BUILD / name / "built.stamp"

    def stale():
        return not stamp.exists() or stamp.stat().st_mtime < newest_source()

    # Runs share the finished model under a shared lock on the model. The build lock lets
    # one process at a time look at the stamp, so that a run never waits for other runs to
    # end unless the model is stale and must be built again under the exclusive lock.
    with open(BUILD / f"{name}.build.lock", "w") as build_lock, open(BUILD / f"{name}.lock", "w") as lock:
        fcntl.flock(build_lock, fcntl.LOCK_EX)
        if stale():
            fcntl.flock(lock, fcntl.LOCK_EX)
            run_sim(name, "lmb_top", "lmb_build_probe", HERE, filelists=["sim_models.f", "lmb_top.f"],
                    defines=defines, extra_env=top_env(), build_jobs=TOP_BUILD_JOBS, run_in_build_pass=True)
            stamp.touch()
        fcntl.flock(lock, fcntl.LOCK_SH)
        fcntl.flock(build_lock, fcntl.LOCK_UN)
        yield


def top_env():
    return {"PYTHONPATH": os.pathsep.join([str(DV / "env"), str(DV / "model"), str(HERE)])}


def run_top(module, testcase, seed, model="top_lmb", defines=None):
    """Run one cocotb test of test_<module> on the shared lmb_top build, or on the model of
    that name built with the defines."""
    from lmb_runner import run_sim
    with top_build(model, defines):
        run_sim(model, "lmb_top", f"test_{module}", HERE, filelists=["sim_models.f", "lmb_top.f"],
                seed=seed, testcase=testcase, defines=defines, extra_env=top_env(),
                build_jobs=TOP_BUILD_JOBS)


def place(rng, size, block):
    """A legal address in 32-byte units for a request of this size inside block."""
    sectors = size // 32
    if size >= 64:
        offset = rng.randrange(0, 8 - sectors + 1, 2) if sectors < 8 else 0
    else:
        offset = rng.randrange(8)
    return block * 8 + offset


async def random_traffic(tb, count, rng, sizes=(32, 64, 128, 256), write_share=0.5, blocks=None,
                         block_range=1 << 20, classes=(1, 2), max_outstanding=100, gap=(0, 12),
                         burst=(1, 12)):
    """Random read and write packets in both classes, kept free of cross-class conflicts."""
    host = tb.host
    sent = 0
    last_progress = (tb.link_cycle, host.responses)
    while sent < count:
        if host.responses != last_progress[1]:
            last_progress = (tb.link_cycle, host.responses)
        if len(host.outstanding()) >= max_outstanding:
            if tb.link_cycle - last_progress[0] > 8000:
                raise AssertionError(f"no response for 8000 link cycles with {len(host.outstanding())} "
                                     f"requests outstanding, {sent} of {count} sent")
            await ClockCycles(tb.dut.clk_link_i, 8)
            continue
        cls = rng.choice(classes)
        requests = []
        for _ in range(min(rng.randint(*burst), count - sent)):
            size = rng.choice(sizes)
            block = rng.choice(blocks) if blocks else rng.randrange(block_range)
            op = 1 if cls == 2 and rng.random() < write_share else 0
            if host.blocked(cls, block, op):
                continue
            unit = place(rng, size, block)
            data = tb.random_data(size) if op else None
            requests.append(Request(op, host.allocate_rid(), size, unit, data,
                                    priority=rng.randrange(4), thread=rng.randrange(256)))
        if not requests:
            await ClockCycles(tb.dut.clk_link_i, 4)
            continue
        host.send_requests(cls, requests)
        sent += len(requests)
        low, high = gap
        wait = rng.randint(low, high)
        if wait:
            await ClockCycles(tb.dut.clk_link_i, wait)
    return sent


# make test builds the model ahead of the runs
if __name__ == "__main__":
    with top_build():
        pass
