#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.csv and run each against its test."""

import argparse
import contextlib
import csv
import fcntl
import glob
import os
import random
import re
import resource
import shutil
import signal
import subprocess
import sys
import queue
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from importlib.util import module_from_spec, spec_from_file_location
from pathlib import Path
from typing import NamedTuple, Optional

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
EQY = ROOT / "formal" / "eqy"
BUILD = Path(os.path.abspath(os.environ.get("LMB_BUILD", ROOT / "build")))
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "proof", "status", "waiver"]
MAX_WAIVED = 2
NEAR = 200
PASSING = ("killed", "equivalent")
POLL = 5
# Bounds of a model build or lint in a copy: CPU seconds of each process, and a wall-clock
# backstop several times longer, because on a machine shared with make test and other work
# the wall time of a build can be several times its CPU time
BUILD_CPU = 3600
BUILD_WALL = 14400
# The simulator of a run was stopped at its CPU bound (lmb_runner reports it, and cocotb alone
# reports the SIGXCPU exit). Only the exception line counts, because a traceback of any
# failure in run_bounded also prints the source line that raises it. run_sim puts the
# model's name in front of the message.
CPU_STOP = re.compile(r"CpuBoundExceeded: .*stopped at its CPU bound|(return code:|Simulation failed:) -24\b")
LONG = 300
COPY_IGNORE = shutil.ignore_patterns(".git", "build", "sim_build", "__pycache__", ".venv")
# Locks that mark a build folder in use: that of make test and the other targets of the
# Makefile (RUN_LOCK), and that of this tool
LOCKS = ("run.lock", "mutants.lock")

# Expected CPU seconds of a test, from the table that orders make test. It is loaded from its
# file, because eqy runs this script with a Python that has no pytest.
_spec = spec_from_file_location("lmb_run_times", ROOT / "dv" / "common" / "lmb_run_times.py")
_run_times = module_from_spec(_spec)
_spec.loader.exec_module(_run_times)
expected_seconds = _run_times.expected_seconds

CONDITION = re.compile(r"\b(if|while)\s*\(")
VALID_ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w.\[\]:]*valid\w*(?:\[[^\]]*\])*\s*(?:<=|=)\s*)(.+?)(;\s*)$")
RESET_TEST = re.compile(r"^(end\s+)?(else\s+)?if\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
COMPILE_ERROR = re.compile(r"^%Error(-\w+)?: \S+:\d+:\d+: ", re.MULTILINE)
INCREMENT = re.compile(r"\s*[+-]\s*(?:\d*'[bdhBDH]\s*)?0*1(?![\w'.])(?!\s*[:\]])")


def invert_condition(code):
    match = CONDITION.search(code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for pos in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[pos], 0)
        if depth == 0:
            return code[:start] + "!(" + code[start:pos] + ")" + code[pos:]
    return None


def swap_ternary(code):
    if code.count("?") != 1 or not code.rstrip().endswith(";"):
        return None
    head, tail = code.split("?", 1)
    if sum(head.count(char) for char in "([{") != sum(head.count(char) for char in ")]}"):
        return None
    depth = 0
    for pos, char in enumerate(tail):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if char == ":" and depth == 0:
            body = tail.rstrip()[:-1]
            first, second = body[:pos].strip(), body[pos + 1:].strip()
            return f"{head}? {second} : {first};"
    return None


def substitute(pattern, replacement):
    def operator(code):
        new = re.sub(pattern, replacement, code, count=1)
        return new if new != code else None
    return operator


def force_valid_low(code):
    match = VALID_ASSIGN.match(code)
    if not match or match.group(2).strip() in ("'0", "1'b0"):
        return None
    return match.group(1) + "1'b0" + match.group(3)


# Fault operators, in a fixed order
OPERATORS = [
    ("invert condition", invert_condition),
    ("== to !=", substitute(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", substitute(r"!=(?!=)", "==")),
    ("< to <=", substitute(r"(?<![<=!])<(?![<=])", "<=")),
    ("> to >=", substitute(r"(?<![-=>!<])>(?![>=])", ">=")),
    (">= to >", substitute(r">=", ">")),
    ("&& to ||", substitute(r"&&", "||")),
    ("|| to &&", substitute(r"\|\|", "&&")),
    ("1 to 0", substitute(r"1'b1\b", "1'b0")),
    ("0 to 1", substitute(r"1'b0\b", "1'b1")),
    ("'1 to '0", substitute(r"(?<![\w'])'1\b", "'0")),
    ("'0 to '1", substitute(r"(?<![\w'])'0\b", "'1")),
    ("drop increment", substitute(INCREMENT, "")),
    ("swap ternary", swap_ternary),
    ("valid to 0", force_valid_low),
]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|input|output|inout|parameter|localparam|typedef|"
    r"import|export|module|endmodule|package|endpackage|function|endfunction|task|endtask|"
    r"struct|enum|union|generate|endgenerate|always_ff|always_comb|always_latch|always|initial|"
    r"assert|assume|cover|property|endproperty|sequence|endsequence)\b"
    r"|^[\w:]+(\s*\[[^\]]*\])*\s+[a-zA-Z_]\w*\s*(\[[^\]]*\]\s*)*[,;)]"
)
BLOCK_TOKEN = re.compile(r"\b(begin|end|case|casez|casex|endcase)\b")
CONTROL_NAME = re.compile(r"(state|valid|ready|enable|(^|_)en($|_))")
LHS = re.compile(r"^(?:assign\s+)?([a-zA-Z_][\w.]*)(?:\[[^\]]*\])*\s*(?:<=|=)[^=]")


def split_comment(text):
    code, sep, comment = text.partition("//")
    return code, sep + comment


def scan(path):
    """Yield (line number, text, control) for every line an operator can change."""
    in_block_comment = in_always = in_function = single = False
    depth = always_depth = paren_skip = skip_until_endif = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        code, _ = split_comment(text)
        code = code.strip()

        # assertions and macros are not design logic
        if skip_until_endif:
            skip_until_endif += code.startswith("`ifdef") or code.startswith("`ifndef")
            skip_until_endif -= code.startswith("`endif")
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            skip_until_endif = 1
            continue
        if paren_skip:
            paren_skip += code.count("(") - code.count(")")
            continue
        if code.startswith("`") or re.match(r"^(\w+\s*:\s*)?(assert|assume|cover)\b", code):
            paren_skip = max(0, code.count("(") - code.count(")"))
            continue

        # track always blocks by their begin/end and case/endcase depth
        header = re.match(r"^(always_ff|always_comb|always_latch|always)\b", code)
        if header:
            in_always, always_depth, single = True, depth, "begin" not in code
            in_always = not (single and code.endswith(";"))
        if re.match(r"^(\w+\s+)*function\b", code):
            in_function = True
        elif code.startswith("endfunction"):
            in_function = False
        inside = (in_always and not header) or in_function
        for token in BLOCK_TOKEN.findall(code):
            depth += 1 if token in ("begin", "case", "casez", "casex") else -1
        if in_always and not header:
            if depth > always_depth:
                single = False
            elif not single or code.endswith(";"):
                in_always = False

        if not code or header or DECLARATION.match(code) or re.match(r"^for\s*\(", code):
            continue

        # a fault in the reset test itself breaks everything at once, so it proves nothing
        if RESET_TEST.match(code):
            continue
        if not any(operator(code) for _, operator in OPERATORS):
            continue
        lhs = LHS.match(re.sub(r"^(end\s+)?(else\s+)?(if\s*\(.*?\)\s*)?(\w+\s*:\s*)?", "", code))
        control = inside and (bool(CONDITION.search(code)) or bool(re.search(r"\bcase[zx]?\s*\(", code))
                              or bool(lhs and CONTROL_NAME.search(lhs.group(1).split(".")[-1])))
        yield number, text, control


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffle(keys, count, seed):
    """Pick count keys with shuf, seeded by a fixed byte stream so that a draw repeats."""
    if count == 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(keys) + "\n")
        listing.flush()
        source = subprocess.Popen(["yes", str(seed)], stdout=subprocess.PIPE)
        try:
            picked = subprocess.run(["shuf", "-n", str(count), "--random-source=/dev/stdin", listing.name],
                                    stdin=source.stdout, capture_output=True, text=True, check=True).stdout
        finally:
            source.kill()
            source.wait()
    return picked.split()


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    files = sorted((ROOT / "rtl" / args.unit).glob("*.sv"))
    if not files:
        sys.exit(f"draw: no RTL under rtl/{args.unit}")
    lines = {}
    for path in files:
        relative = str(path.relative_to(ROOT))
        for number, text, control in scan(path):
            if (relative, str(number)) not in taken:
                lines[f"{relative}:{number}"] = (text, control)
    control_keys = [key for key, (_, control) in lines.items() if control]
    other_keys = [key for key, (_, control) in lines.items() if not control]
    control_count = (args.count + 1) // 2
    other_count = args.count - control_count
    if len(control_keys) < control_count or len(other_keys) < other_count:
        sys.exit(f"draw: rtl/{args.unit} has {len(control_keys)} control and {len(other_keys)} other "
                 f"candidate lines, {control_count} and {other_count} needed")

    picker = random.Random(args.seed)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in shuffle(control_keys, control_count, args.seed) + shuffle(other_keys, other_count, args.seed):
        file, number = key.rsplit(":", 1)
        text, _ = lines[key]
        code, comment = split_comment(text)
        choices = [(name, operator(code)) for name, operator in OPERATORS if operator(code)]
        name, new_code = choices[picker.randrange(len(choices))]
        new = (new_code.rstrip() + (" " + comment if comment else "")).strip()
        rows.append({"id": f"M{next_id:03d}", "unit": args.unit, "file": file, "line": number,
                     "old": text, "new": new, "test": f"dv/unit/{args.unit}", "proof": "",
                     "status": "drawn", "waiver": ""})
        print(f"M{next_id:03d} {file}:{number} ({name})\n  - {text}\n  + {new}")
        next_id += 1
    write_table(rows)


def normalize(text):
    return " ".join(text.split())


def locate(row, lines):
    """Line number of the row's old text: its own line, or else the nearest line within NEAR
    lines that holds the same text, unless two are equally near, or else the only line of the
    file that holds it. Returns (number, "in place" or "moved") or (None, "gone" or
    "ambiguous")."""
    number, old = int(row["line"]), normalize(row["old"])
    if 0 < number <= len(lines) and normalize(lines[number - 1]) == old:
        return number, "in place"
    for distance in range(1, NEAR + 1):
        near = [index for index in (number - distance, number + distance)
                if 0 < index <= len(lines) and normalize(lines[index - 1]) == old]
        if len(near) == 1:
            return near[0], "moved"
        if near:
            return None, "ambiguous"
    # A file that grew by more than NEAR lines still holds a line that occurs once
    anywhere = [index for index in range(1, len(lines) + 1) if normalize(lines[index - 1]) == old]
    if len(anywhere) == 1:
        return anywhere[0], "moved"
    return None, "ambiguous" if anywhere else "gone"


def mutate(row, source):
    """Text of source with the row's fault, and where it went."""
    lines = source.read_text().splitlines(keepends=True) if source.exists() else []
    number, where = locate(row, lines)
    if number is None:
        return None, None, where
    old = lines[number - 1]
    indent = old[:len(old) - len(old.lstrip())]
    lines[number - 1] = indent + row["new"].strip() + "\n"
    return "".join(lines), number, where


class Result(NamedTuple):
    outcome: str
    line: Optional[int] = None
    seconds: Optional[float] = None
    reason: str = ""
    cpu: float = 0.0


def run_counted(command, cwd, env, log_path, limit, cpu_limit=None):
    """Run command in a process group of its own with its output in log_path. limit() gives
    the wall-clock limit in seconds, and may grow while the command runs. cpu_limit bounds the
    CPU seconds of each process of the group, which a busy machine does not change. Returns
    the exit code, or None on a time-out, the wall seconds and the CPU seconds of the command
    and every child it waited for."""
    def bound_cpu():
        resource.setrlimit(resource.RLIMIT_CPU, (cpu_limit, cpu_limit + 10))

    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, preexec_fn=bound_cpu if cpu_limit else None)
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid == 0 and time.monotonic() - start > limit():
            # eqy and pytest leave their children running when they are killed alone
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, time.monotonic() - start, usage.ru_utime + usage.ru_stime
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime
        time.sleep(POLL if time.monotonic() - start > POLL else 0.2)


def test_env(tree, build_only=False):
    """Environment of a run in a copy. A copy keeps LMB_COVERAGE as it is set, so that under
    make ci it is built with the flags of make test and the compiler cache holds most of its
    objects, and its data stays in the copy. The runner's own CPU bound is off, so that the
    row's CPU limit, which every process of the run inherits, alone decides a timeout."""
    build = copy_build(tree)
    env = dict(os.environ, LMB_ROOT=str(tree), LMB_BUILD=str(build), COCOTB_MAX_FAILURES="1",
               LMB_COVERAGE_DATA=str(build / "coverage" / "data"), LMB_CPU_FACTOR="0")
    env.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
    env.pop("LMB_BUILD_ONLY", None)
    env.pop("LMB_RESULTS", None)
    if build_only:
        env["LMB_BUILD_ONLY"] = "1"
    return env


def pytest_command(test):
    return [sys.executable, "-m", "pytest", test, "-p", "no:cacheprovider", "-p", "no:xdist",
            "--runxfail", "-x", "-q"]


def run_pytest(tree, test, limit, log_name="pytest.log", build_only=False, cpu_limit=None):
    """Run one pytest node in tree. Returns the exit code or None, the wall seconds and the
    CPU seconds."""
    return run_counted(pytest_command(test), tree, test_env(tree, build_only), tree / log_name, limit,
                       cpu_limit)


def build_model(tree, test):
    """Build the test's model alone, so that the run after it is timed without the build.
    Returns a result that ends the row, or None when the model is built, and the CPU
    seconds of the build."""
    code, _, cpu = run_pytest(tree, test, lambda: BUILD_WALL, "model.log", build_only=True,
                              cpu_limit=BUILD_CPU)
    if code is None or code == -signal.SIGXCPU:
        return "timeout", cpu
    if code == 5:
        return "no test ran", cpu

    # The build pass skips the test once its model is built, so any failure here is a build
    # failure, a C++ one too, and never a kill
    if code != 0:
        return "no build", cpu
    return None, cpu


class Limit:
    """Bounds of one test run. Each process may take a multiple of the test's CPU seconds on
    the unchanged tree, and never less than the floor. Under --baseline those seconds come
    from the outcome of make test if it is there when the run starts, and otherwise from the
    expected seconds of dv/common/lmb_run_times.py. The wall-clock limit is a backstop
    several times longer, which only a stuck run reaches, because the wall time of a run
    beside make test can be several times its CPU time."""

    def __init__(self, test, args, measured=None):
        self.test, self.args, self.measured = test, args, measured
        self.bound = None

    def reference(self):
        if self.measured is None and self.args.baseline is not None:
            self.measured = baseline_outcome(self.test, self.args.baseline)[1]
        return self.measured if self.measured is not None else expected_seconds(self.test)

    def cpu(self):
        # Fixed at the start of the run, which the process limit takes
        if self.bound is None:
            self.bound = int(max(self.args.timeout, self.args.timeout_factor * self.reference()))
        return self.bound

    def __call__(self):
        return self.args.wall_factor * self.cpu()


def builds(tree, unit, file):
    """Lint the unit's own file list, or else every list that holds the file. A file in no list
    is not built. Returns whether it builds and the CPU seconds of the lint."""
    env = dict(os.environ, LMB_ROOT=str(tree))
    lists = [flist for flist in sorted((tree / "rtl").glob("*.f"))
             if flist.name != "sim_models.f" and f"/{file}" in flist.read_text()]
    lists = [flist for flist in lists if flist.stem == unit] or lists
    log, code, cpu = "" if lists else f"{file} is in no file list\n", 1, 0.0
    for flist in lists:
        top = flist.stem if flist.stem.startswith("lmb_") else f"lmb_{flist.stem}"
        command = ["verilator", "--lint-only", "--quiet-stats", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--top-module", top, "-f", f"rtl/{flist.name}", "-f", "rtl/sim_models.f"]
        code, _, used = run_counted(command, tree, env, tree / "lint.log", lambda: BUILD_WALL, BUILD_CPU)
        cpu += used
        log += (tree / "lint.log").read_text(errors="replace")
        if code != 0:
            break
    (tree / "build.log").write_text(log)
    return bool(lists) and code == 0, cpu


class Slots:
    """Fixed folders for the copies. Every copy of a slot has the same path, so the compiler
    cache reuses the objects of the slot's earlier builds."""

    def __init__(self, count):
        self.free = queue.Queue()
        self.count = 0
        self.grow(count)

    def grow(self, count):
        while self.count < count:
            self.free.put(BUILD / "mutants" / f"slot{self.count}")
            self.count += 1

    @contextlib.contextmanager
    def hold(self):
        slot = self.free.get()
        try:
            yield slot
        finally:
            self.free.put(slot)


def copy_places(slot):
    """Tree and build folder of a copy in the slot. They stand to each other as ROOT and BUILD
    do, so that run_sim gives Verilator the same relative paths in the copy as in make test,
    and ccache serves the objects of make test to the copy. With BUILD inside the tree the
    copy is the slot itself and its build folder is inside it."""
    common = Path(os.path.commonpath([ROOT, BUILD]))
    return slot / ROOT.relative_to(common), slot / BUILD.relative_to(common)


def copy_build(tree):
    return Path(os.path.normpath(tree / os.path.relpath(BUILD, ROOT)))


def copy_ignore(folder, names):
    """What a copy leaves out: the names of COPY_IGNORE, the build folder, and any folder at
    the top of the tree that holds the lock of another run's build."""
    ignored = set(COPY_IGNORE(folder, names))
    for name in names:
        path = Path(folder) / name
        if path == BUILD or (Path(folder) == ROOT and any((path / lock).exists() for lock in LOCKS)):
            ignored.add(name)
    return ignored


def fresh_copy(slot):
    shutil.rmtree(slot, ignore_errors=True)
    tree, _ = copy_places(slot)
    shutil.copytree(ROOT, tree, ignore=copy_ignore, symlinks=True)
    return tree


def stopped(code, tree):
    """Whether a bound ended the run: the wall-clock backstop, or the CPU bound in pytest or
    in the simulator. Such a run is never a kill."""
    if code is None or code == -signal.SIGXCPU:
        return True
    return code != 0 and bool(CPU_STOP.search((tree / "pytest.log").read_text(errors="replace")))


def judge(code, tree):
    if stopped(code, tree):
        return "timeout"
    # Verilator compile errors carry a column, and run-time errors do not
    if code == 1 and COMPILE_ERROR.search((tree / "pytest.log").read_text(errors="replace")):
        return "no build"
    return {0: "survived", 1: "killed", 5: "no test ran"}.get(code, f"error {code}")


def first_failure(tree):
    """What ended a failed run: the watchdog or check of the testbench, a failed assertion
    of the RTL, or the simulated-time bound."""
    text = (tree / "pytest.log").read_text(errors="replace")
    for pattern in (r"Assertion failed in (\S+?):", r"(SimTimeoutError)", r"AssertionError: (.+)"):
        match = re.search(pattern, text)
        if match:
            found = match.group(1).strip()
            if found == "SimTimeoutError":
                return "simulated-time bound"
            return found if len(found) <= 70 else found[:67] + "..."
    return ""


def run_one(row, slot, limit, keep):
    """Apply one row to a fresh copy, build its model and run its test."""
    tree = fresh_copy(slot)
    text, number, where = mutate(row, tree / row["file"])
    if text is None:
        return Result(where)
    (tree / row["file"]).write_text(text)
    seconds, reason = None, ""
    built, cpu = builds(tree, row["unit"], row["file"])
    if not built:
        result = "no build"
    else:
        result, used = build_model(tree, row["test"])
        cpu += used
        if result is None:
            code, seconds, used = run_pytest(tree, row["test"], limit, cpu_limit=limit.cpu())
            cpu += used
            result = judge(code, tree)
            reason = first_failure(tree) if result == "killed" else ""
            if result == "timeout":
                reason = "wall-clock backstop" if code is None else f"{limit.cpu()} CPU s per process"
    if keep:
        kept = BUILD / "mutants" / row["id"]
        shutil.rmtree(kept, ignore_errors=True)
        shutil.copytree(slot, kept, symlinks=True)
        print(f"{row['id']}: copy kept in {kept}")
    return Result(result, number, seconds, reason, cpu)


def result_name(nodeid):
    """Outcome file of one node, as dv/conftest.py names it."""
    return "".join(char if char.isalnum() or char in "._-[]" else "_" for char in nodeid) + ".txt"


def read_outcome(path):
    """Outcome and CPU seconds of one outcome file of make test."""
    words = path.read_text().split()
    if not words:
        return None, None
    seconds = float(words[2]) if len(words) > 2 and re.match(r"^[0-9.]+$", words[2]) else None
    return words[0], seconds


def baseline_outcome(test, folder):
    """Outcome and CPU seconds of the test in a make test that runs beside this one, or None
    for either while make test has not written them. A row that names a parametrized test
    function takes its cases together once make test has ended: passed if all of them
    passed, and the sum of their CPU seconds."""
    outcome = folder / result_name(test)
    if outcome.exists():
        return read_outcome(outcome)
    if "[" in test or not (folder / "done").exists():
        return None, None
    cases = sorted(folder.glob(glob.escape(result_name(test)[:-len(".txt")]) + "[[]*.txt"))
    if not cases:
        return None, None
    read = [read_outcome(case) for case in cases]
    failed = [word for word, _ in read if word != "passed"]
    seconds = sum(value or 0.0 for _, value in read)
    return (failed[0] if failed else "passed"), seconds


def await_baseline(test, folder, wait):
    """Waits for the outcome of the test in make test until make test has ended or wait
    seconds have passed. Returns None if make test left no outcome, so that the test must
    run here."""
    deadline = time.monotonic() + wait
    while time.monotonic() < deadline:
        outcome, _ = baseline_outcome(test, folder)
        if outcome is not None:
            return outcome
        if (folder / "done").exists():
            return None
        time.sleep(10)
    return None


def wait_for_models(folder):
    """Under --baseline the copies build only once make test has built its models, so that
    ccache gives them most of their objects and their compilers never compete with the build
    pass that make test waits for."""
    while not (folder / "built").exists() and not (folder / "done").exists():
        time.sleep(5)


def unchanged_run(slot, test, args):
    """Run the test on an unchanged copy. Returns the outcome, the CPU seconds of the run and
    those of the build and the run."""
    tree = fresh_copy(slot)
    failed, cpu = build_model(tree, test)
    if failed is not None:
        return "no build", None, cpu
    limit = Limit(test, args)
    code, _, used = run_pytest(tree, test, limit, cpu_limit=limit.cpu())
    outcome = "passed" if code == 0 else "timeout" if stopped(code, tree) else f"exit {code}"
    return outcome, used, cpu + used


def run_job(rows, slots, args, reference_cpu):
    """Rows that share a test file, in one slot. Each test must pass on an unchanged copy,
    because a test that fails there cannot judge a mutant. Without a baseline folder that run
    comes first, a failing test's rows are not run, and its CPU seconds set the rows' bounds.
    With one, the rows run first and the outcome of make test decides afterwards, and the
    test runs here only if make test left no outcome for it. The CPU seconds of the runs on
    the unchanged tree go into reference_cpu."""
    results = {}
    tests = sorted({row["test"] for row in rows})
    failing = set()
    measured = {}
    if args.baseline is not None:
        wait_for_models(args.baseline)
    with slots.hold() as slot:
        if args.baseline is None:
            for test in tests:
                outcome, measured[test], reference_cpu[test] = unchanged_run(slot, test, args)
                if measured[test] is not None:
                    print(f"{test}: {outcome} on the unchanged tree in {measured[test]:.0f} CPU s, "
                          f"{reference_cpu[test]:.0f} CPU s with the build", flush=True)
                if outcome != "passed":
                    failing.add(test)
                    print(f"{test}: fails without any mutant ({outcome}), so its rows are not run")
        for row in rows:
            if row["test"] not in failing:
                limit = Limit(row["test"], args, measured.get(row["test"]))
                results[row["id"]] = run_one(row, slot, limit, args.keep)

    # The slot is free while the outcome of make test is awaited
    if args.baseline is not None:
        for test in tests:
            outcome = await_baseline(test, args.baseline, args.baseline_wait)
            if outcome is None:
                with slots.hold() as slot:
                    outcome, _, reference_cpu[test] = unchanged_run(slot, test, args)
            if outcome != "passed":
                failing.add(test)
                print(f"{test}: fails without any mutant ({outcome}), so its rows cannot be judged")
    results.update({row["id"]: Result("test fails", cpu=results.get(row["id"], Result("")).cpu)
                    for row in rows if row["test"] in failing})
    return results


def prove(row, timeout, jobs, wall):
    """Run the row's eqy proof on the tree as it is. timeout bounds the CPU seconds of each
    process of the proof, and wall its wall-clock seconds."""
    text, number, where = mutate(row, ROOT / row["file"])
    if text is None:
        return Result(where)
    proof = ROOT / row["proof"]
    if not proof.exists():
        return Result("no proof", number)
    name = row["id"].lower()
    work = BUILD / "eqy" / name
    log = BUILD / "eqy" / f"{name}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work), proof.name]
    code, seconds, cpu = run_counted(command, proof.parent, None, log, lambda: wall, cpu_limit=timeout)
    if code is None:
        return Result("undecided", number, seconds, "", cpu)
    text = log.read_text(errors="replace")
    proved = code == 0 and "Successfully proved designs equivalent" in text
    if not proved and re.search(r"CPU time limit|SIGXCPU|signal 24|code -24", text):
        return Result("undecided", number, seconds, "CPU limit", cpu)
    return Result("equivalent" if proved else "not proved", number, seconds, "", cpu)


def apply(args):
    rows = {row["id"]: row for row in read_table()}
    if args.id not in rows:
        sys.exit(f"apply: no row {args.id}")
    text, number, where = mutate(rows[args.id], ROOT / rows[args.id]["file"])
    if text is None:
        sys.exit(f"apply: the old text of {args.id} is {where} near line {rows[args.id]['line']}")
    Path(args.output).parent.mkdir(parents=True, exist_ok=True)
    Path(args.output).write_text(text)
    return 0


def accepted(row, outcome):
    """A row passes when its test kills it, its proof holds, or it survives with a waiver."""
    return outcome in PASSING or (outcome == "survived" and bool(row["waiver"].strip()))


@contextlib.contextmanager
def tree_lock():
    """Hold the planted-fault lock of the build folder for the whole run. The copies in
    mutants/slot<n> and the proofs in eqy have fixed names there, so a second run on the same
    build folder would overwrite the first one's copies. It fails at once instead of waiting,
    which beside make ci could take hours."""
    BUILD.mkdir(parents=True, exist_ok=True)
    path = BUILD / "mutants.lock"
    with open(path, "a+") as lock:
        try:
            fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            lock.seek(0)
            holder = lock.read().strip() or "another process"
            sys.exit(f"mutants: FAILED, another planted-fault run ({holder}) holds {path}. Two runs on "
                     f"one build folder would share the copies in {BUILD / 'mutants'} and {BUILD / 'eqy'}.")
        lock.truncate(0)
        lock.write(f"process {os.getpid()}\n")
        lock.flush()
        yield


def run(args):
    with tree_lock():
        return run_locked(args)


def run_locked(args):
    rows = read_table()
    waived = [row for row in rows if row["waiver"].strip()]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} rows are waived, at most {MAX_WAIVED} may be")
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("mutants: no row to run")

    # A row that names a proof is judged by it, and every other row by its test
    proved = [row for row in rows if row["proof"].strip()]
    simulated = [row for row in rows if not row["proof"].strip()]
    slots = Slots(args.jobs)
    results = {}
    reference_cpu = {}
    started = time.monotonic()

    # Once make test has ended, its cores take more copies
    def grow_after_baseline():
        while not (args.baseline / "done").exists():
            time.sleep(10)
        slots.grow(args.jobs_after)
    if args.baseline is not None and args.jobs_after > args.jobs:
        threading.Thread(target=grow_after_baseline, daemon=True).start()

    def report(ident, result):
        results[ident] = result
        took = f" in {result.seconds:.0f} s" if result.seconds is not None else ""
        print(f"{ident}: {result.outcome}{took}{f' ({result.reason})' if result.reason else ''}, "
              f"{result.cpu:.0f} CPU s, {time.monotonic() - started:.0f} s after the start", flush=True)

    with ThreadPoolExecutor(args.proofs) as pool, ThreadPoolExecutor(max(1, len(simulated))) as sims:
        proofs = {pool.submit(prove, row, args.proof_timeout, args.proof_jobs, args.proof_wall): row["id"]
                  for row in proved}
        running = [sims.submit(run_job, job, slots, args, reference_cpu)
                   for job in jobs(simulated, args.baseline is not None)]
        for future in as_completed(running):
            for ident, result in future.result().items():
                report(ident, result)
        for future in as_completed(proofs):
            report(proofs[future], future.result())

    failures = 0
    counts = {}
    print(f"{'id':6} {'unit':8} {'line':32} {'result':12} {'seconds':>7} {'CPU s':>7} judged by")
    for row in rows:
        result = results.get(row["id"], Result("test fails"))
        counts[result.outcome] = counts.get(result.outcome, 0) + 1
        if not accepted(row, result.outcome):
            failures += 1
        where = f"{row['file'].split('/')[-1]}:{result.line or row['line']}"
        if result.line and str(result.line) != row["line"]:
            where += f" (was {row['line']})"
        judge_by = row["proof"].strip() or row["test"]
        note = f" (waived: {row['waiver'].strip()})" if row["waiver"].strip() else ""
        took = f"{result.seconds:.0f}" if result.seconds is not None else "-"
        print(f"{row['id']:6} {row['unit']:8} {where:32} {result.outcome:12} {took:>7} {result.cpu:>7.0f} "
              f"{judge_by}{note}")

    # The old text must be found, or the row must leave the table by hand
    for row in rows:
        if results.get(row["id"], Result("")).outcome in ("gone", "ambiguous"):
            print(f"mutants: ERROR {row['id']}: the old text of {row['file']} near line {row['line']} is "
                  f"{results[row['id']].outcome}: {row['old']}", file=sys.stderr)

    # Under --ci the committed table must hold the outcome of this run
    if args.ci:
        for row in rows:
            outcome = results.get(row["id"], Result("test fails")).outcome
            if row["status"] != outcome:
                failures += 1
                print(f"mutants: {row['id']} is '{row['status']}' in the table and '{outcome}' in this run")

    if args.record:
        for row in rows:
            result = results.get(row["id"], Result("test fails"))
            row["status"] = result.outcome
            if result.line:
                row["line"] = str(result.line)
        recorded = {row["id"]: row for row in rows}
        write_table([recorded.get(row["id"], row) for row in read_table()])

    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    row_cpu = sum(result.cpu for result in results.values())
    proof_cpu = sum(results[row["id"]].cpu for row in proved if row["id"] in results)
    print(f"mutants: {summary} of {len(rows)} run, {failures} failing")
    print(f"mutants: {row_cpu:.0f} CPU s in the rows ({proof_cpu:.0f} in proofs), "
          f"{sum(reference_cpu.values()):.0f} CPU s in the unchanged runs, "
          f"{time.monotonic() - started:.0f} s in all")
    return 1 if failures else 0


def jobs(rows, split_long):
    """Rows in jobs, the longest first. The rows of one test file share a job, so that the
    test runs once on the unchanged tree for all of them. With split_long, when make test
    gives that run, a row whose test runs for LONG seconds or more gets a job of its own
    instead, so that such rows run at once."""
    groups = {}
    for row in rows:
        groups.setdefault(row["test"].split("::")[0], []).append(row)
    split = []
    for group in groups.values():
        if split_long and max(expected_seconds(row["test"]) for row in group) >= LONG:
            split += [[row] for row in group]
        else:
            split.append(group)
    return sorted(split, key=lambda job: -sum(expected_seconds(row["test"]) for row in job))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows for one unit")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, required=True)
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test or proof")
    run_parser.add_argument("--unit")
    run_parser.add_argument("--id", nargs="+", help="only these rows")
    run_parser.add_argument("--ci", action="store_true",
                            help="also fail on a row whose outcome differs from its status in the table")
    run_parser.add_argument("--jobs", type=int, default=max(1, min(4, (os.cpu_count() or 2) // 2)),
                            help="copies simulated at once")
    run_parser.add_argument("--jobs-after", type=int, default=0,
                            help="copies simulated at once after the make test of --baseline has ended")
    run_parser.add_argument("--proofs", type=int, default=2, help="eqy proofs run at once")
    run_parser.add_argument("--proof-jobs", type=int, default=2, help="partitions each proof runs at once")
    run_parser.add_argument("--timeout", type=int, default=600,
                            help="least CPU seconds each process of a test run may take")
    run_parser.add_argument("--timeout-factor", type=float, default=10,
                            help="CPU limit of a test run as a multiple of its CPU seconds on the unchanged tree")
    run_parser.add_argument("--wall-factor", type=float, default=4,
                            help="wall-clock backstop of a test run as a multiple of its CPU limit")
    run_parser.add_argument("--proof-timeout", type=int, default=1800,
                            help="CPU seconds of each process of a proof")
    run_parser.add_argument("--proof-wall", type=int, default=14400,
                            help="wall-clock seconds per proof, a backstop for a machine shared with other work")
    run_parser.add_argument("--baseline", type=Path,
                            help="outcome folder of a make test on the same tree (build/logs/results)")
    run_parser.add_argument("--baseline-wait", type=int, default=14400,
                            help="seconds to wait for an outcome in the baseline folder")
    run_parser.add_argument("--record", action="store_true",
                            help="write each result and moved line into the table")
    run_parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    apply_parser = commands.add_parser("apply", help="write one RTL file with the fault of one row")
    apply_parser.add_argument("id")
    apply_parser.add_argument("output")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "apply":
        return apply(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
