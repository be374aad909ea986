#!/usr/bin/env python3
"""Run the tests of dv/tests.list on every seed and judge each run from its log."""

import argparse
import fcntl
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT_TIMEOUT = 600
DEFAULT_BUILD_TIMEOUT = 1800

PASS_LINE = re.compile(r"\bTEST PASSED\b")
FAIL_LINES = [
    re.compile(r"\bTEST FAILED\b"),
    re.compile(r"\b(?:Error|ERROR|Fatal|FATAL)\b"),
    re.compile(r"assertion\b.*\bfail|\bfail\w*\b.*\bassertion", re.IGNORECASE),
]

# A failed check of the test itself: the testbench's verdict, or the
# simulator's report of an $error or a failed assertion, whose form the tool
# settings give (TEST_CHECK_LINE, with TEST_CHECK_STOP for a line that may
# follow it). A $fatal is left out, because the benches also use it when
# their set-up breaks.
CHECK_VERDICT = re.compile(r"\bTEST FAILED\b")
# Reports of the tools and of the system, which show that the run broke
FAULT_LINES = [
    re.compile(r"^\S+: (?:error|fatal|internal error)\b"),
    re.compile(r"\b(?:Segmentation fault|core dumped|Bus error|terminate called|internal error|"
               r"Internal Error)\b|\bsignal \d+\b"),
]
# Exit codes of a run that ended after a failed check
CHECK_EXIT_CODES = (0, 1)

# File list options whose argument is a path, and those whose argument is not
PATH_OPTIONS = {"-I", "-y", "-v", "-incdir", "-isystem"}
VALUE_OPTIONS = {"-D", "-U", "-G", "-top", "--top", "-timescale", "--timescale", "-libext"}

QUOTED_INCLUDE = re.compile(r'^\s*#\s*include\s*"([^"]+)"', re.M)

# Where CI runs a test besides make test (ci= of dv/tests.list)
CI_PLACES = ("coverage", "regress")

running = set()
running_lock = threading.Lock()
stopping = threading.Event()
print_lock = threading.Lock()
usage_lock = threading.Lock()


class ListError(Exception):
    pass


# TEST LIST

def read_tests(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            raise ListError(f"{path}:{number}: {error}")
        if not words:
            continue
        if len(words) < 4:
            raise ListError(f"{path}:{number}: expected 'name dir top seeds [options]'")
        name, folder, top, seeds = words[:4]
        test = {
            "name": name,
            "dir": folder,
            "top": top,
            "seeds": parse_seeds(seeds, path, number),
            "plusargs": [],
            "randinit": [],
            "timeout": None,
            "pre": None,
            "params": {},
            "ci": None,
        }
        for option in words[4:]:
            if option.startswith("+"):
                test["plusargs"].append(option)
            elif option.startswith("randinit="):
                test["randinit"] += [m for m in option.split("=", 1)[1].split(",") if m]
            elif option.startswith("timeout="):
                test["timeout"] = float(option.split("=", 1)[1])
            elif option.startswith("pre="):
                test["pre"] = option.split("=", 1)[1]
            elif option.startswith("ci="):
                value = option.split("=", 1)[1]
                if value in CI_PLACES:
                    test["ci"] = value
                else:
                    test["ci"] = parse_seeds(value, path, number)
                    if not set(test["ci"]) <= set(test["seeds"]):
                        raise ListError(f"{path}:{number}: ci seeds {value} not among the seeds {seeds}")
            elif option.startswith("param="):
                match = re.fullmatch(r"param=([A-Za-z_]\w*)=([+-]?\d+)", option)
                if not match:
                    raise ListError(f"{path}:{number}: expected param=NAME=INTEGER, not '{option}'")
                if match.group(1) in test["params"]:
                    raise ListError(f"{path}:{number}: parameter {match.group(1)} set twice")
                test["params"][match.group(1)] = str(int(match.group(2)))
            else:
                raise ListError(f"{path}:{number}: unknown option '{option}'")
        if any(t["name"] == name for t in tests):
            raise ListError(f"{path}:{number}: test '{name}' is listed twice")
        tests.append(test)
    return tests


def ci_seeds(test):
    """The seeds make test runs in CI: every seed unless ci= names some,
    none for a test that CI runs only under make coverage or not at all."""
    if test["ci"] is None:
        return list(test["seeds"])
    if test["ci"] in CI_PLACES:
        return []
    return list(test["ci"])


def select(tests, chosen_set):
    """The tests of a set, each with the seeds that set runs. ci: what make
    test runs in CI. regress: every test with a seed that make test leaves
    out, on every seed. all: everything."""
    picked = []
    for test in tests:
        if chosen_set == "ci":
            seeds = ci_seeds(test)
        elif chosen_set == "regress":
            seeds = test["seeds"] if ci_seeds(test) != test["seeds"] else []
        else:
            seeds = test["seeds"]
        if seeds:
            picked.append(dict(test, seeds=seeds))
    return picked


def parse_seeds(text, path, number):
    seeds = []
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ListError(f"{path}:{number}: bad seed list '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        seeds += range(first, last + 1)
    return seeds


def read_known_issues(path, simulator):
    """Each known issue of this simulator with the text that its failed check
    must show, or None for any failed check of its own."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            raise ListError(f"{path}:{number}: {error}")
        if not words:
            continue
        texts = [w[6:] for w in words[1:] if w.startswith("match=")]
        if len(words) > 2 or len(texts) != len(words) - 1 or "" in texts:
            raise ListError(f"{path}:{number}: expected 'name[:simulator] [match=TEXT]  # reason'")
        # A name as name:simulator is a known issue under that simulator alone
        name, _, only = words[0].partition(":")
        if only and only != simulator:
            continue
        if name in known:
            raise ListError(f"{path}:{number}: known issue '{name}' is listed twice")
        known[name] = texts[0] if texts else None
    return known


def expected_failure(checks, text):
    """Whether a known issue failed as expected: by a failed check of its own,
    showing the listed text when there is one."""
    return bool(checks) and (text is None or any(text in line for line in checks))


# FILE LISTS
# Runs start in their own folder, so every path in the lists is made absolute.

def flatten(list_path, base, out, sources, seen):
    if not list_path.is_file():
        raise ListError(f"file list {rel(list_path)} missing")
    if list_path in seen:
        raise ListError(f"file list {rel(list_path)} includes itself")
    seen = seen | {list_path}
    text = re.sub(r"//.*", "", list_path.read_text())
    words = iter(shlex.split(text, comments=True))
    for word in words:
        if word in ("-f", "-F"):
            child = (base / next(words)).resolve()
            flatten(child, child.parent if word == "-F" else base, out, sources, seen)
        elif word.startswith("+incdir+"):
            dirs = [str((base / d).resolve()) for d in word[8:].split("+") if d]
            out.append("+incdir+" + "+".join(dirs))
        elif word in PATH_OPTIONS:
            out += [word, str((base / next(words)).resolve())]
        elif word in VALUE_OPTIONS:
            out += [word, next(words)]
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            source = (base / word).resolve()
            if not source.is_file():
                raise ListError(f"source {word} in {rel(list_path)} missing")
            sources.append(source)
            out.append(str(source))


def declares_module(sources, module):
    pattern = re.compile(rf"^\s*module\s+(?:automatic\s+|static\s+)?{re.escape(module)}\b", re.M)
    return any(pattern.search(s.read_text(errors="replace")) for s in sources)


def prepare(test, build_root):
    folder = ROOT / test["dir"]
    # Tests of one folder, top and parameter set share one build
    name = test["dir"].strip("/").replace("/", "_") + "." + test["top"]
    name += "".join(f".{key}-{value}" for key, value in sorted(test["params"].items()))
    test["build_dir"] = build_root / "build" / name
    test["build_dir"].mkdir(parents=True, exist_ok=True)
    words, sources = [], []
    flatten(folder / "files.f", ROOT, words, sources, set())
    for module in test["randinit"]:
        if not declares_module(sources, module):
            raise ListError(f"randinit module {module} is not in the sources")
    files = test["build_dir"] / "files.f"
    text = "".join(shlex.quote(w) + "\n" for w in words)
    # Rewritten only when it changes, so a build that is up to date is kept
    if not files.is_file() or files.read_text() != text:
        files.write_text(text)
    test["files"] = files
    cxx_dirs = [d for d in (folder, ROOT / "dv" / "lib") if d.is_dir()]
    test["cxx"] = [p for d in cxx_dirs for p in sorted(d.glob("*.cpp"))]
    test["cxx_dirs"] = cxx_dirs


# COMMANDS

def render(template, fields):
    # Substitute whole words so that braces elsewhere in a command survive
    words = []
    for word in shlex.split(template):
        match = re.fullmatch(r"\{(\w+)\}", word)
        if match and isinstance(fields.get(match.group(1)), list):
            words += fields[match.group(1)]
        else:
            words.append(re.sub(r"\{(\w+)\}", lambda m: str(fields[m.group(1)]), word))
    return words


def command_fields(test, seed, env):
    fields = {"top": test["top"], "seed": seed, "files": test["files"],
              "build_dir": test["build_dir"], "root": ROOT, "dir": ROOT / test["dir"]}
    fields["cxx"] = [str(p) for p in test["cxx"]]
    fields["plusargs"] = list(test["plusargs"])
    fields["params"] = []
    for key, value in sorted(test["params"].items()):
        fields["params"] += render(env.get("TEST_PARAM", ""), dict(fields, name=key, value=value))
    fields["cxx_includes"] = []
    for folder in test["cxx_dirs"]:
        fields["cxx_includes"] += render(env["TEST_CXX_INCLUDE"], dict(fields, dir=folder))
    fields["harness"] = []
    if test.get("library"):
        fields["harness"] = render(env.get("TEST_CXX_LIBRARY", ""), dict(fields, library=test["library"]))
    # A simulator whose random start covers the whole design renders the same words for
    # every module, and those are given once
    renderings = []
    for module in test["randinit"]:
        words = render(env["TEST_RANDINIT"], dict(fields, module=module))
        if words not in renderings:
            renderings.append(words)
    fields["randinit"] = [w for words in renderings for w in words]
    return fields


class Usage:
    """Wall and CPU seconds of the runs of one test run or build, and the
    largest resident set of any one of their processes."""

    def __init__(self, wall=0.0, cpu=0.0, rss=0):
        self.wall, self.cpu, self.rss = wall, cpu, rss

    def add(self, other):
        with usage_lock:
            self.wall += other.wall
            self.cpu += other.cpu
            self.rss = max(self.rss, other.rss)

    def text(self):
        return f"wall {self.wall:.0f} s  cpu {self.cpu:.0f} s  rss {self.rss / 1024:.0f} MB"


def reap(process, timeout):
    """Waits for the process like Popen.wait, and returns its exit code with
    the resource usage of the process and of every descendant it waited for."""
    deadline = None if timeout is None else time.monotonic() + timeout
    pause = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.monotonic() >= deadline:
            raise subprocess.TimeoutExpired(process.args, timeout)
        time.sleep(pause)
        pause = min(pause * 2, 0.5)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage


def execute(words, cwd, log, timeout, env, usage=None):
    """Runs one command into its log. Its wall and CPU time go into usage."""
    (cwd / (log.stem + ".cmd")).write_text(shlex.join(words) + "\n")
    started = time.monotonic()
    with open(log, "w") as out:
        try:
            process = subprocess.Popen(words, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        except OSError as error:
            out.write(f"cannot start {words[0]}: {error}\n")
            return None, f"cannot start {words[0]}"
        with running_lock:
            running.add(process)
            if stopping.is_set():
                kill(process)
        rusage = None
        try:
            code, rusage = reap(process, timeout)
            return code, None
        except subprocess.TimeoutExpired:
            kill(process)
            code, rusage = reap(process, None)
            out.write(f"\nkilled after {timeout:g} s\n")
            return None, f"timed out after {timeout:g} s"
        finally:
            with running_lock:
                running.discard(process)
            if usage is not None:
                usage.add(Usage(time.monotonic() - started,
                                rusage.ru_utime + rusage.ru_stime if rusage else 0.0,
                                rusage.ru_maxrss if rusage else 0))


def interrupt(signum, frame):
    raise KeyboardInterrupt


def kill(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def check_patterns(env):
    """The lines of a failed check, and of a stop that may follow one."""
    lines = [CHECK_VERDICT]
    if env.get("TEST_CHECK_LINE", "").strip():
        lines.append(re.compile(env["TEST_CHECK_LINE"].strip()))
    stop = env.get("TEST_CHECK_STOP", "").strip()
    return lines, re.compile(stop) if stop else None


def own_checks(log, code, env):
    """The failed checks in the log of a run that ended by them. None when the
    exit code, any other failure line or a fault shows that the run broke."""
    if code not in CHECK_EXIT_CODES or not log.is_file():
        return None
    check_lines, check_stop = check_patterns(env)
    checks = []
    for line in log.read_text(errors="replace").splitlines():
        if any(p.search(line) for p in check_lines):
            checks.append(line.strip())
        elif check_stop and check_stop.search(line):
            continue
        elif any(p.search(line) for p in FAIL_LINES + FAULT_LINES):
            return None
    return checks or None


def judge(log):
    text = log.read_text(errors="replace").splitlines()
    for line in text:
        if any(p.search(line) for p in FAIL_LINES):
            return line.strip()[:100]
    if not any(PASS_LINE.search(line) for line in text):
        return "no TEST PASSED line"
    return None


# RUNS

class Builds:
    """Builds each folder and top once, for simulators that compile before they run."""

    def __init__(self, env, timeout):
        self.env = env
        self.timeout = timeout
        # At most TEST_BUILDS builds at a time, so that they fit in memory (tools/tools.mk)
        self.slots = threading.Semaphore(max(1, int(env.get("TEST_BUILDS") or 1)))
        self.locks = {}
        self.results = {}
        self.lock = threading.Lock()

    def get(self, test):
        template = self.env.get("TEST_BUILD_CMD", "").strip()
        if not template:
            return None
        key = str(test["build_dir"])
        with self.lock:
            test_lock = self.locks.setdefault(key, threading.Lock())
        with test_lock:
            if key not in self.results:
                fields = command_fields(test, 0, self.env)
                log = test["build_dir"] / "build.log"
                usage = Usage()
                with self.slots:
                    code, problem = execute(render(template, fields), test["build_dir"], log,
                                            self.timeout, run_env(test, 0), usage)
                if problem is None and code != 0:
                    problem = f"build exit {code}"
                self.results[key] = (problem, log)
                say(f"{'BUILD' if problem is None else 'FAIL':<5}  {test['build_dir'].name}  "
                    f"{rel(log)}  {usage.text()}")
            return self.results[key]


class Harnesses:
    """Compiles the C++ of a test to a shared library, for simulators that
    would otherwise compile it again on every run.

    Each source becomes an object and the objects of a test a library, both
    kept under the cache folder by a hash of the command and of every file
    that goes into them. Runs of one test, tests of one folder and the
    copies of the mutant runs all find the same files there."""

    def __init__(self, env, timeout, cache):
        self.env = env
        self.timeout = timeout
        self.cache = Path(cache)
        self.compile = env.get("TEST_CXX_COMPILE", "").strip()
        self.link = env.get("TEST_CXX_LINK", "").strip()
        self.jobs = len(os.sched_getaffinity(0))
        self.lock = threading.Lock()
        self.locks = {}
        self.results = {}
        self.compiler = None

    def enabled(self):
        return bool(self.compile)

    def compiler_version(self):
        if self.compiler is None:
            first = shlex.split(self.compile)[0]
            try:
                self.compiler = subprocess.run([first, "--version"], capture_output=True, text=True,
                                               stdin=subprocess.DEVNULL, timeout=60).stdout
            except (OSError, subprocess.TimeoutExpired):
                self.compiler = ""
        return self.compiler

    def closure(self, source, dirs):
        """The source and every header it names in quotes that the compiler
        would find, in a fixed order."""
        found, todo = [], [source]
        while todo:
            path = todo.pop(0)
            if path in found:
                continue
            found.append(path)
            for name in QUOTED_INCLUDE.findall(path.read_text(errors="replace")):
                for folder in [path.parent] + dirs:
                    candidate = (folder / name).resolve()
                    if candidate.is_file():
                        todo.append(candidate)
                        break
        return found

    def key_lock(self, key):
        with self.lock:
            return self.locks.setdefault(key, threading.Lock())

    def make(self, kind, key, words_for, suffix, usage):
        """Path of the cached file of this key, built by the command of
        words_for(temporary path) if missing. One process and one thread at
        a time builds a key, the others wait and take its result."""
        folder = self.cache / kind
        folder.mkdir(parents=True, exist_ok=True)
        target = folder / (key + suffix)
        log = folder / (key + ".log")
        with self.key_lock(key), open(folder / (key + ".lock"), "w") as lock_file:
            fcntl.flock(lock_file, fcntl.LOCK_EX)
            if target.is_file():
                return None, log, target
            partial = folder / f"{key}.{os.getpid()}.{threading.get_ident()}{suffix}"
            code, problem = execute(words_for(partial), folder, log, self.timeout, self.env, usage)
            if problem is None and code != 0:
                problem = f"{kind} exit {code}"
            if problem is None and not partial.is_file():
                problem = f"{kind} left no {partial.name}"
            if problem:
                partial.unlink(missing_ok=True)
                return problem, log, None
            os.replace(partial, target)
            return None, log, target

    def get(self, test):
        """(problem, log, library) for the test, or None when it has no C++."""
        if not test["cxx"]:
            return None
        fields = command_fields(test, 0, self.env)
        dirs = [Path(w[2:]).resolve() for w in render(self.compile, dict(fields, source="", object=""))
                if w.startswith("-I") and len(w) > 2]
        dirs = [Path(d).resolve() for d in test["cxx_dirs"]] + dirs
        version = self.compiler_version()
        usage = Usage()
        objects = []
        started = time.monotonic()

        def one(source):
            digest = hashlib.sha256()
            digest.update(f"{self.compile}\n{version}\n".encode())
            files = self.closure(source, dirs)
            texts = [f.read_bytes() for f in files]
            # An object that names its own source path keeps it
            if any(b"__FILE__" in text for text in texts):
                digest.update(str(source).encode() + b"\n")
            for path, text in zip(files, texts):
                digest.update(path.name.encode() + b"\n" + hashlib.sha256(text).digest())
            key = source.stem + "-" + digest.hexdigest()[:24]
            return self.make("obj", key, lambda out: render(self.compile, dict(
                fields, source=str(source), object=str(out))), ".o", usage)

        with ThreadPoolExecutor(max_workers=max(1, min(self.jobs, len(test["cxx"])))) as pool:
            for problem, log, path in pool.map(one, test["cxx"]):
                if problem:
                    return problem, log, None
                objects.append(path)

        digest = hashlib.sha256(f"{self.link}\n{version}\n".encode())
        for path in objects:
            digest.update(path.name.encode() + b"\n")
        key = test["dir"].strip("/").replace("/", "_") + "-" + digest.hexdigest()[:24]
        with self.key_lock("lib-" + key):
            if key in self.results:
                return self.results[key]
            result = self.make("lib", key, lambda out: render(self.link, dict(
                fields, library=str(out), objects=[str(p) for p in objects])), ".so", usage)
            self.results[key] = result
        # Not PASS or FAIL, which the mutant runner takes for a verdict
        usage.wall = time.monotonic() - started
        if usage.cpu or result[0]:
            failed = f"  ({result[0]})" if result[0] else ""
            say(f"CXX    {key}  {rel(result[1])}  {usage.text()}{failed}")
        return result


def run_env(test, seed):
    env = dict(os.environ)
    env.update(TEST_ROOT=str(ROOT), TEST_DIR=str(ROOT / test["dir"]),
               TEST_NAME=test["name"], TEST_SEED=str(seed))
    return env


def say(text):
    with print_lock:
        print(text, flush=True)


def run_one(test, seed, env, builds, harnesses, default_timeout, build_root):
    """Verdict, reason, log and usage of one run, and the failed checks of a
    run that ended by them (None for a pass or any other failure). The usage
    is that of the pre-run step and the run, not of the build they share."""
    usage = Usage()
    run_dir = build_root / f"{test['name']}_{seed}"
    run_dir.mkdir(parents=True, exist_ok=True)
    log = run_dir / "sim.log"
    for stale in run_dir.iterdir():
        if stale.is_file():
            stale.unlink()
    if test.get("error"):
        log.write_text(test["error"] + "\n")
        return "FAIL", test["error"], log, usage, None

    built = builds.get(test)
    if built and built[0]:
        return "FAIL", built[0], built[1], usage, None
    if harnesses.enabled():
        compiled = harnesses.get(test)
        if compiled and compiled[0]:
            return "FAIL", compiled[0], compiled[1], usage, None
        test["library"] = compiled[2] if compiled else None

    timeout = test["timeout"] or default_timeout
    fields = command_fields(test, seed, env)
    if test["pre"]:
        pre_log = run_dir / "pre.log"
        words = render(test["pre"], fields)
        code, problem = execute(words, run_dir, pre_log, timeout, run_env(test, seed), usage)
        if problem or code != 0:
            return "FAIL", problem or f"pre-run step exit {code}", pre_log, usage, None

    code, problem = execute(render(env["TEST_RUN_CMD"], fields), run_dir, log, timeout,
                            run_env(test, seed), usage)
    if problem:
        return "FAIL", problem, log, usage, None
    reason = f"exit {code}" if code != 0 else judge(log)
    if not reason:
        return "PASS", None, log, usage, None
    return "FAIL", reason, log, usage, own_checks(log, code, env)


def write_times(path, results):
    """The runs of this call with their times, for planning the lists."""
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as out:
        out.write("test\tseed\tverdict\twall_s\tcpu_s\trss_mb\n")
        for test, seed, verdict, usage in results:
            out.write(f"{test['name']}\t{seed}\t{verdict}\t{usage.wall:.1f}\t"
                      f"{usage.cpu:.1f}\t{usage.rss / 1024:.0f}\n")


def rel(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*",
                        help="run only these tests (name or name:seeds), on every seed unless "
                             "seeds are given, whatever --set says")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="runs at a time (default: the cores this process may use)")
    parser.add_argument("--set", choices=("all", "ci", "regress"), default="all",
                        help="ci: the seeds make test runs in CI (ci= of the list); regress: "
                             "every test with a seed that ci leaves out, on every seed; "
                             "all: every test on every seed (default)")
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--known-issues", default=str(ROOT / "dv" / "known_issues.list"))
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--seeds", help="override the seeds of every test (such as 1-20)")
    parser.add_argument("--timeout", type=float,
                        default=float(os.environ.get("TEST_TIMEOUT") or DEFAULT_TIMEOUT),
                        help="wall-clock seconds a run, unless the test sets its own")
    args = parser.parse_args()

    env = dict(os.environ)
    missing = [v for v in ("TEST_RUN_CMD", "TEST_CXX_INCLUDE", "TEST_RANDINIT") if v not in env]
    if missing or not env["TEST_RUN_CMD"].strip():
        print(f"{', '.join(missing) or 'TEST_RUN_CMD'} not set, run the tests through 'make test'",
              file=sys.stderr)
        return 2

    try:
        tests = read_tests(Path(args.list))
        if args.seeds:
            seeds = parse_seeds(args.seeds, "--seeds", 0)
            for test in tests:
                test["seeds"] = seeds
        known = read_known_issues(Path(args.known_issues), env.get("TEST_SIM", ""))
    except (ListError, OSError, ValueError) as error:
        print(error, file=sys.stderr)
        return 2

    # A name may carry its own seeds, as name:1,2. A name given more than once
    # runs the seeds of every mention, a bare mention adding the list's seeds.
    chosen = {}
    try:
        for word in args.names:
            name, _, seeds = word.partition(":")
            chosen.setdefault(name, []).append(parse_seeds(seeds, "the command line", 0) if seeds else None)
    except ListError as error:
        print(error, file=sys.stderr)
        return 2
    unknown = [n for n in chosen if n not in {t["name"] for t in tests}]
    if unknown:
        print(f"not in {rel(args.list)}: {' '.join(unknown)}", file=sys.stderr)
        return 2
    if chosen:
        # in the order given, so a long build can be started first
        order = list(chosen)
        tests = sorted((t for t in tests if t["name"] in chosen), key=lambda t: order.index(t["name"]))
        for test in tests:
            seeds = []
            for mention in chosen[test["name"]]:
                for seed in test["seeds"] if mention is None else mention:
                    if seed not in seeds:
                        seeds.append(seed)
            test["seeds"] = seeds
    else:
        everything = tests
        tests = select(tests, args.set)
        if args.set != "all":
            # The longest time limits first, so that a long run does not end the set alone
            tests.sort(key=lambda t: -(t["timeout"] or 0))
            if args.set == "ci":
                coverage = [t["name"] for t in everything if t["ci"] == "coverage"]
                regress = [t["name"] for t in everything if t["ci"] == "regress"]
                print(f"make test runs {sum(len(t['seeds']) for t in tests)} runs of "
                      f"{len(tests)} tests of {rel(args.list)}; in CI make coverage runs "
                      f"{len(coverage)} more under Verilator, and {len(regress)} run only in "
                      f"make regress ({' '.join(regress) or 'none'})", flush=True)

    build_root = Path(args.build).resolve()
    for test in tests:
        try:
            prepare(test, build_root)
        except (ListError, OSError, StopIteration) as error:
            test["error"] = str(error) if not isinstance(error, StopIteration) \
                else "file list ends inside an option"

    # A parameter the simulator commands cannot take fails its test
    takes_params = env.get("TEST_PARAM", "").strip() and \
        "{params}" in env.get("TEST_BUILD_CMD", "") + env["TEST_RUN_CMD"]
    for test in tests:
        if test["params"] and not takes_params and not test.get("error"):
            test["error"] = "parameters set, but the simulator commands take none (TEST_PARAM, {params})"

    build_timeout = float(os.environ.get("TEST_BUILD_TIMEOUT") or DEFAULT_BUILD_TIMEOUT)
    builds = Builds(env, build_timeout)
    harnesses = Harnesses(env, build_timeout, os.environ.get("TEST_CXX_CACHE") or build_root / "cxx")
    # A run or build sits in a session of its own, so a SIGTERM to the runner (a CI
    # time limit, make's own) takes the same way out as ^C and ends them too
    signal.signal(signal.SIGTERM, interrupt)
    jobs = [(t, s) for t in tests for s in t["seeds"]]
    results = []
    started = time.time()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [(t, s, pool.submit(run_one, t, s, env, builds, harnesses, args.timeout, build_root))
                   for t, s in jobs]
        try:
            for test, seed, future in futures:
                verdict, reason, log, usage, checks = future.result()
                if verdict == "FAIL" and test["name"] in known:
                    text = known[test["name"]]
                    if expected_failure(checks, text):
                        verdict = "XFAIL"
                        reason = next(line for line in checks if text is None or text in line)[:100]
                    elif checks:
                        reason += f", known issue but no failed check shows '{text}'"
                    else:
                        reason += ", known issue but not failed by a check of its own"
                results.append((test, seed, verdict, usage))
                detail = f"  ({reason})" if reason else ""
                # The log stays the fifth word: dv/mutants/run.py reads it there
                say(f"{verdict:<5}  {test['name']}  seed {seed}  {rel(log)}  {usage.text()}{detail}")
        except KeyboardInterrupt:
            with running_lock:
                stopping.set()
                for process in list(running):
                    kill(process)
            pool.shutdown(wait=False, cancel_futures=True)
            print("interrupted", file=sys.stderr)
            return 130

    passed = sum(1 for _, _, v, _ in results if v == "PASS")
    failed = sum(1 for _, _, v, _ in results if v == "FAIL")
    expected = sorted({t["name"] for t, _, v, _ in results if v == "XFAIL"})
    fixed = sorted({t["name"] for t, _, v, _ in results if v == "PASS" and t["name"] in known})
    if expected:
        count = sum(1 for _, _, v, _ in results if v == "XFAIL")
        runs = "run" if count == 1 else "runs"
        print(f"known issues: {count} {runs} failed as expected ({', '.join(expected)})")
    for name in fixed:
        runs = [v for t, _, v, _ in results if t["name"] == name]
        if all(v == "PASS" for v in runs):
            print(f"known issue {name} passed on every seed and can leave {rel(args.known_issues)}")
        else:
            print(f"known issue {name} passed on some seeds")
    stale = sorted(set(known) - {t["name"] for t in read_tests(Path(args.list))})
    if stale:
        print(f"known issues not in {rel(args.list)}: {' '.join(stale)}")
    if not results:
        print(f"no test runs in {rel(args.list)}", file=sys.stderr)
    cpu = sum(u.cpu for _, _, _, u in results)
    print(f"({time.time() - started:.0f} s wall, {cpu:.0f} s cpu over {len(results)} runs, "
          f"{args.jobs} at a time)", file=sys.stderr)
    write_times(build_root / "times.tsv", results)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
