#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time


def read_options(sby_file, task):
    """Mode, depth and engine of one task, as its .sby file states them."""
    settings = {"options": [], "engines": []}
    tasks = []
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section == "tasks":
            tasks.append(line.split()[0])
        elif section in settings:
            match = re.match(r"^(\w+):\s*(.*)$", line)
            if match and match.group(1) in tasks:
                if match.group(1) != task:
                    continue
                line = match.group(2)
            settings[section].append(line.split())
    mode = depth = None
    for words in settings["options"]:
        if words[0] == "mode":
            mode = words[1]
        elif words[0] == "depth":
            depth = words[1]
    engine = " ".join(settings["engines"][0]) if settings["engines"] else None
    return mode, depth, engine


def run_script(script, out_dir):
    """A Yosys script whose own checks stop it with an error on a failure."""
    start = time.monotonic()
    result = subprocess.run(
        ["yosys", "-s", script.name],
        cwd=script.resolve().parent,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        check=False,
    )
    seconds = time.monotonic() - start
    (out_dir / f"{script.stem}.log").write_text(result.stdout)
    return ("PASS" if result.returncode == 0 else "FAIL"), result.returncode, seconds


def run(sby_file, task, out_dir):
    if sby_file.suffix == ".ys":
        return run_script(sby_file, out_dir)
    work = out_dir / f"{sby_file.stem}_{task}"
    start = time.monotonic()
    # The [files] paths of a .sby file are relative to its own folder
    result = subprocess.run(
        ["sby", "-f", sby_file.name, task, "-d", str(work.resolve())],
        cwd=sby_file.resolve().parent,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        check=False,
    )
    seconds = time.monotonic() - start
    (out_dir / f"{sby_file.stem}_{task}.log").write_text(result.stdout)
    status_file = work / "status"
    status = "NO STATUS"
    if status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "EMPTY STATUS"
    return status, result.returncode, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tasks at a time (default: the cores this process may use)")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("tasks", nargs="+", help="FILE.sby:TASK or FILE.ys")
    args = parser.parse_args()

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    jobs = []
    for item in args.tasks:
        name, _, task = item.partition(":")
        sby_file = pathlib.Path(name)
        if not sby_file.exists() or (not task and sby_file.suffix != ".ys"):
            print(f"bad task {item}", file=sys.stderr)
            return 1
        jobs.append((sby_file, task))

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run, sby_file, task, out_dir): (sby_file, task)
                   for sby_file, task in jobs}
        results = {}
        for future in concurrent.futures.as_completed(futures):
            sby_file, task = futures[future]
            results[(sby_file, task)] = future.result()
            status, code, seconds = results[(sby_file, task)]
            name = f"{sby_file.stem}:{task}" if task else sby_file.stem
            print(f"{status:10s} {name} ({seconds:.0f} s)", flush=True)

    print(f"{'task':22s} {'proof':12s} {'engine':18s} {'status':10s} {'time':>6s}")
    for sby_file, task in jobs:
        status, code, seconds = results[(sby_file, task)]
        if sby_file.suffix == ".ys":
            mode, depth, engine = "paths", None, "yosys select"
        else:
            mode, depth, engine = read_options(sby_file, task)
        if mode == "prove":
            proof = "unbounded"
        elif mode == "bmc":
            proof = f"depth {depth}"
        else:
            proof = mode or "?"
        name = f"{sby_file.stem}:{task}" if task else sby_file.stem
        print(f"{name:22s} {proof:12s} {engine or '?':18s} "
              f"{status:10s} {seconds:5.0f}s")
        # Only a PASS from sby with a clean exit counts. A timeout, an
        # unknown or an error fails like a counterexample.
        if status != "PASS" or code != 0:
            failed += 1
    if failed:
        print(f"{failed} of {len(jobs)} formal tasks did not pass", file=sys.stderr)
        return 1
    print(f"all {len(jobs)} formal tasks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
