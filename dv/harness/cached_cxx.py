#!/usr/bin/env python3
"""Run a compile-and-link command one source at a time, each through the object cache."""
import os
import pathlib
import shutil
import subprocess
import sys

SOURCE_SUFFIXES = (".cpp", ".cc", ".c")
LINK_SUFFIXES = (".a", ".o", ".so")


def link_only(arg):
    return arg.endswith(LINK_SUFFIXES) or arg.startswith(("-l", "-L", "-Wl,"))


def main():
    command = sys.argv[1:]
    if "-o" not in command or command.index("-o") + 1 >= len(command):
        print("cached_cxx: the command needs -o OUTPUT", file=sys.stderr)
        return 2
    output = pathlib.Path(command[command.index("-o") + 1])
    compiler, args = command[0], command[1:]
    sources = [arg for arg in args if arg.endswith(SOURCE_SUFFIXES) and not arg.startswith("-")]

    # COMPILE FLAGS
    flags = []
    skip = False
    for arg in args:
        if skip:
            skip = False
        elif arg == "-o":
            skip = True
        elif arg not in sources and not link_only(arg):
            flags.append(arg)

    # ONE OBJECT PER SOURCE
    cache = os.environ.get("OBJCACHE", "")
    prefix = [cache] if cache and shutil.which(cache) else []
    folder = output.parent / (output.name + ".objs")
    folder.mkdir(parents=True, exist_ok=True)
    objects = {}
    for source in sources:
        name = source.strip("/").replace("/", "_").replace(".", "_") + ".o"
        objects[source] = str(folder / name)
        result = subprocess.run(prefix + [compiler] + flags + ["-c", source, "-o", objects[source]])
        if result.returncode != 0:
            return result.returncode

    # LINK
    link = [compiler] + [objects.get(arg, arg) for arg in args]
    return subprocess.run(link).returncode


if __name__ == "__main__":
    sys.exit(main())
