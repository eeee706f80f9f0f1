#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover point coverage of rtl/
# ============================================================================
"""Run the regression with coverage on and report the coverage of rtl/."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
MERGED = BUILD / "merged.dat"
KINDS = ("line", "branch", "cover", "all")
GOAL = 90.0
RANGE = re.compile(r"^(?P<path>[^:\s]+)(:(?P<first>\d+)(-(?P<last>\d+))?)?$")


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def read_exclusions():
    """Return [(path, first, last, kind, reason)] and the lines without a reason."""
    rules, errors = [], []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        match = RANGE.match(fields[0])
        if len(fields) < 3 or not match or fields[1] not in KINDS or not fields[2].strip():
            errors.append(f"{EXCLUSIONS.name}:{number}: expected 'path[:first[-last]] kind reason'")
            continue
        first = int(match["first"] or 0)
        last = int(match["last"] or match["first"] or 1 << 30)
        rules.append((match["path"], first, last, fields[1], fields[2]))
    return rules, errors


def excluded(rules, path, line, kind, used):
    matches = [rule for rule in rules if path == rule[0] and rule[1] <= line <= rule[2]
               and rule[3] in (kind, "all")]
    used.update(matches)
    return bool(matches)


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def read_points(path):
    """Yield (fields, count) from a Verilator coverage data file."""
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        key, count = raw[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
        yield fields, int(count)


def span(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def collect(rules, used):
    """Per file: line hits, branch hits and cover point hits, merged over instances."""
    files = {}
    for fields, count in read_points(MERGED):
        path = fields.get("f", "").removeprefix(f"{ROOT}/")
        if not path.startswith("rtl/"):
            continue
        entry = files.setdefault(path, {"line": {}, "branch": {}, "cover": {}})
        kind = fields.get("t", "")
        if kind == "line":
            for line in span(fields):
                if not excluded(rules, path, line, "line", used):
                    entry["line"][line] = entry["line"].get(line, 0) + count
        elif kind in ("branch", "user"):
            group = "branch" if kind == "branch" else "cover"
            line = int(fields["l"])
            if not excluded(rules, path, line, group, used):
                point = (line, fields.get("n", ""), fields.get("o", ""))
                entry[group][point] = entry[group].get(point, 0) + count
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=6)
    parser.add_argument("--no-run", action="store_true",
                        help="report on the data already in build/coverage")
    options = parser.parse_args()

    rules, errors = read_exclusions()
    for error in errors:
        print(f"coverage: {error}")

    # Regression
    regression = 0
    if not options.no_run:
        for old in BUILD.glob("*/coverage.dat"):
            old.unlink()
        regression = subprocess.call([sys.executable, "dv/run_tests.py", "--coverage",
                                      "--jobs", str(options.jobs)], cwd=ROOT)

    # A simulation that ignores the run flags writes into the working folder
    stray = ROOT / "coverage.dat"
    if stray.exists():
        stray.unlink()
        print("coverage: dropped coverage.dat of a test that ignores VERILATOR_RUN_FLAGS")

    # Merge
    data = sorted(BUILD.glob("*/coverage.dat"))
    if not data:
        print("coverage: FAIL (no coverage data)")
        return 1
    subprocess.run(["verilator_coverage", "--write", str(MERGED),
                    "--write-info", str(MERGED.with_suffix(".info")),
                    "--annotate", str(BUILD / "annotated")] + [str(d) for d in data],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    used = set()
    files = collect(rules, used)
    stale = [rule for rule in rules if rule not in used]
    for path, first, last, kind, _ in stale:
        print(f"coverage: exclusion {path}:{first}-{last} {kind} matches no point")

    # Per module table
    totals = {"line": [0, 0], "branch": [0, 0], "cover": [0, 0]}
    print(f"\n{'module':26} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'cover':>7}")
    print(f"{'-' * 26} {'-' * 13} {'-' * 6} {'-' * 13} {'-' * 6} {'-' * 7}")
    for path in sorted(files):
        if not any(files[path].values()):
            print(f"{Path(path).stem:26} {'excluded':>13}")
            continue
        cells = []
        for kind, counts in totals.items():
            hits = files[path][kind].values()
            hit, total = sum(c > 0 for c in hits), len(hits)
            counts[0] += hit
            counts[1] += total
            cells.append((hit, total))
        (lh, lt), (bh, bt), (ch, ct) = cells
        print(f"{Path(path).stem:26} {lh:6}/{lt:<6} {percent(lh, lt):6.1f}"
              f" {bh:6}/{bt:<6} {percent(bh, bt):6.1f} {ch:3}/{ct:<3}")

    # Cover points never hit
    missed = [(path, point) for path in sorted(files)
              for point, count in sorted(files[path]["cover"].items()) if count == 0]
    for path, (line, _, comment) in missed:
        print(f"cover point not hit: {path}:{line} {comment}")

    line = percent(*totals["line"])
    branch = percent(*totals["branch"])
    covers = totals["cover"]
    print(f"\ntotal: lines {totals['line'][0]}/{totals['line'][1]} {line:.1f}%,"
          f" branches {totals['branch'][0]}/{totals['branch'][1]} {branch:.1f}%,"
          f" cover points {covers[0]}/{covers[1]},"
          f" {len(rules)} exclusions, {len(data)} data files")

    failures = []
    if regression:
        failures.append("regression failed")
    if errors:
        failures.append("exclusion without a reason")
    if stale:
        failures.append("exclusion that matches no point")
    if line < GOAL:
        failures.append(f"lines below {GOAL:.0f}%")
    if branch < GOAL:
        failures.append(f"branches below {GOAL:.0f}%")
    if missed:
        failures.append(f"{len(missed)} cover points not hit")
    print(f"coverage: {'FAIL (' + ', '.join(failures) + ')' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
