#!/usr/bin/env python3
"""Print a file list with its nested lists expanded and every path made absolute, as the test runner does."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import ROOT, ListError, flatten  # noqa: E402


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: flatten_list.py LIST")
    words, sources = [], []
    try:
        flatten((ROOT / sys.argv[1]).resolve(), ROOT, words, sources, set())
    except ListError as error:
        sys.exit(str(error))
    print("\n".join(words))
    return 0


if __name__ == "__main__":
    sys.exit(main())
