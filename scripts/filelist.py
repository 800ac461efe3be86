#!/usr/bin/env python3
"""Flatten nested .f file lists into one list that names every file once."""

import os
import shlex
import sys
from pathlib import Path


def flatten(path, words, seen_files, seen_lists):
    path = Path(path)
    if path.resolve() in seen_lists:
        return
    seen_lists.add(path.resolve())
    if not path.exists():
        sys.exit(f"missing file list {path}")
    tokens = []
    for line in path.read_text().splitlines():
        tokens += shlex.split(line.split("//", 1)[0].split("#", 1)[0])
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token == "-F":
            sys.exit(f"{path}: write -f with a path from the repository root")
        if token == "-f":
            index += 1
            flatten(tokens[index - 1], words, seen_files, seen_lists)
        elif token.startswith(("+", "-")):
            if token not in words:
                words.append(token)
        elif token not in seen_files:
            if not Path(token).exists():
                sys.exit(f"{path} names missing file {token}")
            seen_files.add(token)
            words.append(token)


def main():
    output, *lists = sys.argv[1:]
    words = []
    seen_files = set()
    for path in lists:
        flatten(path, words, seen_files, set())
    # Replaced in one step, because layouts run in parallel rebuild the lists
    output = Path(output)
    output.parent.mkdir(parents=True, exist_ok=True)
    staging = output.with_name(f"{output.name}.{os.getpid()}")
    staging.write_text("".join(f"{word}\n" for word in words))
    os.replace(staging, output)


if __name__ == "__main__":
    main()
