#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that must catch it."""
import argparse
import concurrent.futures
import itertools
import os
import pathlib
import re
import shutil
import subprocess
import sys

COPY_DIRS = ["rtl", "dv", "sw", "syn", "doc", "Makefile"]

# A kill needs a failing case that is not a known issue, a failing assertion or
# the cycle watchdog, not just a nonzero exit.
KILL_SIGN = re.compile(r"^(.*: FAIL \S+ is not a known issue|.*Assertion failed|.*watchdog)",
                       re.MULTILINE | re.IGNORECASE)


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


def run_row(root, build, row, proved, timeout):
    """Run one mutant and return whether it was killed or proved, with its report line."""
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPY_DIRS:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)
    if not apply(copy, row):
        return False, f"{row['id']} FAIL line {row['file']}:{row['line']} no longer holds the old text"
    if proved:
        if prove_equivalent(root, copy, row, timeout):
            return True, f"{row['id']} proved equivalent by eqy"
        return False, f"{row['id']} FAIL eqy did not prove it equivalent (see {copy}/eqy)"
    # Separate Verilated files, so that the cache serves every file the fault leaves alone
    verilator = os.environ.get("VERILATOR", "verilator")
    make = ["make", "-C", str(copy), f"BUILD={copy}/build", f"VERILATOR={verilator} --output-groups 0"]
    build_target = row["test"].replace("test-", "build-", 1)

    # Every copy compiles through one object cache
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(build / "ccache"))
    try:
        built = subprocess.run(make + [build_target], capture_output=True, text=True,
                               timeout=timeout, env=env)
        if built.returncode != 0:
            (copy / "run.log").write_text(built.stdout + built.stderr)
            return False, f"{row['id']} FAIL build error, not a kill (see {copy}/run.log)"
        result = subprocess.run(make + [row["test"]], capture_output=True, text=True,
                                timeout=timeout, env=dict(env, EU_FIRST_FAILURE="1"))
    except subprocess.TimeoutExpired:
        return False, f"{row['id']} FAIL wall-clock time-out, not a kill"
    log = result.stdout + result.stderr
    (copy / "run.log").write_text(log)
    if result.returncode == 0:
        return False, f"{row['id']} SURVIVED {row['unit']} {row['file']}:{row['line']}"
    if not KILL_SIGN.search(log):
        return False, f"{row['id']} FAIL the test stopped without a failing case (see {copy}/run.log)"
    shutil.rmtree(copy / "build", ignore_errors=True)
    return True, f"{row['id']} killed by {row['test']}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated ids, all rows when empty")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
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

    # The first row of every test runs alone and fills the object cache, so
    # that the copies running at once after it do not compile the same files.
    build = pathlib.Path(args.build).resolve()
    first = {}
    for row in rows:
        if row not in proved:
            first.setdefault(row["test"], row)
    warm = list(first.values())
    rest = [row for row in rows if row not in warm]

    def run(row):
        return run_row(root, build, row, row in proved, args.timeout)

    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:

        def after_warm():
            yield from pool.map(run, rest)

        for killed, message in itertools.chain(map(run, warm), after_warm()):
            print(message, flush=True)
            failures += 0 if killed else 1
    print(f"mutants: {len(rows) - failures} of {len(rows)} killed or proved equivalent, "
          f"{len(waived)} waived")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
