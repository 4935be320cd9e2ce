#!/usr/bin/env python3
"""Flatten a SystemVerilog file list for the OpenROAD flow.

Reads a file list in the project's form (source paths, -F <list> relative to the list that
names it, +incdir+<dir>) and prints either the source files or the include directories, one
absolute path a line, in list order and without repeats. --swap OLD=NEW reads list NEW in
place of list OLD: the synthesis flow reads the asap7 RAM wrappers (syn/ram/ram.f) in place
of the simulation models (rtl/common/ram.f).

Usage: flist.py [--incdirs] [--swap OLD=NEW]... LIST
"""

import argparse
import os
import sys


def flatten(path, swaps, files, incdirs):
    path = os.path.abspath(path)
    path = swaps.get(path, path)
    base = os.path.dirname(path)
    with open(path, encoding="utf-8") as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-F", "-f"):
            index += 1
            flatten(os.path.join(base, words[index]), swaps, files, incdirs)
        elif word.startswith("+incdir+"):
            for inc in word[len("+incdir+"):].split("+"):
                if inc:
                    incdirs.append(os.path.abspath(os.path.join(base, inc)))
        elif word.startswith("//"):
            pass
        else:
            files.append(os.path.abspath(os.path.join(base, word)))
        index += 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("list")
    parser.add_argument("--incdirs", action="store_true", help="print include directories")
    parser.add_argument("--swap", action="append", default=[], metavar="OLD=NEW")
    args = parser.parse_args()
    swaps = {}
    for swap in args.swap:
        old, new = swap.split("=", 1)
        swaps[os.path.abspath(old)] = os.path.abspath(new)
    files = []
    incdirs = []
    flatten(args.list, swaps, files, incdirs)
    result = incdirs if args.incdirs else files
    missing = [name for name in files if not os.path.isfile(name)]
    if missing:
        sys.exit("flist.py: missing source file " + missing[0])
    print("\n".join(dict.fromkeys(result)))


if __name__ == "__main__":
    main()
