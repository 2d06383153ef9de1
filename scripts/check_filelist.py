#!/usr/bin/env python3
# ============================================================================
# check_filelist.py: expand .f file lists and report missing files
# ============================================================================
"""Exit 1 when any file list, source file or include directory is missing."""

import os
import sys


def check(path, seen, missing):
    if path in seen:
        return
    seen.add(path)
    if not os.path.isfile(path):
        missing.append(path)
        return
    tokens = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            tokens.extend(line.split())
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            index += 1
            if index < len(tokens):
                check(tokens[index], seen, missing)
        elif token.startswith("+incdir+"):
            for directory in token[len("+incdir+"):].split("+"):
                if directory and not os.path.isdir(directory):
                    missing.append(directory + "/")
        elif not token.startswith(("+", "-")):
            if not os.path.isfile(token):
                missing.append(token)
        index += 1


def main():
    missing = []
    seen = set()
    for path in sys.argv[1:]:
        check(path, seen, missing)
    for path in missing:
        print(f"MISSING {path}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
