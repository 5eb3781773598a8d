#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that must catch it."""
import argparse
import concurrent.futures
import contextlib
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import threading

COPY_DIRS = ["rtl", "dv", "sw", "syn", "doc", "Makefile"]

# A kill needs a failing case that is not a known issue, a failing assertion or
# the cycle watchdog, not just a nonzero exit.
KILL_SIGN = re.compile(r"^(.*: FAIL \S+ is not a known issue|.*Assertion failed|.*watchdog)",
                       re.MULTILINE | re.IGNORECASE)
# A program that check_cases stops at its first failing case is killed with its
# own process group, and its parent with it, so nothing reaps it but the next
# subreaper up. Every command therefore runs under this small parent, which is
# a subreaper and waits for every process left to it, so that their CPU time
# reaches the runner.
REAPER = """
import ctypes, os, subprocess, sys
ctypes.CDLL(None).prctl(36, 1, 0, 0, 0)
command = subprocess.Popen(sys.argv[1:])
status = command.wait()
while True:
    try:
        os.wait()
    except ChildProcessError:
        break
sys.exit(status if status >= 0 else 128 - status)
"""
SPLIT = "--output-groups 0 --output-split 3000 --output-split-cfuncs 3000"
STOPPED = re.compile(r"^stopped at the first failing case (\S+)", re.MULTILINE)


def apply(copy, row):
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def prove_equivalent(root, copy, row, timeout):
    """Prove the mutated module equal to the original with eqy, for a row marked eqy."""
    top = pathlib.Path(row["file"]).stem
    shared = " ".join([str(root / "rtl/eu_pkg.sv")] +
                      sorted(str(path) for path in (root / "rtl").glob("eu_*_if.sv")))
    sections = []
    for name, source in (("gold", root / row["file"]), ("gate", copy / row["file"])):
        sections.append(f"[{name}]\nread_slang {shared} {source} -y {root / 'rtl'} --top {top} "
                        f"--allow-toplevel-iface-ports\nprep -top {top}\nflatten\n")
    sections.append("[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    config = copy / "equivalence.eqy"
    config.write_text("\n".join(sections))
    try:
        result = subprocess.run(["eqy", "-f", str(config), "-d", str(copy / "eqy")],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    (copy / "eqy.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def copy_tree(root, copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPY_DIRS:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)


def make_command(root, copy, flags, jobs=1):
    """Make in the copy, with the given flags or else small Verilated files of their own."""
    if not flags:
        verilator = os.environ.get("VERILATOR", "verilator")
        flags = f"VERILATOR='{verilator} {SPLIT}'"
    # A build folder at the same depth in the copy, so that the cache, which
    # reads paths relative to the tree, serves the copy as it served the tree
    args = shlex.split(flags.replace(str(root), str(copy)))
    folder = next((arg.split("=", 1)[1] for arg in args if arg.startswith("BUILD=")), "build")
    folder = folder if os.path.isabs(folder) else str(copy / folder)
    return ["make", "-C", str(copy), f"-j{jobs}"] + args + [f"BUILD={folder}"]


def build_target(test):
    return test.replace("test-", "build-", 1)


def program_of(command):
    """The program of one test command, past a leading timeout."""
    words = shlex.split(command)
    if len(words) > 2 and words[0] == "timeout":
        words = words[2:]
    return words[0] if words else ""


def test_steps(make, test, env):
    """Split a test into its commands, each with the make target that builds its program.

    A test whose commands run more than one program that make builds as a file
    of its own is returned as one check per command, in the test's order, so
    that a row builds a program only when its test reaches it. Every other test
    is one step of its whole build target."""
    whole = [(build_target(test), None)]
    dry = subprocess.run(make + ["-n", "-o", build_target(test), test], capture_output=True,
                         text=True, env=env)
    lines = [line for line in dry.stdout.replace("\\\n", " ").splitlines()
             if line.startswith("python3 dv/check_cases.py ")]
    if dry.returncode != 0 or len(lines) != 1:
        return whole
    words = shlex.split(lines[0])
    options = dict(zip(words[2::2], words[3::2]))
    commands = [value for option, value in zip(words[2::2], words[3::2]) if option == "--run"]
    programs = [program_of(command) for command in commands]
    if len(set(programs)) < 2 or options.get("--test") != test:
        return whole
    for program in set(programs):
        dry = subprocess.run(make + ["-n", "-B", program], capture_output=True, text=True, env=env)
        if dry.returncode != 0 or "Nothing to be done" in dry.stdout:
            return whole
    check = ["python3", "dv/check_cases.py", "--list", options["--list"], "--test", test]
    return [(program, check + ["--run", command]) for program, command in zip(programs, commands)]


def first_failing_case(log):
    match = STOPPED.search(log)
    if not match:
        return ""
    name = match.group(1)
    return name.split(".", 1)[1] if "." in name else name


def run(command, env, timeout, spent, cwd=None):
    """Run a command and return its exit code and output, adding its CPU seconds to spent."""
    with tempfile.TemporaryFile("w+") as output:
        process = subprocess.Popen([sys.executable, "-c", REAPER] + command, stdout=output, stderr=subprocess.STDOUT, text=True,
                                   env=env, cwd=cwd, start_new_session=True)
        expired = []

        def stop():
            expired.append(True)
            with contextlib.suppress(ProcessLookupError):
                os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        spent.append(usage.ru_utime + usage.ru_stime)
        output.seek(0)
        log = output.read()
    if expired:
        raise subprocess.TimeoutExpired(command, timeout)
    return process.returncode, log


class BuildError(Exception):
    pass


def run_test(make, row, env, case, timeout, spent, copy, check=None):
    """Run the row's test, or one check of it, or its one named case, and return whether it
    killed the row, with the log."""
    env = dict(env, EU_FIRST_FAILURE="1")
    if case:
        env["EU_CASE"] = case

    # The programs are built by then, so make must not build a phony target again.
    command = check or make + ["-o", build_target(row["test"]), row["test"]]
    returncode, log = run(command, env, timeout, spent, copy)
    return returncode != 0 and bool(KILL_SIGN.search(log)), returncode, log


def run_row(root, build, row, proved, flags, timeout, find_case):
    """Run one mutant and return whether it was killed or proved, with its report line."""
    copy = build / row["id"]
    copy_tree(root, copy)
    if not apply(copy, row):
        return False, f"{row['id']} FAIL line {row['file']}:{row['line']} no longer holds the old text", ""
    if proved:
        if prove_equivalent(root, copy, row, timeout):
            return True, f"{row['id']} proved equivalent by eqy", ""
        return False, f"{row['id']} FAIL eqy did not prove it equivalent (see {copy}/eqy)", ""
    make = make_command(root, copy, flags)

    # Every copy compiles through one object cache
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(build / "ccache"))
    built, tested = [], []
    ready = set()

    def build_once(target):
        if target not in ready:
            returncode, log = run(make + [target], env, timeout, built)
            if returncode != 0:
                raise BuildError(log)
            ready.add(target)

    try:
        # The named case first, one program after the other in the order of
        # the test. When it no longer kills the row, as after a change to the
        # test, the whole test decides.
        case = "" if find_case else row.get("case", "")
        killed, returncode, log = False, 0, ""
        for target, check in test_steps(make, row["test"], env) if case else []:
            build_once(target)
            killed, returncode, log = run_test(make, row, env, case, timeout, tested, copy, check)
            if killed:
                break
        whole = not killed
        if whole:
            build_once(build_target(row["test"]))
            killed, returncode, log = run_test(make, row, env, "", timeout, tested, copy)
        found = ""
        if killed and find_case:
            found = first_failing_case(log)
            if found and not run_test(make, row, env, found, timeout, tested, copy)[0]:
                found = ""
    except BuildError as error:
        (copy / "run.log").write_text(str(error))
        return False, f"{row['id']} FAIL build error, not a kill (see {copy}/run.log)", ""
    except subprocess.TimeoutExpired:
        return False, f"{row['id']} FAIL wall-clock time-out, not a kill", ""
    (copy / "run.log").write_text(log)
    cpu = f"({sum(built):.0f} s to build, {sum(tested):.0f} s to test, CPU)"
    if returncode == 0:
        return False, f"{row['id']} SURVIVED {row['unit']} {row['file']}:{row['line']} {cpu}", ""
    if not killed:
        return False, f"{row['id']} FAIL the test stopped without a failing case (see {copy}/run.log)", ""
    shutil.rmtree(copy / "build", ignore_errors=True)
    if find_case:
        return True, f"{row['id']} killed by {row['test']} case {found or '-'} {cpu}", found
    if case and whole:
        return True, f"{row['id']} killed by {row['test']}, not by its case {case} {cpu}", ""
    return True, f"{row['id']} killed by {row['test']}" + (f" case {case}" if case else "") + f" {cpu}", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=2700)
    parser.add_argument("--only", default="", help="comma-separated ids, all rows when empty")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("--make-flags", default="", help="variables for make in the copies")
    parser.add_argument("--cache-filled", action="store_true",
                        help="the coverage build has filled the object cache, so the unchanged "
                        "tree is not built again")
    parser.add_argument("--find-cases", action="store_true",
                        help="run the whole tests and write the first killing case of each row")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    text = pathlib.Path(args.table).read_text().splitlines()
    header = text[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in text[1:] if line.strip()]
    if any(len(line.split("\t")) != len(header) for line in text[1:] if line.strip()):
        print("mutants: a table row has the wrong number of columns")
        return 1
    if not rows:
        print("mutants: table has no rows")
        return 0

    proved = [row for row in rows if row.get("waiver", "").startswith("eqy")]
    waived = [row for row in rows if row.get("waiver") and row not in proved]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived, at most two are allowed")
        return 1
    for row in waived:
        print(f"{row['id']} waived, {row['waiver']}")
    rows = [row for row in rows if not row.get("waiver") or row in proved]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]

    build = pathlib.Path(args.build).resolve()
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(build / "ccache"))
    tests = list(dict.fromkeys(row["test"] for row in rows if row not in proved))

    # A row needs the eu_top model when the first program of its test does.
    make = make_command(root, root, args.make_flags)
    top_model = {}
    for test in tests:
        first = test_steps(make, test, env)[0][0]
        dry = subprocess.run(make + ["-n", "-B", first], capture_output=True, text=True, env=env)
        top_model[test] = "--top-module eu_top" in dry.stdout
    tests.sort(key=lambda test: not top_model[test])

    # Without the coverage build before it, the unchanged tree is built first,
    # every test at once, to fill the object cache for the copies.
    if not args.cache_filled:
        base = build / "base"
        copy_tree(root, base)
        spent = []
        returncode, log = run(make_command(root, base, args.make_flags, max(1, args.jobs)) +
                              [build_target(test) for test in tests], env, 3600, spent)
        (base / "build.log").write_text(log)
        if returncode != 0:
            print(f"mutants: FAIL the unchanged tree does not build (see {base}/build.log)")
            return 1
        print(f"mutants: unchanged tree built with {spent[0]:.0f} s of CPU time", flush=True)

    # The rows of the top-level model take longest, so they start first.
    rows.sort(key=lambda row: (row in proved, not top_model.get(row["test"], False)))

    def mutate(row):
        return run_row(root, build, row, row in proved, args.make_flags, args.timeout, args.find_cases)

    failures = 0
    found = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, (killed, message, case) in zip(rows, pool.map(mutate, rows)):
            print(message, flush=True)
            failures += 0 if killed else 1
            if args.find_cases and killed and row not in proved:
                found[row["id"]] = case

    # The cases found go into the table, in the column named case.
    if args.find_cases:
        column = header.index("case")
        lines = [text[0]]
        for line in text[1:]:
            fields = line.split("\t")
            if fields and fields[0] in found:
                fields[column] = found[fields[0]]
            lines.append("\t".join(fields))
        pathlib.Path(args.table).write_text("\n".join(lines) + "\n")
    print(f"mutants: {len(rows) - failures} of {len(rows)} killed or proved equivalent, "
          f"{len(waived)} waived")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
