"""Build folder of make test and its lock, on a stand-in for Python that records each call."""

import fcntl
import json
import os
import subprocess
import sys
import time
from pathlib import Path

import pytest

import lmb_runner

ROOT = lmb_runner.ROOT
sys.path.insert(0, str(ROOT / "scripts"))
try:
    import mutants
finally:
    sys.path.pop(0)

# Stands in for $(PYTHON): it records its arguments and the build settings it was given, and
# answers each pytest run with a summary line, so that a whole make ci takes a second
STAND_IN = """import json, os, sys
keys = ("LMB_BUILD", "LMB_RESULTS", "LMB_COVERAGE_DATA", "PYTHONPYCACHEPREFIX")
with open(os.environ["RUN_RECORD"], "a") as out:
    out.write(json.dumps({"args": sys.argv[1:], "env": {key: os.environ.get(key) for key in keys}}) + "\\n")
if sys.argv[1:3] == ["-m", "pytest"]:
    print("============================== 1 passed in 0.01s ==============================")
"""
TARGETS = ("test", "regress", "figures", "coverage", "ci", "clean")


def make(tmp_path, target, build, *settings):
    """Run one make target of the tree on build with the stand-in. It gets only a search path,
    because a make test around this one puts its own settings (COVERAGE=0 or BUILD, for
    example) into the environment, where make would take them up."""
    stand_in = tmp_path / "stand_in.py"
    stand_in.write_text(STAND_IN)
    env = {"PATH": os.environ.get("PATH", "/usr/bin:/bin"), "RUN_RECORD": str(tmp_path / "record.jsonl")}
    command = ["make", "-C", str(ROOT), "--no-print-directory", target, f"BUILD={build}",
               f"PYTHON={sys.executable} {stand_in}", "CI_BESIDE=", *settings]
    return subprocess.run(command, env=env, capture_output=True, text=True, timeout=120)


def records(tmp_path):
    path = tmp_path / "record.jsonl"
    return [json.loads(line) for line in path.read_text().splitlines()] if path.exists() else []


@pytest.mark.parametrize("target", TARGETS)
def test_second_run_on_one_build_fails_at_once(tmp_path, target):
    build = tmp_path / "build"
    kept = build / "logs" / "results" / "kept.txt"
    kept.parent.mkdir(parents=True)
    kept.write_text("passed 1.0 1.0\n")
    with open(build / "run.lock", "a") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        start = time.monotonic()
        done = make(tmp_path, target, build)
        took = time.monotonic() - start
    assert done.returncode != 0, done.stdout
    assert f"{target}: FAILED, another run holds {build / 'run.lock'}" in done.stdout + done.stderr
    assert took < 20, f"make {target} took {took:.0f} s to give up"
    assert kept.read_text() == "passed 1.0 1.0\n"
    assert records(tmp_path) == [], "the blocked run started a Python process"


def test_run_takes_the_lock(tmp_path):
    build = tmp_path / "build"
    done = make(tmp_path, "test", build)
    assert done.returncode == 0, done.stdout + done.stderr
    assert "make test, process" in (build / "run.lock").read_text()
    assert len(records(tmp_path)) == 2


def test_make_ci_holds_one_lock_for_all_its_parts(tmp_path):
    build = tmp_path / "build"
    done = make(tmp_path, "ci", build)
    output = done.stdout + done.stderr
    assert done.returncode == 0 and "ci: all checks passed" in output, output
    assert "another run holds" not in output
    assert "make ci, process" in (build / "run.lock").read_text()
    calls = records(tmp_path)
    scripts = [call["args"][0] if call["args"][0] != "-m" else "pytest" for call in calls]
    assert scripts == ["pytest", "pytest", "scripts/figures.py", "scripts/coverage.py"]


def test_build_governs_every_path_of_a_run(tmp_path):
    build = tmp_path / "build"
    done = make(tmp_path, "ci", build)
    assert done.returncode == 0, done.stdout + done.stderr
    calls = records(tmp_path)
    for call in calls:
        assert call["env"]["LMB_BUILD"] == str(build)
        assert call["env"]["PYTHONPYCACHEPREFIX"] == str(build / "pycache")
    tests = [call for call in calls if call["args"][:2] == ["-m", "pytest"]]
    assert tests[1]["env"]["LMB_RESULTS"] == str(build / "logs" / "results")
    assert all(call["env"]["LMB_COVERAGE_DATA"] == str(build / "coverage" / "data") for call in tests)
    scripts = [call["args"] for call in calls if call["args"][0].startswith("scripts/")]
    assert scripts[0][1:] == ["--logs", str(build / "logs"), "--output", str(build / "figures.txt")]
    assert scripts[1][1:] == ["--data", str(build / "coverage" / "data"), "--results",
                              str(build / "logs" / "results"), "--output", str(build / "coverage")]

    # The runner and the planted-fault tool take every folder from the LMB_BUILD of make
    probe = ("import json, os, sys; sys.path[:0] = ['dv/common', 'scripts']; import lmb_runner, mutants; "
             "lmb_runner.build_env(); print(json.dumps([str(lmb_runner.BUILD), str(lmb_runner.LOGS), "
             "str(lmb_runner.COVERAGE_DATA), os.environ.get('CCACHE_DIR', ''), str(mutants.BUILD)]))")
    env = {"PATH": os.environ.get("PATH", "/usr/bin:/bin"), "LMB_BUILD": tests[0]["env"]["LMB_BUILD"],
           "PYTHONPYCACHEPREFIX": str(tmp_path / "pycache")}
    shown = subprocess.run([sys.executable, "-c", probe], cwd=ROOT, env=env, capture_output=True, text=True,
                           check=True).stdout
    folders = [Path(folder) for folder in json.loads(shown) if folder]
    assert len(folders) >= 4 and all(folder == build or build in folder.parents for folder in folders), folders


@pytest.mark.parametrize("place", ["inside", "beside", "below"])
def test_planted_fault_copies_follow_the_build(tmp_path, monkeypatch, place):
    tree = tmp_path / "work" / "tree"
    build = {"inside": tree / "build", "beside": tmp_path / "work" / "build_a",
             "below": tmp_path / "builds" / "one" / "a"}[place]
    for folder in ("rtl", "dv", "other_build"):
        (tree / folder).mkdir(parents=True)
    (tree / "rtl" / "unit.sv").write_text("module unit;\nendmodule\n")
    (tree / "other_build" / "run.lock").write_text("make test, process 1\n")
    monkeypatch.setattr(mutants, "ROOT", tree)
    monkeypatch.setattr(mutants, "BUILD", build)
    slots = [build / "mutants" / f"slot{number}" for number in range(2)]
    places = [mutants.copy_places(slot) for slot in slots]
    for slot, (copy, copy_build) in zip(slots, places):
        # Verilator sees the same relative paths in the copy as in make test's build
        assert os.path.relpath(copy_build, copy) == os.path.relpath(build, tree)
        assert slot in copy_build.parents and (copy == slot or slot in copy.parents)
        assert mutants.copy_build(copy) == copy_build
    assert places[0][0] != places[1][0] and places[0][1] != places[1][1]

    copy = mutants.fresh_copy(slots[0])
    assert copy == places[0][0]
    assert (copy / "rtl" / "unit.sv").exists()
    assert not (copy / "other_build").exists()
    assert not (copy / "build" / "mutants").exists()
