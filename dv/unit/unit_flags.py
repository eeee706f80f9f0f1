# ============================================================================
# unit_flags.py : Verilator flags for the unit test runners
# ============================================================================
"""Build and run flags of the regression, taken from its environment."""

import os
import shlex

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
