#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy and run its catching test
# ============================================================================
"""Every row of the table is a deliberate test bug. A mutant is killed when its
catching test fails (an assertion, a model error or the cycle watchdog). A
row whose test is 'equiv TOP' or 'prove TOP' is instead proved equal to the
original unit TOP from reset, and a row whose test is 'formal TASK' is killed
when a property of that proof fails on the copy. A mutant that does not
build, whose old text is no longer on its line, whose test runs out of
wall-clock time, or whose proof gives no answer, is reported as such and
fails the run."""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "Makefile", "tools", "model", "sw"]
PROOFS = ("equiv", "prove", "formal")

# A mutant build is run once, so it is compiled for speed of building. Every
# build compiles through one compiler cache, which the unmutated testbenches
# fill first, so a mutant recompiles only the generated files that its line
# changes. Verilator's gate optimization took over half of the time of
# converting tb_top, and the runs measured without it were as fast.
BUILD_ENV = {"VERILATOR_OPT": "-O1 -fno-gate", "CXX_OPT": "-O0"}


def build_env(out, jobs):
    return dict(os.environ, JOBS=str(jobs), CCACHE_DIR=os.path.abspath(os.path.join(out, "ccache")),
                **BUILD_ENV)


def make_copy(work, repo):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY:
        src = os.path.join(repo, item)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(work, item))
        elif os.path.exists(src):
            shutil.copy(src, work)


def squeeze(text):
    return " ".join(text.split())


def find_line(lines, number, old):
    """The drawn line, or where the same text now stands nearest to it.
    Formatting may realign a line, so spaces do not count."""
    old = squeeze(old)
    if number <= len(lines) and squeeze(lines[number - 1]) == old:
        return number
    places = [i + 1 for i, text in enumerate(lines) if squeeze(text) == old]
    if not places:
        return None
    return min(places, key=lambda place: abs(place - number))


def prove_equal(top, work, repo):
    """A row whose test is 'equiv TOP' is proved equal to the original unit
    from reset. A difference is a survivor, and no answer is a failed run."""
    result = subprocess.run(["make", "-s", "mutant-equiv", f"EQUIV_TOP={top}",
                             f"EQUIV_OUT={os.path.join(work, 'equiv')}",
                             f"EQUIV_CANDIDATE={work}"],
                            cwd=repo, capture_output=True, text=True)
    with open(os.path.join(work, "equiv.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status_file = os.path.join(work, "equiv", "status")
    status = open(status_file).read().strip() if os.path.exists(status_file) else ""
    if result.returncode == 0 and status == "0":
        return "equivalent"
    return "survived" if status == "1" else "no-answer"


def prove_open(top, hints, work, repo):
    """A row whose test is 'prove TOP [REG=COND ...]' is proved equal with the
    open tools, each REG=COND a hint that the proof checks as well. make
    folds every failure into one status, so the verdict is read from the
    prover's last line."""
    result = subprocess.run(["make", "-s", "mutant-prove", f"PROVE_TOP={top}",
                             f"PROVE_HINTS={' '.join(hints)}",
                             f"PROVE_OUT={os.path.join(work, 'prove')}",
                             f"PROVE_CANDIDATE={work}"],
                            cwd=repo, capture_output=True, text=True)
    with open(os.path.join(work, "prove.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    verdict = result.stdout.strip().split("\n")[-1].split()
    if result.returncode == 0 and verdict[-1:] == ["equal"]:
        return "equivalent"
    return "survived" if verdict[2:3] == ["different,"] else "no-answer"


def prove_formal(task, work):
    """A row whose test is 'formal TASK' runs make formal-TASK in the mutated
    copy. A failed assertion is a kill, a proof that passes is a survivor, and
    anything else (a build error, an undecided proof or a time-out) gives no
    answer."""
    result = subprocess.run(["make", "-s", f"formal-{task}", "BUILD=build"], cwd=work,
                            capture_output=True, text=True)
    with open(os.path.join(work, "formal.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    folder = os.path.join(work, "build", "formal")
    logs = [name for name in os.listdir(folder) if name.endswith(".log")] \
        if os.path.isdir(folder) else []
    if len(logs) != 1:
        return "no-answer"
    with open(os.path.join(folder, logs[0])) as handle:
        text = handle.read()
    if result.returncode == 0 and "DONE (PASS" in text:
        return "survived"
    if result.returncode != 0 and "DONE (FAIL" in text and "failed assertion" in text:
        return "killed"
    return "no-answer"


def build_base(rows, out, repo, jobs):
    """Builds the unmutated testbench of every simulated row once, in a copy
    laid out like the mutants' own so that their compile commands match."""
    benches = sorted({row[6].split()[0] for row in rows if row[6].split()[0] not in PROOFS})
    if not benches:
        return True
    work = os.path.join(out, "base")
    make_copy(work, repo)
    with open(os.path.join(work, "base.list"), "w") as handle:
        handle.writelines(f"{tb} base 1\n" for tb in benches)
    result = subprocess.run(["bash", "dv/run_tests.sh", "base.list", "build"], cwd=work,
                            env=dict(build_env(out, jobs), BUILD_ONLY="1"),
                            capture_output=True, text=True)
    with open(os.path.join(work, "base.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    print(result.stdout, end="", flush=True)
    return result.returncode == 0


def run_one(row, out, repo):
    ident, path, line, _kind, old, new, test = row[:7]
    work = os.path.join(out, f"m{ident}")
    make_copy(work, repo)
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    number = find_line(lines, int(line), old)
    if number is None:
        return ident, "line-gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    if test.startswith("equiv "):
        return ident, prove_equal(test.split()[1], work, repo)
    if test.startswith("prove "):
        return ident, prove_open(test.split()[1], test.split()[2:], work, repo)
    if test.startswith("formal "):
        return ident, prove_formal(test.split()[1], work)
    tb, name, seed = test.split()
    with open(os.path.join(work, "one.list"), "w") as handle:
        handle.write(f"{tb} {name} {seed}\n")
    result = subprocess.run(["bash", "dv/run_tests.sh", "one.list", "build"], cwd=work,
                            env=build_env(out, 2), capture_output=True, text=True)
    with open(os.path.join(work, "build", f"v_{tb}_{name}_{seed}.log")) as handle:
        log = handle.read()
    if "build failed" in log:
        return ident, "no-build"
    if "TIMED OUT" in log:
        return ident, "time-out"
    verdict = "survived" if result.returncode == 0 else "killed"
    shutil.rmtree(os.path.join(work, "build", f"v_{tb}"), ignore_errors=True)
    return ident, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--rows", default="", help="run only these row ids, separated by spaces")
    args = parser.parse_args()
    repo = os.getcwd()
    with open(args.table) as handle:
        rows = [r.rstrip("\n").split("\t") for r in handle if r.strip() and not r.startswith("#")]
    waived = {r[0] for r in rows if len(r) > 7 and r[7].startswith("waived:")}
    known = {r[0] for r in rows if len(r) > 7 and r[7].startswith("known:")}
    if len(waived) > 2:
        sys.exit("more than two mutants are waived")
    if args.rows.split():
        wanted = args.rows.split()
        missing = [i for i in wanted if i not in {r[0] for r in rows}]
        if missing:
            sys.exit("no such rows in the table: " + " ".join(missing))
        rows = [r for r in rows if r[0] in wanted]
    if not build_base(rows, args.out, repo, args.parallel):
        sys.exit("the unmutated testbenches do not build, see "
                 + os.path.join(args.out, "base", "base.log"))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for ident, verdict in pool.map(lambda r: run_one(r, args.out, repo), rows):
            results[ident] = verdict
            note = " (waived)" if ident in waived else " (listed as known)" if ident in known else ""
            print(f"mutant {ident}: {verdict}{note}", flush=True)
    killed = sum(v == "killed" for v in results.values())
    equivalent = sum(v == "equivalent" for v in results.values())
    survived = [i for i, v in results.items() if v == "survived"]
    open_survivors = [i for i in survived if i not in waived and i not in known]
    broken = [i for i, v in results.items()
              if v in ("no-build", "line-gone", "time-out", "no-answer")]
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {len(survived)} survived "
          f"({len(waived & set(survived))} waived, {len(known & set(survived))} listed as known), "
          f"{len(broken)} not run (no build, line gone, time-out or no answer)")
    sys.exit(1 if open_survivors or broken else 0)

if __name__ == "__main__":
    main()
