#!/usr/bin/env python3
"""Run test programs, read their PASS/FAIL lines and hold them against the known-issues list."""
import argparse
import os
import re
import resource
import shlex
import signal
import subprocess
import sys

CASE_LINE = re.compile(r"^(PASS|FAIL):?\s+([\w.\-/]+)")


def known_failures(path, test):
    cases = {}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 4 and fields[0] == "test" and fields[1] == test:
                cases[fields[2]] = fields[3]
    return cases


def run_command(command, known, first_failure, wanted):
    """Run one test command and return its exit code and output.

    With first_failure set, the command is stopped at its first failing case
    that is not a known issue."""
    if not first_failure:
        result = subprocess.run(command, shell=True, text=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT)
        return result.returncode, result.stdout
    # Line buffering, so that a case line arrives when it is printed
    process = subprocess.Popen(["stdbuf", "-oL", "-eL", "bash", "-c", command], text=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    lines = []
    for line in process.stdout:
        lines.append(line)
        match = CASE_LINE.match(line.strip())
        if match and match.group(1) == "FAIL" and match.group(2) not in known and wanted(match.group(2)):
            os.killpg(process.pid, signal.SIGKILL)
            lines.append(f"stopped at the first failing case {match.group(2)}\n")
            break
    process.stdout.close()
    return process.wait(), "".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--run", action="append", required=True, help="one test command")
    parser.add_argument("--part", action="store_true",
                        help="the commands are only part of the test, so a listed case may not run")
    args = parser.parse_args()

    # The mutant runner sets these, because one failing case is a kill.
    first_failure = os.environ.get("EU_FIRST_FAILURE") == "1"
    only = os.environ.get("EU_CASE", "")

    # One case alone is handed to every command with --case, and the lines of
    # other cases, such as a program's complaint that it has no such case,
    # are not counted. The case must then have run somewhere.
    def wanted(case):
        return not only or case == only or case.endswith("." + only)

    known = known_failures(args.list, args.test)
    passed, failed = set(), set()
    problems = []
    for command in args.run:
        if only:
            command += f" --case {shlex.quote(only)}"
        returncode, output = run_command(command, known, first_failure, wanted)
        sys.stdout.write(output)
        seen = 0
        failing = 0
        for line in output.splitlines():
            match = CASE_LINE.match(line.strip())
            if match and wanted(match.group(2)):
                seen += 1
                failing += match.group(1) == "FAIL"
                (passed if match.group(1) == "PASS" else failed).add(match.group(2))
        if seen == 0 and not only:
            problems.append(f"no PASS or FAIL line from: {command}")
        if returncode != 0 and not failing:
            problems.append(f"exit code {returncode} with no failing case from: {command}")
            # A failing assertion is enough for the mutant runner. With one
            # named case, a program that lacks it also exits nonzero, so the
            # next program must still run.
            if first_failure and not only:
                break
        if first_failure and failed - set(known):
            break
    if only and not passed | failed:
        problems.append(f"case {only} did not run")

    for case in sorted(failed - set(known)):
        problems.append(f"FAIL {case} is not a known issue")
    for case in sorted(set(known) - failed):
        if only:
            break
        if case in passed:
            problems.append(f"XPASS {case} passes but is listed as a known issue; take it off the list")
        elif not args.part:
            problems.append(f"listed case {case} did not run")
    for case in sorted(failed & set(known)):
        print(f"KNOWN {case}: {known[case]}")

    for problem in problems:
        print(f"{args.test}: {problem}")
    print(f"{args.test}: {len(passed - failed)} passed, {len(failed & set(known))} known issues, "
          f"{len(problems)} problems")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{args.test}: {usage.ru_utime + usage.ru_stime:.1f} s of CPU time")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
