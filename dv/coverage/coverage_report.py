#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Units by module prefix, longest first
UNITS = [
    ("eu_rx_front", "front"),
    ("eu_front", "front"),
    ("eu_sincos_rom", "front"),
    ("eu_acq", "acq"),
    ("eu_sfd", "sfd"),
    ("eu_loop", "loop"),
    ("eu_pcir", "pcir"),
    ("eu_fp", "fp"),
    ("eu_sts_corr", "sts_corr"),
    ("eu_sts_aes", "sts_gen"),
    ("eu_sts_gen", "sts_gen"),
    ("eu_sts_regs", "sts_gen"),
    ("eu_relay", "relay"),
    ("eu_tsr", "tsr"),
    ("eu_div_iter", "tsr"),
    ("eu_round", "round"),
    ("eu_result_fifo", "round"),
    ("eu_tx_seq", "tx_seq"),
    ("eu_regs", "regs"),
    ("eu_", "top"),
]


class ReportError(Exception):
    pass


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return "top"


def repo_path(path, root):
    full = os.path.normpath(path if os.path.isabs(path) else os.path.join(root, path))
    return os.path.relpath(full, root)


def parse_key(key, number):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        name, sep, value = part.partition("\x02")
        if not sep:
            raise ReportError(f"line {number}: field without a value: {part!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ReportError(f"line {number}: no '{name}' field")
    return fields


def span_lines(span, first):
    # S lists the source lines of a block, for example 12-14,17
    if not span:
        return {first}
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, root):
    if not os.path.isfile(path):
        raise ReportError(f"no coverage data at {path}")
    blocks = defaultdict(int)  # (file, line, column, type, kind) -> count
    spans = {}
    covers = defaultdict(int)  # label -> count
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f"{path} line {number}: cannot parse {text[:80]!r}")
            fields = parse_key(match.group(1), number)
            count = int(match.group(2))
            kind = fields["t"]
            if kind == "user":
                covers[fields.get("o", "")] += count
            elif kind in ("line", "branch"):
                source = repo_path(fields["f"], root)
                if not source.startswith("rtl/"):
                    continue
                point = (source, int(fields["l"]), int(fields.get("n", "0")), kind, fields.get("o", ""))
                blocks[point] += count
                spans[point] = span_lines(fields.get("S", ""), int(fields["l"]))
            else:
                raise ReportError(f"{path} line {number}: unexpected point type {kind!r}")
    if not blocks:
        raise ReportError(f"{path} holds no line points of the RTL")
    return blocks, spans, covers


def read_exclusions(path, root):
    """Read the exclusions and find their lines in the sources by text.

    A row names a file, the text of the first excluded line and, for a range,
    the text of its last line. Text is compared without the indentation, and
    every line of the file with the first text starts a range."""
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if number == 1 and columns[0] == "file":
                continue
            if len(columns) != 4 or not columns[1].strip() or not columns[3].strip():
                raise ReportError(f"{path} line {number}: need file, first line, last line "
                                  f"(empty for one line) and a reason")
            source = repo_path(columns[0].strip(), root)
            first, last = columns[1].strip(), columns[2].strip()
            with open(os.path.join(root, source), encoding="utf-8") as handle:
                lines = [line.strip() for line in handle.read().splitlines()]
            spans = []
            for index, line in enumerate(lines):
                if line != first:
                    continue
                end = index
                if last:
                    end = next((later for later in range(index, len(lines)) if lines[later] == last),
                               None)
                    if end is None:
                        raise ReportError(f"{path} line {number}: no line {last!r} after "
                                          f"{source}:{index + 1}")
                spans.append((index + 1, end + 1))
            if not spans:
                raise ReportError(f"{path} line {number}: no line {first!r} in {source}")
            for low, high in spans:
                exclusions.append((source, low, high, number))
    return exclusions


def read_cover_names(path):
    names = []
    in_section = False
    with open(path, encoding="utf-8") as doc:
        lines = doc.read().splitlines()
    for index, text in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1]):
            in_section = text.strip() == "Cover points"
            continue
        if in_section:
            match = re.match(r"\s*\* - ``(c_\w+)``", text)
            if match:
                names.append(match.group(1))
    if not names:
        raise ReportError(f"{path} has no cover points in a 'Cover points' section")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    try:
        blocks, spans, covers = read_points(args.data, root)
        exclusions = read_exclusions(args.exclusions, root)
        cover_names = read_cover_names(args.cover_points)
    except (ReportError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1
    failed = False

    # EXCLUSIONS
    used = set()
    reached = set()

    def excluded(source, line):
        for rule in exclusions:
            if rule[0] == source and rule[1] <= line <= rule[2]:
                used.add(rule[3])
                return True
        return False

    # LINES AND BRANCHES PER FILE
    line_hits = defaultdict(dict)  # file -> line -> hit
    branches = defaultdict(lambda: [0, 0])
    dropped = defaultdict(int)
    for point, count in blocks.items():
        source, line, _, kind, comment = point
        if excluded(source, line):
            dropped[source] += 1
            if count > 0:
                reached.add((source, line))
            continue

        # Statement blocks give the lines, if and ternary arms and case items the branches
        if kind == "line":
            for number in spans[point]:
                if not excluded(source, number):
                    line_hits[source][number] = line_hits[source].get(number, False) or count > 0
        if kind == "branch" or comment == "case":
            branches[source][0] += count > 0
            branches[source][1] += 1

    for rule in exclusions:
        if rule[3] not in used:
            print(f"FAIL coverage: exclusion on line {rule[3]} of {args.exclusions} "
                  f"({rule[0]} {rule[1]}-{rule[2]}) matches no point")
            failed = True
            used.add(rule[3])

    # An excluded point that was hit is reachable after all
    for source, line in sorted(reached):
        print(f"FAIL coverage: excluded point {source}:{line} was hit")
        failed = True

    files = sorted(set(line_hits) | set(branches))
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source in files:
        total = units[unit_of(source)]
        total[0] += sum(line_hits[source].values())
        total[1] += len(line_hits[source])
        total[2] += branches[source][0]
        total[3] += branches[source][1]

    print(f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    design = [0, 0, 0, 0]
    for unit in sorted(units):
        total = units[unit]
        design = [a + b for a, b in zip(design, total)]
        print(f"{unit:<10} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>6.1f} "
              f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>6.1f}")
    line_figure = percent(design[0], design[1])
    branch_figure = percent(design[2], design[3])
    print(f"{'design':<10} {design[0]:>6}/{design[1]:<6} {line_figure:>6.1f} "
          f"{design[2]:>6}/{design[3]:<6} {branch_figure:>6.1f}")
    print(f"excluded points: {sum(dropped.values())} by {len({rule[3] for rule in exclusions})} rules")
    low_units = [unit for unit in sorted(units)
                 if percent(units[unit][0], units[unit][1]) < LINE_TARGET
                 or percent(units[unit][2], units[unit][3]) < BRANCH_TARGET]
    if low_units:
        print("units below 90%: " + ", ".join(low_units))

    # FILES UNDER THE TARGET
    below = []
    for source in files:
        lines = percent(sum(line_hits[source].values()), len(line_hits[source]))
        hit, total = branches[source]
        if lines < LINE_TARGET or percent(hit, total) < BRANCH_TARGET:
            below.append(f"  {source}: lines {lines:.1f}%, branches {percent(hit, total):.1f}% "
                         f"({total - hit} of {total} arms unreached)")
    if below:
        print("files below 90%:")
        print("\n".join(below))

    # COVER POINTS
    missing = [name for name in cover_names if covers.get(name, 0) == 0]
    print(f"cover points: {len(cover_names) - len(missing)} of {len(cover_names)} hit")
    for name in missing:
        state = "never hit" if name in covers else "not in the data"
        print(f"FAIL coverage: cover point {name} {state}")
    failed |= bool(missing)

    if line_figure < LINE_TARGET:
        print(f"FAIL coverage: lines {line_figure:.1f}% below {LINE_TARGET:.0f}%")
        failed = True
    if branch_figure < BRANCH_TARGET:
        print(f"FAIL coverage: branches {branch_figure:.1f}% below {BRANCH_TARGET:.0f}%")
        failed = True
    print("FAIL coverage" if failed else "PASS coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
