#!/usr/bin/env python3
"""Flatten a .f file list"""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class FileListError(Exception):
    pass


def flatten_filelist(path, root, parents=()):
    """Return include dirs, defines and source files of a .f file, nested lists expanded."""
    full = os.path.normpath(os.path.join(root, path))
    if full in parents:
        raise FileListError(f"file list {path} includes itself")
    if not os.path.isfile(full):
        raise FileListError(f"file list {path} not found")
    incdirs, defines, files = [], [], []
    with open(full, encoding="utf-8") as handle:
        tokens = []
        for raw in handle:
            text = raw.split("//")[0].strip()
            if text and not text.startswith("#"):
                tokens.extend(text.split())
    position = 0
    while position < len(tokens):
        token = tokens[position]
        position += 1
        if token.startswith("+incdir+"):
            incdirs.extend(item for item in token[8:].split("+") if item)
        elif token.startswith("+define+"):
            defines.extend(item for item in token[8:].split("+") if item)
        elif token.startswith("-f"):
            nested = token[2:]
            if not nested:
                if position == len(tokens):
                    raise FileListError(f"-f without a file in {path}")
                nested = tokens[position]
                position += 1
            sub_incdirs, sub_defines, sub_files = flatten_filelist(nested, root, parents + (full,))
            incdirs.extend(sub_incdirs)
            defines.extend(sub_defines)
            files.extend(sub_files)
        elif token.startswith(("-", "+")):
            raise FileListError(f"unsupported option {token} in {path}")
        else:
            files.append(token)
    for item in incdirs:
        if not os.path.isdir(os.path.join(root, item)):
            raise FileListError(f"include directory {item} (in {path}) not found")
    for item in files:
        if not os.path.isfile(os.path.join(root, item)):
            raise FileListError(f"source file {item} (in {path}) not found")
    return incdirs, defines, files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filelist", help="file list, relative to the tree root")
    parser.add_argument("--root", default=ROOT)
    parser.add_argument("--part", choices=("files", "incdirs", "defines"), default="files")
    parser.add_argument("--absolute", action="store_true", help="print absolute paths")
    options = parser.parse_args()
    try:
        incdirs, defines, files = flatten_filelist(options.filelist, options.root)
    except FileListError as error:
        print(f"ERROR: {error}", file=sys.stderr)
        return 1
    items = {"files": files, "incdirs": incdirs, "defines": defines}[options.part]
    for item in items:
        if options.absolute and options.part != "defines":
            item = os.path.join(os.path.abspath(options.root), item)
        print(item)
    return 0


if __name__ == "__main__":
    sys.exit(main())
