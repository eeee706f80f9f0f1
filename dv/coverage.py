#!/usr/bin/env python3
# ============================================================================
# coverage.py : line, branch and cover point coverage of rtl/
# ============================================================================
"""Run the regression with coverage on and report the coverage of rtl/."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
MERGED = BUILD / "merged.dat"
SUMMARY = BUILD / "summary.txt"
FILELISTS = [ROOT / "rtl" / "lnt_prach_large.f", ROOT / "rtl" / "lnt_prach_small.f"]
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

def data_files():
    return sorted(path for path in BUILD.glob("*/**/coverage*.dat") if path.is_file())


def design_units():
    """Files of both builds that hold a module, as rtl/ paths."""
    units = set()
    for filelist in FILELISTS:
        for raw in filelist.read_text().splitlines():
            path = raw.strip()
            if path.endswith(".sv") and re.search(r"^\s*module\b", (ROOT / path).read_text(),
                                                   re.MULTILINE):
                units.add(path)
    return units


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


def score(points):
    values = points.values()
    return sum(count > 0 for count in values), len(values)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def report(files, rules, units):
    """Return the table lines, the units below the goal and the missed cover points."""
    lines = [f"{'unit':24} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'cover':>9}",
             f"{'-' * 24} {'-' * 13} {'-' * 6} {'-' * 13} {'-' * 6} {'-' * 9}"]
    totals = {"line": [0, 0], "branch": [0, 0], "cover": [0, 0]}
    low = []
    whole = {rule[0] for rule in rules if rule[1] == 0 and rule[3] == "all"}
    for path in sorted(units | set(files)):
        name = Path(path).stem
        if path in whole:
            lines.append(f"{name:24} {'excluded':>13}")
            continue
        if path not in files:
            lines.append(f"{name:24} {'no data':>13}")
            low.append(name)
            continue
        cells = {kind: score(files[path][kind]) for kind in totals}
        for kind, (hit, total) in cells.items():
            totals[kind][0] += hit
            totals[kind][1] += total
        (lh, lt), (bh, bt), (ch, ct) = cells.values()
        below = percent(lh, lt) < GOAL or percent(bh, bt) < GOAL
        if below:
            low.append(name)
        lines.append(f"{name:24} {lh:6}/{lt:<6} {percent(lh, lt):6.1f} {bh:6}/{bt:<6}"
                     f" {percent(bh, bt):6.1f} {ch:4}/{ct:<4}{'  below goal' if below else ''}")
    (lh, lt), (bh, bt), (ch, ct) = totals.values()
    lines.append(f"{'-' * 24} {'-' * 13} {'-' * 6} {'-' * 13} {'-' * 6} {'-' * 9}")
    lines.append(f"{'overall':24} {lh:6}/{lt:<6} {percent(lh, lt):6.1f} {bh:6}/{bt:<6}"
                 f" {percent(bh, bt):6.1f} {ch:4}/{ct:<4}")
    if percent(lh, lt) < GOAL or percent(bh, bt) < GOAL:
        low.append("overall")
    missed = [f"{path}:{line} {comment}" for path in sorted(files)
              for (line, _, comment), count in sorted(files[path]["cover"].items()) if count == 0]
    return lines, low, missed


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=6)
    parser.add_argument("-f", "--filter", default="*",
                        help="globs on test names, separated by commas")
    parser.add_argument("--no-run", action="store_true",
                        help="report on the data already in build/coverage")
    options = parser.parse_args()
    partial = options.filter != "*"

    rules, errors = read_exclusions()
    for error in errors:
        print(f"coverage: {error}")

    # Regression, whose test table is the one make test prints
    regression = 0
    if not options.no_run:
        for old in data_files():
            old.unlink()
        start = time.monotonic()
        regression = subprocess.call([sys.executable, "dv/run_tests.py", "--coverage",
                                      "--jobs", str(options.jobs), "--filter", options.filter],
                                     cwd=ROOT)
        print(f"coverage: instrumented regression took {time.monotonic() - start:.0f} s"
              f" on {options.jobs} jobs")

    # A simulation that ignores the run flags writes into the working folder,
    # and its data is lost because parallel runs overwrite the same file
    stray = ROOT / "coverage.dat"
    if stray.exists():
        stray.unlink()
        print("coverage: dropped coverage.dat of a test that ignores VERILATOR_RUN_FLAGS")

    # Merge
    data = data_files()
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

    # Unit table, one row per RTL file
    table, low, missed = report(files, rules, design_units())
    table.append("")
    table += [f"cover point not hit: {point}" for point in missed]
    table.append(f"{len(rules)} exclusions, {len(data)} data files"
                 f"{', partial regression ' + repr(options.filter) if partial else ''}")
    print("\n" + "\n".join(table))
    SUMMARY.write_text("\n".join(table) + "\n")

    failures = []
    if regression:
        failures.append("regression failed")
    if errors:
        failures.append("exclusion without a reason")
    if not partial:
        if stale:
            failures.append("exclusion that matches no point")
        if low:
            failures.append(f"below {GOAL:.0f}% or no data: {', '.join(low)}")
        if missed:
            failures.append(f"{len(missed)} cover points not hit")
    verdict = "FAIL (" + "; ".join(failures) + ")" if failures else "PASS"
    if partial and not failures:
        verdict += " (partial regression, goals not judged)"
    print(f"coverage: {verdict}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
