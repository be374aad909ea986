#!/usr/bin/env python3
"""Judge one simulation log by the rules of the test runner, with its exit code."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import judge  # noqa: E402


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: judge.py LOG EXIT_CODE")
    log = Path(sys.argv[1])
    code = sys.argv[2]
    if not log.is_file():
        print(f"FAIL {log}: no log")
        return 1
    if code != "0":
        reason = "timed out" if code == "124" else f"exit {code}"
        print(f"FAIL {log}: {reason}")
        return 1
    reason = judge(log)
    if reason:
        print(f"FAIL {log}: {reason}")
        return 1
    print(f"PASS {log}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
