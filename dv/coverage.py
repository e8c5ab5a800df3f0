#!/usr/bin/env python3
# ============================================================================
# coverage.py  Merge and check line, branch and cover-point coverage
# ============================================================================
"""Merge the coverage data of the listed Verilator runs for each build with
verilator_coverage, and check the line, branch and cover-point figures."""

import argparse
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BUILDS = ("fm32", "lp64")
RESULT_RE = re.compile(r"^(PASS |KNOWN|FAIL )\s*(\w):(\S+?)/(\S+?)/(\d+)")
TARGET_WORDS = ("PASS", "MISS", "INFO", "FAIL")


class CoverageError(Exception):
    pass


# ---- Test list and results ---------------------------------------------------------
def build_of(tb):
    return "lp64" if tb.endswith("64") else "fm32"


def verilator_runs(list_path):
    runs = []
    with open(list_path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            if len(words) < 3 or not words[2].isdigit():
                raise CoverageError(f"{list_path}:{number}: unparsed test line: {text}")
            sims = "v"
            if len(words) > 3 and words[3] != "known:":
                sims = words[3]
            if "v" in sims:
                runs.append((words[0], words[1], words[2]))
    return runs


def verdicts(results_dir):
    found = {}
    if not os.path.isdir(results_dir):
        raise CoverageError(f"no test results in {results_dir}")
    for name in os.listdir(results_dir):
        with open(os.path.join(results_dir, name)) as f:
            first = f.readline()
        match = RESULT_RE.match(first)
        if not match:
            raise CoverageError(f"unparsed result line in {results_dir}/{name}: {first.strip()}")
        word, sim, tb, test, seed = match.groups()
        if sim == "v":
            found[(tb, test, seed)] = word.strip()
    return found


# A TARGET line may print PASS only in a run that passes as a whole
def target_failures(results_dir):
    failures = []
    for name in sorted(os.listdir(results_dir)):
        with open(os.path.join(results_dir, name)) as f:
            first = f.readline()
            rest = f.read().splitlines()
        match = RESULT_RE.match(first)
        if not match:
            raise CoverageError(f"unparsed result line in {results_dir}/{name}: {first.strip()}")
        word, sim, tb, test, seed = match.groups()
        for text in rest:
            words = text.split()
            if not words or words[0] != "TARGET":
                continue
            if len(words) != 5 or words[4] not in TARGET_WORDS:
                raise CoverageError(f"unparsed target line in {results_dir}/{name}: {text.strip()}")
            if words[4] == "PASS" and word.strip() != "PASS":
                failures.append(f"{sim}:{tb}/{test}/{seed}: {words[1]} printed PASS in a run "
                                f"that ended {word.strip()}")
    return failures


# ---- Waivers -----------------------------------------------------------------------------
def read_waivers(path):
    waivers = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 3)
            if len(words) < 4 or words[0] not in BUILDS + ("all",) or \
                    words[1] not in ("line", "branch", "cover"):
                raise CoverageError(f"{path}:{number}: unparsed waiver: {text}")
            where = words[2]
            if words[1] == "cover":
                span = None
            else:
                match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", where)
                if not match:
                    raise CoverageError(f"{path}:{number}: unparsed location: {where}")
                first = int(match.group(2))
                span = (match.group(1), first, int(match.group(3) or first))
            waivers.append({"build": words[0], "kind": words[1], "where": where, "span": span,
                            "reason": words[3], "used": 0, "number": number})
    return waivers


def waived(waivers, build, kind, file, line=None, point=None):
    for w in waivers:
        if w["build"] not in (build, "all") or w["kind"] != kind:
            continue
        if kind == "cover" and w["where"] == point:
            w["used"] += 1
            return w
        if kind != "cover" and w["span"][0] == file and w["span"][1] <= line <= w["span"][2]:
            w["used"] += 1
            return w
    return None


# ---- Coverage data -------------------------------------------------------------------------
def design_file(path):
    path = os.path.normpath(path)
    return path.startswith("rtl/") and not path.startswith(("rtl/chk/", "rtl/sim/"))


def read_points(path):
    points = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed coverage line")
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            if keys.get("t") not in ("line", "branch", "user") or "f" not in keys:
                raise CoverageError(f"{path}:{number}: unknown coverage point {keys}")
            points.append((keys, int(match.group(2))))
    return points


def read_info(path):
    lines = {}
    file = None
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if text.startswith("SF:"):
                file = os.path.normpath(text[3:])
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                key = (file, int(line))
                lines[key] = max(lines.get(key, 0), int(count))
            elif text == "end_of_record":
                file = None
            elif not (text.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN"))
                      or text == ""):
                raise CoverageError(f"{path}:{number}: unparsed info line: {text}")
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ---- One build ------------------------------------------------------------------------------
def check_build(build, files, out, waivers, report):
    merged = os.path.join(out, f"{build}.dat")
    info = os.path.join(out, f"{build}.info")
    annotate = os.path.join(out, f"annotate_{build}")
    for command in (["verilator_coverage", "--write", merged] + files,
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise CoverageError(f"{' '.join(command[:2])} failed: {result.stderr.strip()}")

    # Lines from the info file, branches and cover points from the merged data
    units = {}
    for (file, line), count in read_info(info).items():
        if not design_file(file) or waived(waivers, build, "line", file, line):
            continue
        unit = units.setdefault(file, [0, 0, {}])
        unit[0] += 1
        unit[1] += count > 0
    covers = {}
    for keys, count in read_points(merged):
        file = os.path.normpath(keys["f"])
        line = int(keys.get("l", "0"))
        if keys["t"] == "user":
            name = f"{keys['page'].split('/', 1)[-1]}.{keys.get('o', 'line' + str(line))}"
            covers[name] = covers.get(name, 0) + count
            continue
        if not design_file(file):
            continue
        if keys["t"] == "line" and keys.get("o") != "case":
            continue
        if waived(waivers, build, "branch", file, line):
            continue
        unit = units.setdefault(file, [0, 0, {}])
        point = (line, keys.get("n"), keys.get("o"))
        unit[2][point] = max(unit[2].get(point, 0), count)

    line_total = sum(u[0] for u in units.values())
    line_hit = sum(u[1] for u in units.values())
    branch_total = sum(len(u[2]) for u in units.values())
    branch_hit = sum(sum(c > 0 for c in u[2].values()) for u in units.values())
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)

    report.append(f"BUILD {build} runs={len(files)} lines={line_hit}/{line_total} "
                  f"({line_pct:.1f}%) branches={branch_hit}/{branch_total} ({branch_pct:.1f}%)")
    for file in sorted(units):
        total, hit, branches = units[file]
        bhit = sum(c > 0 for c in branches.values())
        report.append(f"UNIT {build} {file} lines={hit}/{total} ({percent(hit, total):.1f}%) "
                      f"branches={bhit}/{len(branches)} ({percent(bhit, len(branches)):.1f}%)")

    failures = []
    if line_pct < LINE_TARGET:
        failures.append(f"{build}: line coverage {line_pct:.1f}% is below {LINE_TARGET}%")
    if branch_pct < BRANCH_TARGET:
        failures.append(f"{build}: branch coverage {branch_pct:.1f}% is below {BRANCH_TARGET}%")
    if not covers:
        failures.append(f"{build}: the data hold no cover points")
    for name in sorted(covers):
        count = covers[name]
        waiver = waived(waivers, build, "cover", None, point=name)
        state = "hit" if count else ("waived" if waiver else "MISSED")
        report.append(f"COVER {build} {name} {count} {state}")
        if not count and not waiver:
            failures.append(f"{build}: cover point {name} was never hit")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True)
    parser.add_argument("--runs", required=True, action="append",
                        help="folder of test runs, given once or more")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    failures = []
    report = []
    try:
        waivers = read_waivers(args.waivers)
        results = {}
        for runs in args.runs:
            for key, verdict in verdicts(os.path.join(runs, "results")).items():
                results[key] = (verdict, runs)
            failures += target_failures(os.path.join(runs, "results"))
        files = {build: [] for build in BUILDS}
        for tb, test, seed in verilator_runs(args.list):
            name = f"{tb}/{test}/{seed}"
            verdict, runs = results.get((tb, test, seed), (None, ""))
            data = os.path.join(runs, "cov", f"{tb}_{test}_{seed}.dat")
            present = os.path.isfile(data) and os.path.getsize(data) > 0
            if verdict is None:
                failures.append(f"{name}: the test has no result")
            elif present:
                files[build_of(tb)].append(data)
            elif verdict == "KNOWN":
                report.append(f"NODATA {name}: failed as a listed known issue, so it wrote no data")
            else:
                failures.append(f"{name}: {verdict.lower()}ed run wrote no coverage data")
        for build in BUILDS:
            if not files[build]:
                failures.append(f"{build}: no coverage data")
                continue
            failures += check_build(build, files[build], args.out, waivers, report)
        for w in waivers:
            if not w["used"]:
                failures.append(f"waiver on line {w['number']} matches nothing: {w['where']}")
            else:
                report.append(f"WAIVER {w['build']} {w['kind']} {w['where']} points={w['used']}")
    except (CoverageError, OSError, ValueError) as error:
        failures.append(str(error))

    with open(os.path.join(args.out, "report.txt"), "w") as f:
        f.write("\n".join(report + ["FAIL " + text for text in failures]) + "\n")
    for text in report:
        if not text.startswith(("UNIT", "COVER")) or "MISSED" in text:
            print(text)
    for text in failures:
        print("FAIL", text)
    print(f"coverage: {'failed' if failures else 'passed'}, report {args.out}/report.txt")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
