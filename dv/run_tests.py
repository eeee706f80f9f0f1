#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run the tests of dv/tests.list
# ============================================================================
"""Build and run the tests of dv/tests.list in parallel."""

import argparse
import fcntl
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "unit"))
from shared_build import prune  # noqa: E402

TEST_LIST = Path(os.environ.get("LNT_TEST_LIST", ROOT / "dv" / "tests.list"))
SECONDS_FILE = ROOT / "dv" / "tests" / "cases" / "test_seconds.txt"
BUILD_ROOT = Path(os.environ.get("LNT_TEST_ROOT", ROOT / "build" / "test"))
COVERAGE_ROOT = ROOT / "build" / "coverage"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
CCACHE_DIR = ROOT / "build" / "ccache"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-initial", "unique", "--x-assign", "unique", "-j", os.environ.get("LNT_BUILD_JOBS", "0"), "-Irtl",
]
# The model is compiled at -Os unless the test asks for a quick build. -Og
# halves the compile of a large model and slows its simulation by a third.
QUICK_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-Og"]
# Each generated file compiled on its own, so that ccache reuses every file
# that a one-line change leaves alone
UNGROUPED_FLAGS = ["--output-groups", "0"]
BUILD_PLUSARGS = ("+incdir+", "+define+", "+libext+")
BUILD_TIMEOUT = 1800
RUN_TIMEOUT = 600
KINDS = ("sv", "cmd")
OPTION = re.compile(r"(?<!\S)(known_fail|quick_build|timeout=\d+|seed=\d+)(?!\S)")
NAME = re.compile(r"[A-Za-z0-9_.-]+")


class Test:
    def __init__(self, raw, number):
        self.name, self.kind, rest = (raw.split(None, 2) + ["", ""])[:3]
        if not NAME.fullmatch(self.name) or self.kind not in KINDS or not rest.strip():
            raise ValueError(f"{TEST_LIST.name}:{number}: expected 'name kind arguments'")
        self.known_fail = False
        self.quick_build = False
        self.timeout = RUN_TIMEOUT
        self.seed = zlib.crc32(self.name.encode()) % 999_999_937 + 1
        for option in OPTION.findall(rest):
            if option == "known_fail":
                self.known_fail = True
            elif option == "quick_build":
                self.quick_build = True
            elif option.startswith("timeout="):
                self.timeout = int(option.split("=", 1)[1])
            else:
                self.seed = int(option.split("=", 1)[1])
        rest = OPTION.sub("", rest).strip()
        self.command = rest
        self.args = shlex.split(rest, comments=True) if self.kind == "sv" else []
        self.directory = BUILD_ROOT / self.name
        self.result = "FAIL"
        self.seconds = 0.0
        self.note = ""
        self.log = self.directory / "run.log"

    def build_flags(self):
        return VERILATOR_FLAGS + (QUICK_FLAGS if self.quick_build else [])

    def build_key(self):
        return (self.quick_build,) + tuple(a for a in self.args if not is_run_plusarg(a))


def is_run_plusarg(token):
    return token.startswith("+") and not token.startswith(BUILD_PLUSARGS)


def parse_list(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            tests.append(Test(raw, number))
    names = [t.name for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        raise ValueError(f"{path.name}: duplicate names {', '.join(duplicates)}")
    return tests


def execute(command, log, timeout, env=None, shell=False):
    """Run a command into a log file, return (status, output)."""
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, env=env, shell=shell,
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nrun_tests: timed out after {timeout} s\n")
            status = "timeout"
    return status, Path(log).read_text(errors="replace")


def prebuild_runtime():
    """Compile the Verilator run-time library once and link every build against it.

    Each model folder otherwise compiles its own copy, about 30 s per build on
    two cores. The library depends only on the build flags, so it is compiled
    for a minimal testbench, and its objects replace VK_GLOBAL_OBJS of every
    later build. VERILATOR_RUNTIME_DIR can point the copies of the tree that
    dv/mutants/run.py makes to one folder. A failed compile leaves the flags
    as they were, so each build compiles its own library again.
    """
    folder = Path(os.environ.get("VERILATOR_RUNTIME_DIR", BUILD_ROOT / "runtime"))
    folder = folder / ("coverage" if BUILD_ROOT == COVERAGE_ROOT else "plain")
    folder.mkdir(parents=True, exist_ok=True)
    testbench = folder / "tb_lnt_runtime.sv"
    with open(folder / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # The delay and the event pull in the timing part of the library. The
        # file is left alone when unchanged, because other copies of the tree
        # may be linking against the objects.
        text = ("module tb_lnt_runtime;\n  logic clk = 1'b0;\n"
                "  initial begin\n    #1 clk = 1'b1;\n    @(posedge clk);\n"
                "  end\n  initial #2 $finish;\nendmodule\n")
        if not testbench.exists() or testbench.read_text() != text:
            testbench.write_text(text)
        command = (["verilator"] + VERILATOR_FLAGS
                   + ["--top-module", "tb_lnt_runtime", "-Mdir", str(folder / "obj"),
                      "-o", "sim", str(testbench)])
        status, _ = execute(command, folder / "build.log", BUILD_TIMEOUT)
    classes = folder / "obj" / "Vtb_lnt_runtime_classes.mk"
    if status != 0 or not classes.exists():
        print(f"run_tests: run-time library not built, see {folder / 'build.log'}")
        return
    names = re.findall(r"^\s+(verilated\w*)\s*\\?$", classes.read_text(), re.MULTILINE)
    objects = [folder / "obj" / f"{name}.o" for name in names]
    if not objects or not all(path.exists() for path in objects):
        print("run_tests: run-time library objects missing, each build compiles its own")
        return
    VERILATOR_FLAGS.extend(["-MAKEFLAGS", "VK_GLOBAL_OBJS="])
    for path in objects:
        VERILATOR_FLAGS.extend(["-LDFLAGS", str(path)])


def use_ccache():
    """Compile every model through ccache when it is installed.

    Builds of one model under different commands, such as the top-level sv
    tests and the runners of dv/stim, then compile it once, and a mutant build
    compiles again only the files that its change touched. dv/mutants/run.py
    points CCACHE_DIR of its copies of the tree to one folder. An OBJCACHE
    already set, even empty, is left alone.
    """
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(CCACHE_DIR))


class Builder:
    """Builds each distinct Verilator configuration once."""

    def __init__(self):
        self.lock = threading.Lock()
        self.entries = {}

    def entry(self, test):
        with self.lock:
            return self.entries.setdefault(test.build_key(), {
                "lock": threading.Lock(), "claimed": False, "done": False, "ok": False,
                "directory": test.directory / "obj", "log": test.directory / "build.log"})

    def get(self, test):
        entry = self.entry(test)
        with entry["lock"]:
            if not entry["done"]:
                entry["ok"] = self.build(test, entry)
                entry["done"] = True
        return entry

    @staticmethod
    def build(test, entry):
        # The top module is the first file's unless the line names it
        sources = [a for a in test.args if not is_run_plusarg(a)]
        top = [] if "--top-module" in sources else ["--top-module", Path(sources[0]).stem]
        command = (["verilator"] + test.build_flags() + top
                   + ["-Mdir", str(entry["directory"]), "-o", "sim"] + sources)
        status, _ = execute(command, entry["log"], BUILD_TIMEOUT)
        # No later test of this run builds the entry again
        if status == 0 and os.environ.get("LNT_PRUNE_RUN"):
            prune(entry["directory"])
        return status == 0


def read_seconds():
    """Seconds of each test in the run recorded in SECONDS_FILE."""
    seconds = {}
    if SECONDS_FILE.exists():
        for raw in SECONDS_FILE.read_text().splitlines():
            fields = raw.split()
            if len(fields) == 2 and not raw.startswith("#"):
                seconds[fields[0]] = float(fields[1])
    return seconds


def save_seconds(tests):
    """Record the seconds of the tests just run, keeping the other entries."""
    seconds = read_seconds()
    seconds.update((test.name, round(test.seconds, 1)) for test in tests)
    header = ("# Seconds of each test in a recorded regression run, build included, used\n"
              "# only to start the longest tests first. dv/run_tests.py --save-seconds\n"
              "# writes it.\n")
    SECONDS_FILE.write_text(header + "".join(f"{name} {value}\n"
                                             for name, value in sorted(seconds.items())))


class Queue:
    """Hands out tests so that no job slot waits on a build that another slot runs.

    Tests start in the order of their recorded seconds, longest first, and a
    test without a record starts before the others. A test whose shared build
    is still running elsewhere is passed over while any other test can start.
    """

    def __init__(self, tests, builder):
        recorded = read_seconds()
        self.pending = sorted(tests, key=lambda test: -recorded.get(test.name, float("inf")))
        self.builder = builder
        self.ready = threading.Condition()
        self.errors = []

    def take(self):
        with self.ready:
            while self.pending:
                for index, test in enumerate(self.pending):
                    entry = self.builder.entry(test) if test.kind == "sv" else None
                    if entry is None or entry["done"] or not entry["claimed"]:
                        if entry is not None:
                            entry["claimed"] = True
                        return self.pending.pop(index)
                # A build that completes does not notify, so look again soon
                self.ready.wait(timeout=1.0)
            return None

    def work(self, run):
        while (test := self.take()) is not None:
            try:
                run(test)
            except Exception as error:  # noqa: BLE001, reported after the join
                self.errors.append(error)
            with self.ready:
                self.ready.notify_all()


def run_test(test, builder):
    start = time.monotonic()
    test.directory.mkdir(parents=True, exist_ok=True)
    run_flags = ["+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
                 f"+test_name={test.name}", f"+test_dir={os.path.relpath(test.directory, ROOT)}"]

    # Every coverage*.dat under the test folder is merged, so a runner that
    # simulates more than once names each run's file after the last flag
    if BUILD_ROOT == COVERAGE_ROOT:
        for old in test.directory.rglob("coverage*.dat"):
            old.unlink()
        run_flags.append(f"+verilator+coverage+file+{test.directory / 'coverage.dat'}")
    log = test.log
    if test.kind == "sv":
        entry = builder.get(test)
        if not entry["ok"]:
            test.log = entry["log"]
            test.note = f"build failed, see {os.path.relpath(test.log, ROOT)}"
            test.seconds = time.monotonic() - start
            return test
        command = ([str(entry["directory"] / "sim")] + run_flags
                   + [a for a in test.args if is_run_plusarg(a)])
        status, output = execute(command, log, test.timeout)
    else:
        env = dict(os.environ, TEST_NAME=test.name, TEST_SEED=str(test.seed),
                   TEST_DIR=str(os.path.relpath(test.directory, ROOT)),
                   VERILATOR_SHARED_DIR=str(BUILD_ROOT / "shared"),
                   VERILATOR_BUILD_FLAGS=shlex.join(test.build_flags()),
                   VERILATOR_RUN_FLAGS=shlex.join(run_flags))
        status, output = execute(test.command, log, test.timeout, env=env, shell=True)
    passed_line = re.search(rf"^PASS {re.escape(test.name)}\s*$", output, re.MULTILINE)
    error_line = re.search(r"^(\[\d+\] )?%(Error|Fatal)", output, re.MULTILINE)
    if status == 0 and passed_line and not error_line:
        test.result = "PASS"
    else:
        test.note = f"status {status}, see {os.path.relpath(log, ROOT)}"
    if os.environ.get("LNT_PRUNE_RUN"):
        tidy(test)
    test.seconds = time.monotonic() - start
    return test


def tidy(test):
    """Shrink what a finished test leaves on disk.

    A runner's own Verilator folders are pruned (the shared and the sv builds
    are pruned once built), and the coverage files of a runner that simulates
    more than once are merged into one coverage.dat, so that the instrumented
    regression fits on a small disk.
    """
    if test.kind == "cmd":
        for makefile in test.directory.rglob("V*_classes.mk"):
            prune(makefile.parent)
    data = sorted(test.directory.rglob("coverage*.dat"))
    if BUILD_ROOT != COVERAGE_ROOT or len(data) < 2:
        return
    merged = test.directory / "coverage.merge"
    status, _ = execute(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                        test.directory / "merge.log", BUILD_TIMEOUT)
    if status != 0 or not merged.exists():
        test.result = "FAIL"
        test.note = f"coverage files not merged, see {os.path.relpath(test.directory, ROOT)}/merge.log"
        return
    for path in data:
        path.unlink()
    merged.rename(test.directory / "coverage.dat")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("-f", "--filter", default="*",
                        help="globs on test names, separated by commas")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage under build/coverage")
    parser.add_argument("--quick-build", action="store_true",
                        help="build every test as its quick_build option does")
    parser.add_argument("--ungrouped", action="store_true",
                        help="compile each generated C++ file of a model on its own")
    parser.add_argument("--keep-builds", action="store_true",
                        help="keep the sources and objects of every build")
    parser.add_argument("--save-seconds", action="store_true",
                        help=f"record the seconds of each test in {SECONDS_FILE.relative_to(ROOT)}")
    options = parser.parse_args()

    # Coverage builds keep their own tree, so build/test is left alone
    if options.coverage:
        global BUILD_ROOT
        BUILD_ROOT = COVERAGE_ROOT
        VERILATOR_FLAGS.extend(COVERAGE_FLAGS)

    try:
        tests = parse_list(TEST_LIST)
    except ValueError as error:
        print(f"run_tests: {error}")
        return 1
    patterns = options.filter.split(",")
    tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in patterns)]
    if options.list:
        for test in tests:
            print(f"{test.name:32} {test.kind:4} {'known_fail' if test.known_fail else ''}")
        return 0
    if not tests:
        print(f"run_tests: no test matches '{options.filter}'")
        return 1
    if options.quick_build:
        for test in tests:
            test.quick_build = True

    # Pruned builds are marked with the run's name, which the runners inherit
    if not options.keep_builds:
        os.environ["LNT_PRUNE_RUN"] = f"{os.getpid()}.{time.time_ns()}"
    use_ccache()
    prebuild_runtime()
    if options.ungrouped:
        VERILATOR_FLAGS.extend(UNGROUPED_FLAGS)
    builder = Builder()
    queue = Queue(tests, builder)
    workers = [threading.Thread(target=queue.work, args=(lambda t: run_test(t, builder),))
               for _ in range(max(1, options.jobs))]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    if queue.errors:
        raise queue.errors[0]
    if options.save_seconds:
        save_seconds(tests)

    # Summary
    width = max(len(t.name) for t in tests)
    print(f"\n{'test':{width}}  {'result':10}  {'seconds':>8}")
    print(f"{'-' * width}  {'-' * 10}  {'-' * 8}")
    for test in tests:
        result = test.result
        if test.known_fail:
            result = "XPASS" if test.result == "PASS" else "KNOWN_FAIL"
        print(f"{test.name:{width}}  {result:10}  {test.seconds:8.1f}  {test.note}")

    failures = [t for t in tests if t.result != "PASS"]
    for test in failures:
        print(f"\n--- {test.name}: {test.note}")
        if test.log.exists():
            print("\n".join(test.log.read_text(errors="replace").splitlines()[-15:]))

    passed = sum(t.result == "PASS" for t in tests)
    known = sum(t.known_fail and t.result != "PASS" for t in tests)
    failed = len(failures) - known
    if known:
        print(f"\nknown failures: {known}")
    print(f"\ntests: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
