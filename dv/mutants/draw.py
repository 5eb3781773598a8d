#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

CONTROL_HINT = re.compile(
    r"\b(if|case)\b|state|valid|ready|busy|done|start|enable|flag|==|!=|&&|\|\|")
COMMENT = re.compile(r"^\s*(//|/\*|\*)")
SKIP = re.compile(r"^\s*(module|endmodule|import|input|output|localparam|parameter|typedef|"
                  r"logic|function|endfunction|end|begin|else\s*begin|default|endcase|"
                  r"always_ff|always_comb|assign\s+\w+\s*=\s*\w+\s*;|`)")

# Fixed operator list, tried in this order on a drawn line.
CONTROL_OPS = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (">=", ">"),
               (" < ", " <= "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), ("!", "")]
DATA_OPS = [(" + ", " - "), (" - ", " + "), (">>>", ">>"), (" >> ", " << "), (" & ", " | "),
            (" | ", " & "), (" ^ ", " & "), ("~", ""), ("+ 1", "+ 2")]


def candidates(files, kind):
    ops = CONTROL_OPS if kind == "control" else DATA_OPS
    found = []
    for path in files:
        for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            if COMMENT.match(text) or SKIP.match(text) or not text.strip():
                continue
            is_control = bool(CONTROL_HINT.search(text))
            if is_control != (kind == "control"):
                continue
            code = text.split("//")[0]
            if any(old in code and not (old == "!" and "!=" in code) for old, _ in ops):
                found.append(f"{path}\t{number}")
    return found


def shuffle(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    source_file = pathlib.Path("/tmp/eu_mutant_seed")
    source_file.write_bytes(source)
    drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_file}"],
                           input="\n".join(lines) + "\n", capture_output=True, text=True,
                           check=True).stdout
    return [line for line in drawn.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", default="eucryptite")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines()
    next_id = len(rows)
    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        ops = CONTROL_OPS if kind == "control" else DATA_OPS
        for entry in shuffle(candidates(args.files, kind), count, f"{args.seed}-{args.unit}-{kind}"):
            path, number = entry.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            code = text.split("//")[0]
            old, new = next((o, n) for o, n in ops if o in code and not (o == "!" and "!=" in code))
            mutated = code.replace(old, new, 1) + text[len(code):]
            added.append("\t".join([f"M{next_id:02d}", args.unit, kind, path, number,
                                    text.strip(), mutated.strip(), args.test, "", ""]))
            next_id += 1
    table.write_text("\n".join(rows + added) + "\n")
    print("\n".join(added))


if __name__ == "__main__":
    main()
