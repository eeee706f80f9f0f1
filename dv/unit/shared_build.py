# ============================================================================
# shared_build.py : Verilator builds and flags of the unit test runners
# ============================================================================
"""One Verilator build for the unit tests of a regression with the same command,
and the build-and-run step of the unit runners."""

import fcntl
import hashlib
import os
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

DEFAULT_BUILD_FLAGS = ("--binary", "--timing", "--assert", "-Wno-fatal", "--x-initial", "unique",
                       "--x-assign", "unique")
BUILD_JOBS = 2


def verilator_flags():
    """Flags of the regression when run from it, so coverage builds instrument the unit."""
    flags = shlex.split(os.environ.get("VERILATOR_BUILD_FLAGS", "")) or list(DEFAULT_BUILD_FLAGS)
    # Compile with few jobs, the machine is shared with other builds
    for index, flag in enumerate(flags[:-1]):
        if flag == "-j":
            flags[index + 1] = str(BUILD_JOBS)
    if "-j" not in flags:
        flags += ["-j", str(BUILD_JOBS)]
    return flags


def run_flags(seed):
    flags = shlex.split(os.environ.get("VERILATOR_RUN_FLAGS", ""))
    return flags or [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]


PRUNE_MARK = "pruned"


def prune(folder):
    """Delete every file of a finished Verilator build but its executables.

    The precompiled headers, generated sources and objects of one build take
    about 200 MB, the executable under 10 MB. A pruned folder is built again
    from scratch by the next Verilator run on it.
    """
    for path in Path(folder).iterdir():
        if path.is_file() and not os.access(path, os.X_OK):
            path.unlink()


def verilate(command, obj, **options):
    """Run the Verilator command into obj and return (folder, completed process).

    Under dv/run_tests.py, tests whose command and working folder are the same
    build into one folder below VERILATOR_SHARED_DIR instead. The first test
    builds it under a lock, and Verilator finds it up to date for the others.
    When the regression prunes its builds (LNT_PRUNE_RUN names the run), the
    first test prunes the shared folder after its build and marks it with the
    run's name, and the others of that run use the executable without calling
    Verilator again.
    """
    shared = os.environ.get("VERILATOR_SHARED_DIR")
    if not shared:
        return obj, subprocess.run(list(command) + ["--Mdir", str(obj)], **options)
    key = "\0".join([str(options.get("cwd", ""))] + [str(word) for word in command])
    folder = Path(shared) / hashlib.sha256(key.encode()).hexdigest()[:16]
    folder.mkdir(parents=True, exist_ok=True)
    run = os.environ.get("LNT_PRUNE_RUN")
    mark = folder.with_suffix("." + PRUNE_MARK)
    with open(folder.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if run and mark.exists() and mark.read_text() == run:
            return str(folder), subprocess.CompletedProcess(command, 0, "", "")
        result = subprocess.run(list(command) + ["--Mdir", str(folder)], **options)
        if run and result.returncode == 0:
            prune(folder)
            mark.write_text(run)
    return str(folder), result


def build_and_run(name, top, sources, build, seed, plusargs=(), params=(), marker=None):
    """Build top from the RTL sources and the testbench, run it and check its PASS line.

    sources are paths below the repository root, params are -G overrides and
    plusargs go to the simulation. Prints the simulation output, then exits
    with FAIL name unless the build, the run and the marker (PASS top by
    default) all pass. Returns the simulation output.
    """
    obj = os.path.join(build, "obj")
    command = (["verilator"] + verilator_flags() + [f"-G{param}" for param in params]
               + ["--top-module", top, "-I" + str(ROOT / "rtl"), "-o", "sim"]
               + [str(ROOT / source) for source in sources])
    obj, compiled = verilate(command, obj, capture_output=True, text=True)
    if compiled.returncode != 0:
        print(compiled.stderr)
        print(f"FAIL {name}")
        sys.exit(1)
    run = subprocess.run([os.path.join(obj, "sim")] + run_flags(seed) + list(plusargs),
                         capture_output=True, text=True)
    print(run.stdout.strip())
    if run.returncode != 0 or (marker or f"PASS {top}") not in run.stdout:
        print(run.stderr.strip())
        print(f"FAIL {name}")
        sys.exit(1)
    return run.stdout
