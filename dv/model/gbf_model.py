#!/usr/bin/env python3
# Gabardine-BF reference model

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gbf import cases  # noqa: E402


def main(argv):
    if len(argv) == 4 and argv[1] == "gen":
        cases.generate(argv[2], argv[3])
        return 0
    print(f"usage: {argv[0]} gen <case.json> <outdir>", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
