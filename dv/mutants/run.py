#!/usr/bin/env python3
"""Mutation run."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

# Keep bytecode out of the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from draw import DrawError, read_table, write_table  # noqa: E402
from run_tests import ListError, parse_list  # noqa: E402

SIM_SETTINGS = ("SIM_COMMAND", "SIM_FILELIST", "SIM_RANDOM_INIT", "SIM_ERROR_PATTERN")
MAX_WAIVERS = 2
RUNNER = "dv/run_tests.py"
PROVER = "dv/mutants/equiv/prove.py"
PROOF_TIMEOUT = 600

# A waiver that names an equivalence proof, which every run repeats
PROOF_WAIVER = re.compile(r"proved equivalent by eqy \((dv/mutants/equiv/[\w.-]+\.eqy)\)")

# Top-level entries that a mutant's copy does not link back to the repository
NOT_LINKED = {".git", "build", "rtl"}

VERDICTS = ("killed", "survived", "not-proved", "timeout", "no-build", "no-verdict", "line-gone",
            "error")


@dataclass
class Result:
    row: dict
    verdict: str
    detail: str = ""
    line: int = 0
    seconds: float = 0.0


def make_copy(repo_root, root):
    # Copy rtl/ and link the rest, so the test list and its paths work unchanged
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    shutil.copytree(repo_root / "rtl", root / "rtl")
    for entry in sorted(repo_root.iterdir()):
        if entry.name not in NOT_LINKED:
            (root / entry.name).symlink_to(entry)


def git(repo_root, *words):
    try:
        completed = subprocess.run(["git", *words], cwd=repo_root, capture_output=True,
                                   text=True, check=False)
    except OSError:
        return None
    return completed.stdout if completed.returncode == 0 else None


def map_line(diff, line):
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        old_start = int(hunk.group(1))
        old_count = int(hunk.group(2) or 1)
        new_count = int(hunk.group(4) or 1)
        if old_count == 0:
            if old_start < line:
                shift += new_count
        elif old_start <= line < old_start + old_count:
            return 0
        elif old_start + old_count <= line:
            shift += new_count - old_count
    return line + shift


def follow_line(repo_root, row):
    # Find the last commit that had the old text at the row's line, and carry the line to now
    commits = git(repo_root, "log", "--format=%H", "--", row["file"]) or ""
    for commit in commits.split()[:100]:
        text = git(repo_root, "show", f"{commit}:{row['file']}")
        if text is None:
            continue
        lines = text.splitlines()
        if row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]:
            diff = git(repo_root, "diff", "-U0", commit, "--", row["file"])
            return map_line(diff, row["line"]) if diff is not None else 0
    return 0


def plant(row, root, repo_root):
    path = root / row["file"]
    if not path.is_file():
        return 0
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)

    def holds(number):
        return 1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]

    # Take the recorded line, else follow it through the history, else a unique match
    number = row["line"]
    if not holds(number):
        number = follow_line(repo_root, row)
    if not holds(number):
        hits = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        number = hits[0] if len(hits) == 1 else 0
    if not number:
        return 0
    index = number - 1
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines), encoding="utf-8")
    return index + 1


def run_listed_tests(root, names, out, jobs, timeout):
    pattern = "^(" + "|".join(re.escape(name) for name in names) + ")$"
    command = [sys.executable, RUNNER, "--list", "dv/tests.list", "--only", pattern,
               "--out", out, "--jobs", str(jobs), "--timeout", str(timeout)]

    # Guard the runner as well, in case it cannot end its own simulator
    try:
        completed = subprocess.run(command, cwd=root, capture_output=True, text=True,
                                   timeout=timeout * len(names) + 120, check=False)
    except subprocess.TimeoutExpired:
        return None, ""
    output = completed.stdout + completed.stderr
    (root / f"{out}.log").write_text(output, encoding="utf-8")
    return completed.returncode, output


def test_line(output, name):
    match = re.search(rf"^(PASS|FAIL)\s+{re.escape(name)}\s.*$", output, re.MULTILINE)
    if not match:
        return None, "", 0.0
    reason = re.search(r"\s\(([^)]*)\)", match.group(0))
    seconds = re.search(r"\s([\d.]+) s\b", match.group(0))
    return (match.group(1), reason.group(1) if reason else "",
            float(seconds.group(1)) if seconds else 0.0)


def judge(root, row, status, output, error_pattern):
    name = row["test"]
    if status is None:
        return "timeout", "the runner itself did not finish"
    verdict, reason, _ = test_line(output, name)
    if verdict is None:
        last = output.strip().splitlines()[-1:] or ["no output"]
        return "error", f"the runner gave no result: {last[0]}"
    if verdict == "PASS":
        return "survived", ""
    if reason.startswith("timeout"):
        return "timeout", reason
    log_path = root / "test" / f"{name}.log"
    log = log_path.read_text(encoding="utf-8", errors="replace") if log_path.exists() else ""

    # A kill needs a failed check, assertion or watchdog in the log
    error = error_pattern.search(log)
    if error:
        line_end = log.find("\n", error.start())
        return "killed", log[error.start():line_end if line_end >= 0 else None].strip()
    if reason.startswith("exit status") or reason.startswith("missing"):
        return "no-build", f"{reason}, see {log_path}"
    return "no-verdict", f"{reason}, see {log_path}"


def run_mutant(row, repo_root, out_dir, timeout, error_pattern):
    start = time.monotonic()
    root = out_dir / row["id"]
    make_copy(repo_root, root)
    line = plant(row, root, repo_root)
    if not line:
        return Result(row, "line-gone", f"'{row['old']}' is no longer at line {row['line']} "
                      f"of {row['file']}, and cannot be followed there")
    status, output = run_listed_tests(root, [row["test"]], "test", 1, timeout)
    verdict, detail = judge(root, row, status, output, error_pattern)
    if line != row["line"]:
        detail = f"line moved to {line}; {detail}" if detail else f"line moved to {line}"
    return Result(row, verdict, detail, line, time.monotonic() - start)


def run_baseline(repo_root, out_dir, names, jobs, timeout):
    root = out_dir / "baseline"
    make_copy(repo_root, root)
    print(f"mutants: baseline of {len(names)} tests on an unchanged copy in {root}", flush=True)
    status, output = run_listed_tests(root, names, "test", jobs, timeout)
    seconds = {}
    failing = {}
    for name in names:
        verdict, reason, elapsed = test_line(output, name)
        if verdict == "PASS":
            seconds[name] = elapsed
            print(f"mutants: baseline {name} passed in {elapsed:.1f} s", flush=True)
        else:
            failing[name] = reason or f"no result (runner status {status})"
            print(f"mutants: baseline {name} FAILED ({failing[name]})", flush=True)
    return seconds, failing


def waiver_reason(status):
    match = re.fullmatch(r"waived:\s*(.*)", status)
    return match.group(1).strip() if match else None


def proof_file(row):
    reason = waiver_reason(row["status"]) or ""
    match = PROOF_WAIVER.fullmatch(reason)
    return match.group(1) if match else None


def run_proofs(repo_root, rows, out_dir, jobs):
    # Prove each row again; a row passes only when its own proof file exists and proves
    verdicts = {}
    runnable = []
    for row in rows:
        config = proof_file(row)
        if config != f"dv/mutants/equiv/{row['id']}.eqy" or not (repo_root / config).is_file():
            verdicts[row["id"]] = f"no proof file {config}"
        else:
            runnable.append(row["id"])
    if not runnable:
        return verdicts
    print(f"mutants: proving {', '.join(runnable)} equivalent again", flush=True)
    command = [sys.executable, PROVER, *runnable, "--out", str(out_dir / "equiv"),
               "--jobs", str(jobs), "--timeout", str(PROOF_TIMEOUT)]
    try:
        completed = subprocess.run(command, cwd=repo_root, capture_output=True, text=True,
                                   timeout=PROOF_TIMEOUT * len(runnable) + 120, check=False)
        output = completed.stdout + completed.stderr
    except subprocess.TimeoutExpired:
        output = ""
    for identifier in runnable:
        match = re.search(rf"^equiv: {identifier} (\S+) \((.*)\)$", output, re.MULTILINE)
        if match and match.group(1) == "PASS":
            verdicts[identifier] = ""
            print(f"mutants: {identifier} proved equivalent ({match.group(2)})", flush=True)
        else:
            verdicts[identifier] = (f"proof {match.group(1)} ({match.group(2)})" if match
                                    else "the proof gave no result")
    return verdicts


def record(table, results, prune):
    by_id = {result.row["id"]: result for result in results}
    kept = []
    for row in table.rows:
        result = by_id.get(row["id"])
        if result is None:
            kept.append(row)
            continue
        if prune and result.verdict in ("no-build", "line-gone"):
            row["reason"] = result.verdict
            table.removed.append(row)
            print(f"mutants: {row['id']} leaves the table ({result.verdict})")
            continue
        if result.line:
            row["line"] = result.line
        waived = waiver_reason(row["status"]) is not None
        if result.verdict == "not-proved":
            row["status"] = "survived"
        elif result.verdict in ("killed", "survived", "timeout", "no-build") and not (
                waived and result.verdict == "survived"):
            row["status"] = result.verdict
        kept.append(row)
    table.rows = kept
    write_table(table)
    print(f"mutants: recorded the results in {table.path}")


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="comma-separated units to run (default all)")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=0,
                        help="seconds per mutant (default ten times the baseline, at least 60)")
    parser.add_argument("--record", action="store_true",
                        help="write the verdicts into the table's status column")
    parser.add_argument("--prune", action="store_true",
                        help="with --record, move rows that do not build or whose line is gone "
                             "to the removed lines")
    args = parser.parse_args()
    repo_root = Path.cwd().resolve()
    out_dir = Path(args.out).resolve()

    missing = [name for name in SIM_SETTINGS if not os.environ.get(name)]
    if missing:
        print(f"mutants: {', '.join(missing)} not set; run it through make mutants",
              file=sys.stderr)
        return 2
    error_pattern = re.compile(os.environ["SIM_ERROR_PATTERN"], re.MULTILINE)

    try:
        table = read_table(args.table)
        tests = {test.name: test for test in parse_list("dv/tests.list")}
    except (DrawError, ListError, OSError) as error:
        print(f"mutants: {error}", file=sys.stderr)
        return 2

    # Check the table before running anything
    problems = []
    waivers = [row for row in table.rows if waiver_reason(row["status"]) is not None]
    unproved = [row for row in waivers if proof_file(row) is None]
    if len(unproved) > MAX_WAIVERS:
        problems.append(f"{len(unproved)} rows are waived without a proof, at most {MAX_WAIVERS} may be")
    for row in waivers:
        if not waiver_reason(row["status"]):
            problems.append(f"{row['id']} is waived without a reason")
    for row in table.rows:
        if not row["file"].startswith("rtl/") or row["file"].startswith("rtl/assert/"):
            problems.append(f"{row['id']} plants a fault outside the synthesizable RTL")

    units = {unit for unit in args.units.split(",") if unit}
    ids = {identifier for identifier in args.ids.split(",") if identifier}
    selected = [row for row in table.rows
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not selected:
        print(f"mutants: no rows of {args.table} are selected, so nothing was checked",
              file=sys.stderr)
        return 1

    results = []
    runnable = []
    for row in selected:
        if row["test"] not in tests:
            results.append(Result(row, "error", f"{row['test']} is not in dv/tests.list"))
        else:
            runnable.append(row)
    out_dir.mkdir(parents=True, exist_ok=True)

    # Baseline
    names = sorted({row["test"] for row in runnable})
    baseline_timeout = args.timeout or 1800
    seconds, failing = run_baseline(repo_root, out_dir, names, args.jobs, baseline_timeout)
    for row in [row for row in runnable if row["test"] in failing]:
        results.append(Result(row, "error", f"{row['test']} fails without the mutant"))
    runnable = [row for row in runnable if row["test"] not in failing]

    # Mutants
    print(f"mutants: {len(runnable)} mutants from {args.table}, {args.jobs} at a time, "
          f"copies in {out_dir}", flush=True)
    timeouts = {name: args.timeout or max(60, int(10 * seconds[name]) + 1) for name in seconds}
    done = len(results)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_mutant, row, repo_root, out_dir, timeouts[row["test"]],
                               error_pattern) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            done += 1
            row = result.row
            note = ""
            if result.verdict == "survived" and waiver_reason(row["status"]):
                note = "  (waived)"
            print(f"[{done:>3}/{len(selected)}] {row['id']} {result.verdict:<10} "
                  f"{row['file']}:{row['line']} {row['operator']} by {row['test']} "
                  f"{result.seconds:6.1f} s{note}", flush=True)
            if result.detail:
                print(f"            {result.detail}", flush=True)

    # Proofs of the rows waived as equivalent
    proofs = run_proofs(repo_root, [result.row for result in results
                                    if result.verdict == "survived" and proof_file(result.row)],
                        out_dir, args.jobs)
    for result in results:
        problem = proofs.get(result.row["id"])
        if problem:
            result.verdict = "not-proved"
            result.detail = problem

    # Results file
    results.sort(key=lambda result: result.row["id"])
    with open(out_dir / "results.tsv", "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tverdict\tline\tseconds\tdetail\n")
        for result in results:
            handle.write(f"{result.row['id']}\t{result.row['unit']}\t{result.verdict}\t"
                         f"{result.line}\t{result.seconds:.1f}\t{result.detail}\n")

    # A survivor passes only under a waiver
    failed = []
    for result in results:
        waived = waiver_reason(result.row["status"])
        if result.verdict == "killed" or (result.verdict == "survived" and waived):
            continue
        failed.append(f"{result.row['id']} {result.verdict}")

    if args.record:
        record(table, results, args.prune)

    counts = {verdict: sum(1 for result in results if result.verdict == verdict)
              for verdict in VERDICTS}
    waived_survivors = sum(1 for result in results if result.verdict == "survived"
                           and waiver_reason(result.row["status"]))
    proved_survivors = sum(1 for result in results if result.verdict == "survived"
                           and proof_file(result.row))
    for problem in problems:
        print(f"mutants: {problem}")
    if failed:
        print(f"mutants: not killed: {', '.join(failed)}")
    summary = ", ".join(f"{counts[verdict]} {verdict}" for verdict in VERDICTS if counts[verdict])
    print(f"{len(results)} mutants: {summary} ({waived_survivors} survivors waived, "
          f"{proved_survivors} of them proved equivalent)", flush=True)
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
