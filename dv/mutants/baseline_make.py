#!/usr/bin/env python3
# =============================================================================
# baseline_make.py : make that keeps the times of unchanged generated files
# =============================================================================
"""Stand-in for make in a planted-fault copy.

Verilator starts make through the MAKE variable of the environment once it
has written the model, and it rewrites every file it generates. Before make
runs in a folder of the copy's build, each file there that is byte for byte
the same as in the fault-free build gets that build's file time back. The
copy holds the fault-free objects with their times, so make then compiles
only the files that the fault changed, and the files that include them.

MUTANT_COPY_BUILD names the copy's build folder and MUTANT_BASELINE_BUILD
the fault-free build it was copied from. Outside the copy, or without them,
this is plain make.
"""

import filecmp
import os
import pathlib
import sys


def make_folder(arguments):
    """The folder that make will run in, after its -C options."""
    folder = pathlib.Path.cwd()
    index = 0
    while index < len(arguments):
        argument = arguments[index]
        if argument in ("-C", "--directory") and index + 1 < len(arguments):
            folder = folder / arguments[index + 1]
            index += 1
        elif argument.startswith("--directory="):
            folder = folder / argument.split("=", 1)[1]
        elif argument.startswith("-C") and len(argument) > 2:
            folder = folder / argument[2:]
        index += 1
    return folder.resolve()


def restore_times(folder, copy, baseline):
    try:
        relative = folder.relative_to(copy)
    except ValueError:
        return
    reference = baseline / relative
    if not reference.is_dir():
        return
    for path in folder.iterdir():
        old = reference / path.name
        if not path.is_file() or path.is_symlink() or not old.is_file():
            continue

        # A file equal in content but newer than its objects would recompile them.
        if filecmp.cmp(path, old, shallow=False):
            status = old.stat()
            os.utime(path, ns=(status.st_atime_ns, status.st_mtime_ns))


def main():
    arguments = sys.argv[1:]
    copy = os.environ.get("MUTANT_COPY_BUILD")
    baseline = os.environ.get("MUTANT_BASELINE_BUILD")
    if copy and baseline:
        restore_times(make_folder(arguments), pathlib.Path(copy).resolve(),
                      pathlib.Path(baseline).resolve())
    os.execvp("make", ["make", *arguments])


if __name__ == "__main__":
    main()
