# ============================================================================
# shared_build.py : Verilator builds shared between unit tests
# ============================================================================
"""One Verilator build for the unit tests of a regression with the same command."""

import fcntl
import hashlib
import os
import subprocess
from pathlib import Path


def verilate(command, obj, **options):
    """Run the Verilator command into obj and return (folder, completed process).

    Under dv/run_tests.py, tests whose command and working folder are the same
    build into one folder below VERILATOR_SHARED_DIR instead. The first test
    builds it under a lock, and Verilator finds it up to date for the others.
    """
    shared = os.environ.get("VERILATOR_SHARED_DIR")
    if not shared:
        return obj, subprocess.run(list(command) + ["--Mdir", str(obj)], **options)
    key = "\0".join([str(options.get("cwd", ""))] + [str(word) for word in command])
    folder = Path(shared) / hashlib.sha256(key.encode()).hexdigest()[:16]
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(list(command) + ["--Mdir", str(folder)], **options)
    return str(folder), result
