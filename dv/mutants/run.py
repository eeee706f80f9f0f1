#!/usr/bin/env python3
# ============================================================================
# run.py : run the mutant table against its catching tests
# ============================================================================
"""Apply each mutant to a copy of the tree and run its catching test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import COLUMNS, HERE, ROOT, read_rows, read_units  # noqa: E402

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_seconds  # noqa: E402

BUILD = ROOT / "build" / "mutants"
MAX_WAIVED = 2
BUILD_ERROR = re.compile(r"%Error: (Exiting due to|make |Command Failed|Internal Error)")
RUN_TIMEOUT = re.compile(r"run_tests: timed out after")
IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__")

# A row whose test is eqy is proved equivalent to the RTL instead of run
EQY_TEST = "eqy"
EQY_SCRIPT = """[gold]
read_slang {pkg} {gold} --top {top} -I{rtl}
prep -top {top}

[gate]
read_slang {pkg} {gate} --top {top} -I{rtl}
prep -top {top}

[strategy sat]
use sat
depth 2
"""


def prove_equivalent(work, row, log):
    """Prove the mutated module equal to the original with eqy, 'proved' or 'survived'."""
    script = work / "mutant.eqy"
    script.write_text(EQY_SCRIPT.format(pkg=ROOT / "rtl" / "lnt_prach_pkg.sv", rtl=ROOT / "rtl",
                                        gold=ROOT / row["file"], gate=work / row["file"],
                                        top=Path(row["file"]).stem))
    with open(log, "a") as handle:
        result = subprocess.run(["eqy", "-f", str(script), "-d", str(work / "eqy")], cwd=work,
                                stdout=handle, stderr=subprocess.STDOUT, timeout=1800)
    return "proved" if result.returncode == 0 else "survived"


def tests_timeout(tree, name):
    """Wall-clock limit for one test, its tests.list timeout plus build time."""
    for raw in (tree / "dv" / "tests.list").read_text().splitlines():
        fields = raw.split()
        if fields and fields[0] == name:
            match = re.search(r"(?<!\S)timeout=(\d+)", raw)
            return (int(match.group(1)) if match else 600) + 600
    return None


def build_failed(work, output):
    logs = [output] + [p.read_text(errors="replace")
                       for p in (work / "build").rglob("*.log") if p.is_file()]
    return any(BUILD_ERROR.search(text) for text in logs)


def kill_tree(pid):
    """Kill a process and every descendant, whatever session they started."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    pending, found = [pid], []
    while pending:
        found.append(pending.pop())
        pending.extend(children.get(found[-1], []))
    for process in found:
        try:
            os.kill(process, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_test(work, test, limit, log):
    """Run one test in the copy, return killed, survived, no-build or timeout.

    A killed mutant mostly fails within seconds, so the model is compiled at
    -Og, and in files of their own so that ccache compiles again only those
    that the change touched.
    """
    command = [sys.executable, "dv/run_tests.py", "--jobs", "1", "--quick-build", "--ungrouped",
               "--filter", test]
    with open(log, "a") as handle:
        handle.write(f"$ {' '.join(command)}\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            return "timeout"
    output = Path(log).read_text(errors="replace")
    if status == 0 and re.search(rf"^{re.escape(test)}\s+PASS\b", output, re.MULTILINE):
        return "survived"
    if RUN_TIMEOUT.search(output) or re.search(r"status timeout", output):
        return "timeout"
    if build_failed(work, output):
        return "no-build"
    return "killed"


def run_row(row, options):
    start = time.monotonic()
    work = BUILD / row["id"]
    log = BUILD / f"{row['id']}.log"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=IGNORED, symlinks=True)
    log.write_text(f"{row['id']} {row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")

    # Apply the one-line change to the copy, a baseline row has none
    if row["file"]:
        path = work / row["file"]
        lines = path.read_text().split("\n") if path.exists() else []
        number = int(row["line"]) if row["line"].isdigit() else 0
        if not 0 < number <= len(lines) or lines[number - 1].strip() != row["old"]:
            shutil.rmtree(work, ignore_errors=True)
            return row, "line gone", time.monotonic() - start
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"]
        path.write_text("\n".join(lines))

    if row["test"] == EQY_TEST:
        return row, prove_equivalent(work, row, log), time.monotonic() - start
    outcome = "survived"
    for test in row["test"].split(","):
        limit = options.timeout or tests_timeout(work, test)
        if limit is None:
            outcome = "no test"
            break
        outcome = run_test(work, test, limit, log)
        if outcome != "survived":
            break
    passed_baseline = not row["file"] and outcome == "survived"
    if (outcome == "killed" or passed_baseline) and not options.keep:
        shutil.rmtree(work, ignore_errors=True)
    return row, outcome, time.monotonic() - start


def follow_rows(table):
    """Move each row to the line that now holds its old text, drop rows whose text is gone."""
    text, moved, gone = [], [], []
    for raw in table.read_text().splitlines():
        fields = raw.split("\t")
        if raw.startswith("#") or len(fields) != len(COLUMNS) or fields[0] == COLUMNS[0]:
            text.append(raw)
            continue
        row = dict(zip(COLUMNS, fields))
        path = ROOT / row["file"]
        lines = [line.strip() for line in path.read_text().split("\n")] if path.exists() else []
        number = int(row["line"]) if row["line"].isdigit() else 0
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            text.append(raw)
            continue

        # The nearest copy of the old text wins where it stands more than once
        places = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if not places:
            gone.append(row["id"])
            continue
        nearest = min(places, key=lambda place: abs(place - number))
        fields[COLUMNS.index("line")] = str(nearest)
        moved.append(f"{row['id']} {row['file']}:{number} -> {nearest}")
        text.append("\t".join(fields))
    table.write_text("\n".join(text) + "\n")
    for line in moved:
        print(f"mutants: moved {line}")
    for ident in gone:
        print(f"mutants: dropped {ident}, its line is gone")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("select", nargs="*", help="unit names or row ids (default all rows)")
    parser.add_argument("--ci", action="store_true", help="only units marked ci in units.tsv")
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, help="seconds per test, overriding tests.list")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--units", type=Path, default=HERE / "units.tsv")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--baseline", action="store_true",
                        help="first check that every catching test passes unmutated")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes into the status column of the table")
    parser.add_argument("--follow", action="store_true",
                        help="update the line column to where each old text now stands and stop")
    options = parser.parse_args()

    if not options.table.exists():
        print(f"mutants: no table at {options.table}")
        return 1
    if options.follow:
        return follow_rows(options.table)
    rows = read_rows(options.table, COLUMNS)
    waived = [r for r in rows if r["status"] == "waived"]
    if len(waived) > MAX_WAIVED or any(not r["reason"].strip() for r in waived):
        print(f"mutants: at most {MAX_WAIVED} rows may be waived, each with a reason")
        return 1
    if options.ci:
        ready = {u["unit"] for u in read_units(options.units) if u["ci"] == "yes"}
        rows = [r for r in rows if r["unit"] in ready]
    if options.select:
        rows = [r for r in rows if r["unit"] in options.select or r["id"] in options.select]
    if not rows:
        print("mutants: no rows selected")
        return 0

    BUILD.mkdir(parents=True, exist_ok=True)
    jobs = max(1, options.jobs)

    # Every copy links against one Verilator run-time library and shares the
    # ccache folder of the tree
    os.environ["VERILATOR_RUNTIME_DIR"] = str(BUILD / "runtime")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    if options.baseline:
        tests = sorted({t for r in rows for t in r["test"].split(",")})
        bases = [dict(dict.fromkeys(COLUMNS, ""), id=f"base-{t}", test=t) for t in tests]
        with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
            broken = {r["test"] for r, o, _ in pool.map(lambda r: run_row(r, options), bases)
                      if o != "survived"}
        if broken:
            print(f"mutants: FAIL, catching tests fail unmutated: {' '.join(sorted(broken))}")
            return 1
        print(f"mutants: {len(tests)} catching tests pass unmutated")
    # Rows whose catching tests ran longest start first, so that no long row
    # is left to run alone at the end. The summary keeps the table order.
    recorded = read_seconds()
    order = sorted(range(len(rows)), key=lambda index: -sum(
        recorded.get(test, float("inf")) for test in rows[index]["test"].split(",")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        done = dict(zip(order, pool.map(lambda index: run_row(rows[index], options), order)))
    results = [done[index] for index in range(len(rows))]

    # Summary
    print(f"\n{'id':6}  {'unit':8}  {'class':8}  {'test':18}  {'outcome':9}  {'seconds':>7}")
    print(f"{'-' * 6}  {'-' * 8}  {'-' * 8}  {'-' * 18}  {'-' * 9}  {'-' * 7}")
    failed = []
    for row, outcome, seconds in results:
        note = ""
        if outcome in ("survived", "timeout", "no test"):
            if row["status"] == "waived":
                note = f"waived: {row['reason']}"
            else:
                failed.append(row["id"])
        elif outcome in ("no-build", "line gone"):
            # The table must follow the RTL, so a row left behind fails the run
            note = "drop from the table, or follow its line with --follow"
            failed.append(row["id"])
        elif outcome == "proved":
            note = f"equivalent: {row['reason']}"
        print(f"{row['id']:6}  {row['unit']:8}  {row['class']:8}  {row['test']:18}  "
              f"{outcome:9}  {seconds:7.0f}  {note}")

    # Waived rows are left out of the ratio
    counted = [o for r, o, _ in results
               if o in ("killed", "survived", "timeout") and r["status"] != "waived"]
    killed = counted.count("killed")
    ratio = 100.0 * killed / len(counted) if counted else 0.0
    print(f"\nkill ratio: {killed}/{len(counted)} ({ratio:.0f} %), logs in "
          f"{BUILD.relative_to(ROOT)}")

    if options.record:
        outcomes = {row["id"]: outcome for row, outcome, _ in results}
        text = []
        for raw in options.table.read_text().splitlines():
            fields = raw.split("\t")
            if not raw.startswith("#") and fields[0] in outcomes and len(fields) == len(COLUMNS):
                if fields[COLUMNS.index("status")] != "waived":
                    fields[COLUMNS.index("status")] = outcomes[fields[0]]
            text.append("\t".join(fields))
        options.table.write_text("\n".join(text) + "\n")

    if failed:
        print(f"mutants: FAIL, not killed: {' '.join(failed)}")
        return 1
    print("mutants: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
