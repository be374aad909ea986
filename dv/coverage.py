#!/usr/bin/env python3
"""Run the coverage set under Verilator, merge its coverage and check the targets."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Bound checkers are testbench code that happens to live in rtl/
CHECKER_PATTERNS = ["rtl/*_chk.sv", "rtl/*_bind.sv"]
SUMMARY_LINE = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)


class CoverageError(Exception):
    pass


# COVERAGE DATABASE
# A point is a line "C '<key>' <count>", the key a list of fields, each
# \x01<name>\x02<value>.

def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unreadable coverage point")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            name, _, value = part.partition("\x02")
            fields[name] = value
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def source_of(fields):
    name = fields.get("f", "")
    try:
        return str(Path(name).resolve().relative_to(ROOT))
    except ValueError:
        return name


def merge(paths):
    """Sums every point over the runs. A source line counts once whatever
    instance or bench ran it, so the hierarchy is dropped from line and
    branch points and from cover properties; covergroup bins keep theirs,
    because it holds the group, point and bin names."""
    merged = {}
    for path in paths:
        for fields, count in read_points(path):
            fields = dict(fields)
            kind = fields.get("t", "")
            if kind != "covergroup":
                fields.pop("h", None)
            fields["f"] = source_of(fields)
            key = tuple(sorted(fields.items()))
            if key in merged:
                merged[key] = (merged[key][0], merged[key][1] + count)
            else:
                merged[key] = (fields, count)
    return list(merged.values())


# EXCLUSIONS
# One a line: "path[:first[-last]]  # reason", the path a glob from the
# repository root.

def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text, _, reason = line.partition("#")
        text = text.strip()
        if not text:
            continue
        if not reason.strip():
            raise CoverageError(f"{path.name}:{number}: exclusion without a reason")
        match = re.fullmatch(r"([^:\s]+)(?::(\d+)(?:-(\d+))?)?", text)
        if not match:
            raise CoverageError(f"{path.name}:{number}: expected 'path[:first[-last]]  # reason'")
        first = int(match.group(2)) if match.group(2) else None
        last = int(match.group(3) or match.group(2)) if match.group(2) else None
        rules.append({"glob": match.group(1), "first": first, "last": last, "used": 0,
                      "where": f"{path.name}:{number}"})
    return rules


def excluded(fields, rules):
    source = fields["f"]
    line = int(fields.get("l", "0") or 0)
    if any(fnmatch.fnmatch(source, pattern) for pattern in CHECKER_PATTERNS):
        return True
    for rule in rules:
        if fnmatch.fnmatch(source, rule["glob"]) and \
                (rule["first"] is None or rule["first"] <= line <= rule["last"]):
            rule["used"] += 1
            return True
    return False


# RUNS

def run_tests(args):
    words = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "-j", str(args.jobs),
             "--build", str(args.build)] + args.runs
    print("running:", " ".join(words[1:]), flush=True)
    known = set()
    with subprocess.Popen(words, cwd=ROOT, stdout=subprocess.PIPE, text=True) as process:
        for line in process.stdout:
            print(line, end="", flush=True)
            match = re.match(r"XFAIL\s+(\S+)\s+seed\s+(\d+)", line)
            if match:
                known.add(f"{match.group(1)}_{match.group(2)}")
    return process.returncode, known


def coverage_files(build, runs):
    """Every run of the set must leave its database, or the figures would
    be read off a part of the set."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests as runner
    tests = {t["name"]: t for t in runner.read_tests(ROOT / "dv" / "tests.list")}
    found, missing = [], []
    for word in runs:
        name, _, seeds = word.partition(":")
        for seed in runner.parse_seeds(seeds, "run", 0) if seeds else tests[name]["seeds"]:
            path = build / f"{name}_{seed}" / "coverage.dat"
            (found if path.is_file() else missing).append(path)
    return found, missing


def ci_runs_missing(runs):
    """Tests that dv/tests.list leaves to make coverage in CI (ci=coverage)
    and that the run set does not hold: CI would run them nowhere."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests as runner
    names = {word.partition(":")[0] for word in runs}
    return [t["name"] for t in runner.read_tests(ROOT / "dv" / "tests.list")
            if t["ci"] == "coverage" and t["name"] not in names]


def summary(tool, data, annotate):
    words = [tool, "--annotate", str(annotate), str(data)]
    result = subprocess.run(words, capture_output=True, text=True)
    output = result.stdout + result.stderr
    if result.returncode != 0:
        raise CoverageError(f"{tool} exit {result.returncode}:\n{output}")
    figures = {}
    for line in output.splitlines():
        match = SUMMARY_LINE.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in figures:
            raise CoverageError(f"no {kind} figure in the output of {tool}:\n{output}")
        if figures[kind][2] == 0:
            raise CoverageError(f"{tool} found no {kind} points in {data}")
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="tests of dv/tests.list, each as name or name:seeds")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="runs at a time (default: the cores this process may use)")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclude", default=str(ROOT / "dv" / "coverage_exclude.txt"))
    parser.add_argument("--covers", nargs="*",
                        default=[str(ROOT / "dv" / "top" / name) for name in ("tb_cover.sv", "tb_cover_csum.sv")],
                        help="sources whose labelled cover properties must all be hit")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--tool", default=os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))
    parser.add_argument("--report-only", action="store_true", help="read the databases of an earlier run")
    args = parser.parse_args()
    args.build = Path(args.build).resolve()

    problems = []
    try:
        rules = read_exclusions(Path(args.exclude))
        for name in ci_runs_missing(args.runs):
            problems.append(f"{name} is marked ci=coverage in dv/tests.list but is not in the run set")
        known = set()
        if not args.report_only:
            code, known = run_tests(args)
            if code != 0:
                problems.append("a test of the coverage set failed")
        files, missing = coverage_files(args.build, args.runs)
        for path in missing:
            if path.parent.name in known:
                print(f"coverage: {path.parent.name} is a known issue and left no database, so it is not counted")
            else:
                problems.append(f"no coverage database from {path.parent.name}")
        if not files:
            raise CoverageError("no coverage database at all")
        points = merge(files)
        write_points(args.build / "merged.dat", points)

        # LINE AND BRANCH
        design = [(f, c) for f, c in points if f.get("t") in ("line", "branch")
                  and f["f"].startswith("rtl/") and not excluded(f, rules)]
        write_points(args.build / "rtl.dat", design)
        figures = summary(args.tool, args.build / "rtl.dat", args.build / "annotate")
        for rule in rules:
            if rule["used"] == 0:
                problems.append(f"exclusion {rule['where']} ({rule['glob']}) matches no point")

        # COVER POINTS
        covers = [(f, c) for f, c in points if f.get("t") in ("user", "covergroup")]
        seen = {f.get("o") for f, c in covers if f.get("t") == "user"}
        for source in args.covers:
            for label in COVER_LABEL.findall(Path(source).read_text()):
                if label not in seen:
                    problems.append(f"cover point {label} of {Path(source).name} is not in the database")
        if not covers:
            problems.append("no cover points in the database")
    except (CoverageError, OSError, KeyError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    print(f"\ncoverage of rtl/ over {len(files)} runs, bound checkers and {len(rules)} listed exclusions left out")
    for kind, target in (("line", args.line_target), ("branch", args.branch_target)):
        percent, hit, total = figures[kind]
        verdict = "met" if percent >= target else "MISSED"
        print(f"  {kind:<7} {percent:5.1f}%  ({hit}/{total})  target {target:g}%  {verdict}")
        if percent < target:
            problems.append(f"{kind} coverage {percent:.1f}% under {target:g}%")
    print(f"  annotated sources in {os.path.relpath(args.build / 'annotate', ROOT)}")

    print("\ncover points")
    for fields, count in sorted(covers, key=lambda p: (p[0]["f"], int(p[0].get("l", 0)), p[0].get("h", ""))):
        name = fields.get("h") if fields.get("t") == "covergroup" else fields.get("o")
        print(f"  {count:>10}  {name}  ({fields['f']}:{fields.get('l')})")
        if count == 0:
            problems.append(f"cover point {name} not hit")

    if problems:
        print("\ncoverage FAILED:")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("\ncoverage PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
