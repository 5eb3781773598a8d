#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    sys.exit(f"pnr_check: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def unit_figures(text, path):
    figures = {}
    for line in text.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("setup", "hold") and len(fields) == 3 and fields[1] in CORNERS:
            figures[(fields[0], fields[1])] = float(fields[2])
        elif fields[0] == "tree" and len(fields) == 4 and fields[1] in CORNERS:
            figures[("tree", fields[1])] = (float(fields[2]), float(fields[3]))
        elif fields[0] in ("nets", "unrouted") and len(fields) == 2:
            figures[fields[0]] = int(fields[1])
        else:
            fail(f"unparsed line in {path}: {line}")
    wanted = [(check, corner) for check in ("setup", "hold", "tree") for corner in CORNERS]
    missing = [key for key in wanted + ["nets", "unrouted"] if key not in figures]
    if missing:
        fail(f"{path} has no {missing}")
    return figures


def router_violations(log_text, log_path, drc_path):
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        fail(f"no violation count from the detailed router in {log_path}")
    violations = int(counts[-1])

    # The router writes its marker list only when something is left.
    if drc_path.is_file():
        markers = len(re.findall(r"^\s*violation type:", drc_path.read_text(), re.MULTILINE))
        if markers != violations:
            fail(f"{drc_path} lists {markers} violations, the router log {violations}")
    return violations


def worst_path(paths_text, check, corner):
    delay = "max" if check == "setup" else "min"
    for block in paths_text.split("Startpoint: ")[1:]:
        if f"Path Type: {delay}\n" in block and f"Corner: {corner}\n" in block:
            start = block.split()[0]
            end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
            return f"{start} to {end.group(1) if end else '?'}"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="WORK_HOME of the flow run")
    parser.add_argument("--unit", required=True)
    args = parser.parse_args()

    reports = args.work / "reports" / "asap7" / args.unit / "base"
    logs = args.work / "logs" / "asap7" / args.unit / "base"
    check_path = reports / "6_unit_check.rpt"
    log_path = logs / "5_2_route.log"

    figures = unit_figures(read(check_path), check_path)
    violations = router_violations(read(log_path), log_path, reports / "5_route_drc.rpt")

    results = [
        ("routed nets", f"{figures['nets'] - figures['unrouted']} of {figures['nets']}",
         figures["unrouted"] == 0 and figures["nets"] > 0),
        ("router DRC violations", str(violations), violations == 0),
    ]
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures[(check, corner)]
            results.append((f"{check} slack {corner} (ps)", f"{slack:.1f}", slack >= 0))

    for name, value, passed in results:
        print(f"{'PASS' if passed else 'FAIL'} {args.unit} {name}: {value}")
    for corner in CORNERS:
        earliest, latest = figures[("tree", corner)]
        print(f"  clock tree {corner}: {earliest:.1f} to {latest:.1f} ps")

    # Failing slack names its worst path from the report of the final stage.
    paths_path = reports / "6_unit_paths.rpt"
    paths_text = paths_path.read_text() if paths_path.is_file() else ""
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if figures[(check, corner)] < 0:
                path = worst_path(paths_text, check, corner)
                print(f"  worst {check} path {corner}: {path or f'not found in {paths_path}'}")
    return 0 if all(passed for _, _, passed in results) else 1


if __name__ == "__main__":
    sys.exit(main())
