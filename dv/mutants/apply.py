#!/usr/bin/env python3
"""Replace one line of a file with its mutant text. The line is found by its
number, or by its text when it has moved; anything else is an error."""

import sys


def main():
    path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    lines = open(path).read().split("\n")
    if number > len(lines) or lines[number - 1].strip() != old:
        hits = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(hits) != 1:
            sys.exit(f"line gone: {path}:{number}")
        number = hits[0] + 1
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + new
    open(path, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
