#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw one-line RTL mutants into the mutant table
# ============================================================================
"""Draw lines once with shuf across the units and pick each one's fault.

The table only grows: rows already present are kept as they are, and new rows
take the next numbers. Half of the new rows come from control lines.
"""
import argparse
import os
import re
import subprocess
import sys

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=!-])>(?![>=])", "<="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\s*(?=[A-Za-z_(])", ""),
    (r"~\s*(?=[A-Za-z_(])", ""),
    (r"(?<![&|])&(?![&|=])", "|"),
    (r"(?<![&|])\|(?![&|=])", "&"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|take|kill|state|phase|busy|"
                     r"grant|credit|head|tail|empty|full|en|ok)\b|_en\b|_valid\b|_ok\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|"
                  r"parameter|typedef|function|endfunction|assert|cover|property|"
                  r"`|always|end\b|begin\b|else\b|default:)")


def mutate(text):
    body = text.split("//")[0]
    for pattern, repl in OPERATORS:
        match = re.search(pattern, body)
        if match:
            return body[:match.start()] + repl + body[match.end():] + text[len(body):]
    return None


def changed_lines(files, base):
    """Lines of each file added or changed since the git revision base, white space aside."""
    changed = {}
    for path in files:
        diff = subprocess.run(["git", "diff", "-w", "-U0", base, "--", path], capture_output=True,
                              text=True, check=True).stdout
        numbers = set()
        for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            start, count = int(match.group(1)), int(match.group(2) or 1)
            numbers.update(range(start, start + count))
        changed[path] = numbers
    return changed


def candidates(files, only=None):
    control, data = [], []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if only is not None and number not in only[path]:
                    continue
                if not text.strip() or SKIP.match(text):
                    continue
                if mutate(text) is None:
                    continue
                (control if CONTROL.search(text) else data).append((path, number))
    return control, data


def shuffled(items, seed, work):
    lines = "\n".join(f"{path}:{number}" for path, number in items) + "\n"
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, f"hk_mutant_seed_{seed}")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", f"--random-source={source}"], input=lines,
                         capture_output=True, text=True, check=True).stdout
    os.unlink(source)
    result = []
    for row in out.split():
        path, number = row.rsplit(":", 1)
        result.append((path, int(number)))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--work", default=os.path.join("build", "mutants"),
                        help="folder for the random source of shuf")
    parser.add_argument("--test", required=True, help="catching test: tb test seed")
    parser.add_argument("--map", action="append", default=[],
                        help="PREFIX=tb test seed: catching test for files whose name starts so")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [r.rstrip("\n").split("\t") for r in handle if r.strip() and not r.startswith("#")]
    taken = {(r[1], int(r[2])) for r in rows}
    only = changed_lines(args.files, args.since) if args.since else None
    control, data = candidates(args.files, only)
    control = [c for c in shuffled(control, args.seed, args.work) if c not in taken]
    data = [d for d in shuffled(data, args.seed + 1, args.work) if d not in taken]
    half = args.count // 2
    drawn = control[:args.count - half] + data[:half]
    if len(drawn) < args.count:
        sys.exit("not enough candidate lines")

    next_id = 1 + max((int(r[0]) for r in rows), default=0)
    with open(args.table, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL.\n")
            handle.write("# id\tfile\tline\tkind\told\tnew\tcatching test\n")
        for path, number in drawn:
            with open(path) as source:
                text = source.read().split("\n")[number - 1]
            kind = "control" if (path, number) in set(control) else "data"
            test = args.test
            for rule in args.map:
                prefix, catching = rule.split("=", 1)
                if os.path.basename(path).startswith(prefix):
                    test = catching
            handle.write("\t".join([str(next_id), path, str(number), kind, text.strip(),
                                    mutate(text).strip(), test]) + "\n")
            next_id += 1


if __name__ == "__main__":
    main()
