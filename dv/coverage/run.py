#!/usr/bin/env python3
"""Coverage of the RTL in Verilator."""

import argparse
import collections
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from run_tests import ASSERT_FILELIST, PASS_LINE, ListError, parse_list  # noqa: E402

COVER_FILELIST = "dv/coverage/blm_cover.f"
COVER_CONFIG = "dv/coverage/blm_coverage.vlt"
ERROR_PATTERN = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:)", re.MULTILINE)
COVER_LINE = re.compile(r"^cover (\S+) (\S+) (\d+)\s*$", re.MULTILINE)
COVER_POINTS = (
    "mode_at_acquisition",
    "flit_status",
    "symbols_corrected",
    "tracker_class",
    "nak_kind",
    "gap_reason",
    "hold_depth_at_release",
    "sequence_wrap",
    "alignment_loss_cause",
    "reset_and_flush",
)
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN",
]

# Compile the outstanding-read table's testbench without C++ optimization. Its per-cycle task is
# inlined into one function of about 20 MB, which takes some 25 minutes to compile at the default
# level and 5 without, while its tests run for seconds either way.
TOP_OPTIONS = {
    "blm_check_tags_tb": ["-MAKEFLAGS", "OPT_FAST=-O0"],
}


def read_names(path):
    names = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            text = raw.split("#", 1)[0].strip()
            if text:
                names.append(text)
    return names


def function_lines(path, name):
    """Find the lines of one function of a source file."""
    first = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            if first is None and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
                first = number
            elif first is not None and re.search(r"\bendfunction\b", text):
                return (first, number)
    raise ListError(f"no function {name} in {path}")


def read_exclusions(path):
    """Each line holds a file pattern, optionally with :FIRST-LAST lines or :FUNCTION, and its reason."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2 or len(fields[1].split()) < 3:
                raise ListError(f"{path}:{number}: an exclusion needs a reason")
            pattern, lines = fields[0], None
            if ":" in pattern:
                pattern, span = pattern.split(":", 1)
                if re.fullmatch(r"\d+(-\d+)?", span):
                    first, _, last = span.partition("-")
                    lines = (int(first), int(last or first))
                else:
                    lines = function_lines(pattern, span)
            exclusions.append((pattern, lines, fields[1]))
    return exclusions


def excluded(exclusions, path, line, used):
    for index, (pattern, lines, _) in enumerate(exclusions):
        if fnmatch.fnmatch(path, pattern) and (lines is None or lines[0] <= line <= lines[1]):
            used.add(index)
            return True
    return False


def build_key(test):
    return (test.top, tuple(test.filelists), test.with_asserts)


def build(key, out_dir, jobs):
    top, filelists, with_asserts = key
    name = top + ("_assert" if with_asserts else "")
    obj_dir = os.path.join(out_dir, "obj", name)
    lists = list(filelists) + ([ASSERT_FILELIST] if with_asserts else []) + [COVER_FILELIST]
    command = ["verilator"] + VERILATOR_OPTIONS + TOP_OPTIONS.get(top, []) + ["-j", str(jobs), "--top-module", top,
                                                                            "-Mdir", obj_dir, COVER_CONFIG]
    for filelist in lists:
        command += ["-f", filelist]
    log_path = os.path.join(out_dir, f"build_{name}.log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    binary = os.path.join(obj_dir, f"V{top}")
    ok = status == 0 and os.path.isfile(binary)
    return ok, binary, log_path, time.monotonic() - start


def run(test, binary, out_dir, timeout):
    data_path = os.path.abspath(os.path.join(out_dir, "data", f"{test.name}.dat"))
    log_path = os.path.join(out_dir, "logs", f"{test.name}.log")
    if os.path.exists(data_path):
        os.remove(data_path)
    command = [binary, f"+verilator+seed+{test.seed}", f"+verilator+coverage+file+{data_path}"]
    command += test.plusargs
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            status = None
    seconds = time.monotonic() - start
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    if status is None:
        reason = f"timeout after {timeout} s"
    elif status != 0:
        reason = f"exit status {status}"
    elif ERROR_PATTERN.search(text):
        reason = "error in log"
    elif not re.search(rf"^{PASS_LINE}\s*$", text, re.MULTILINE):
        reason = f"no '{PASS_LINE}' line"
    elif not os.path.isfile(data_path):
        reason = "no coverage data"
    else:
        reason = ""
    return test, reason, seconds, data_path, text


def parse_points(path):
    """Yield (file, line, column, kind, lines covered, count) for each point of a data file."""
    point = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = point.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            line = int(fields.get("l", "0"))
            span = []
            for part in filter(None, fields.get("S", "").split(",")):
                first, _, last = part.partition("-")
                span.extend(range(int(first), int(last or first) + 1))
            branch = fields.get("t") == "branch" or fields.get("o") == "case"
            yield (fields.get("f", ""), line, fields.get("n", ""), fields.get("o", ""),
                   branch, tuple(span) or (line,), int(match.group(2)))


def summarize(data_paths, exclusions):
    """Merge the points by source position, whatever instance or testbench counted them."""
    points = collections.defaultdict(int)
    spans = {}
    for path in data_paths:
        for source, line, column, name, branch, span, count in parse_points(path):
            key = (source, line, column, name, branch)
            points[key] += count
            spans[key] = span
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    dropped = collections.Counter()
    used = set()
    for key, count in points.items():
        source, line, _, _, branch = key
        if not source.startswith("rtl/"):
            continue
        if excluded(exclusions, source, line, used):
            dropped[source] += 1
            continue
        for covered in spans[key]:
            lines[source][covered] = lines[source].get(covered, 0) or count
        if branch:
            branches[source][0] += count > 0
            branches[source][1] += 1
    return lines, branches, dropped, used


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage in Verilator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--tests", default="dv/coverage/tests.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    # Select the tests by name
    try:
        tests = {test.name: test for test in parse_list(args.list)}
        names = read_names(args.tests)
        exclusions = read_exclusions(args.exclusions)
    except (OSError, ListError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 2
    unknown = [name for name in names if name not in tests]
    if unknown or not names:
        print(f"coverage: not in {args.list}: {' '.join(unknown) or '(no tests named)'}", file=sys.stderr)
        return 2
    selected = [tests[name] for name in names]
    for folder in ("obj", "data", "logs"):
        os.makedirs(os.path.join(args.out, folder), exist_ok=True)
    failed = False

    # Build each testbench once
    started = time.monotonic()
    build_seconds = 0.0
    binaries = {}
    for key in dict.fromkeys(build_key(test) for test in selected):
        print(f"coverage: building {key[0]}", flush=True)
        ok, binary, log_path, seconds = build(key, args.out, args.jobs)
        print(f"coverage: {'built' if ok else 'FAILED to build'} {key[0]} in {seconds:.0f} s, log {log_path}",
              flush=True)
        build_seconds += seconds
        if ok:
            binaries[key] = binary
        else:
            failed = True

    # Run the tests
    runnable = [test for test in selected if build_key(test) in binaries]
    print(f"coverage: running {len(runnable)} tests, {args.jobs} at a time", flush=True)
    data_paths = []
    logs = []
    passed = 0
    failures = 0
    test_seconds = []
    run_start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, test, binaries[build_key(test)], args.out, args.timeout)
                   for test in runnable]
        for future in concurrent.futures.as_completed(futures):
            test, reason, seconds, data_path, text = future.result()
            test_seconds.append(seconds)
            note = ""
            if reason:
                failures += 1
                note = f"  ({reason})"
                if test.known_issue:
                    note += f"  known issue: {test.known_issue}, data not counted"
                else:
                    failed = True
            else:
                passed += 1
                data_paths.append(data_path)
                logs.append(text)
            print(f"{'PASS' if not reason else 'FAIL'}  {test.name:<36} seed {test.seed:<4} {seconds:7.1f} s{note}",
                  flush=True)
    failures += len(selected) - len(runnable)
    run_seconds = time.monotonic() - run_start
    print(f"{passed} passed, {failures} failed", flush=True)
    print(f"coverage: tests ran {run_seconds:.0f} s on {args.jobs} jobs, {sum(test_seconds):.0f} s in all, "
          f"the longest {max(test_seconds, default=0):.0f} s", flush=True)
    if not data_paths:
        print("coverage: no coverage data", flush=True)
        return 1

    # Merge the data for the annotated sources
    merged = os.path.join(args.out, "merged.dat")
    subprocess.check_call(["verilator_coverage", "--write", merged] + sorted(data_paths))
    subprocess.call(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"), merged],
                    stdout=subprocess.DEVNULL)

    # Report lines and branches of each RTL file
    lines, branches, dropped, used = summarize(data_paths, exclusions)
    print(f"\n{'module':<32} {'lines':>15} {'branches':>17}")
    total = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[source].values() if count)
        line_all = len(lines[source])
        branch_hit, branch_all = branches[source]
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        module = os.path.splitext(os.path.basename(source))[0]
        print(f"{module:<32} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<32} {total[0]:5}/{total[1]:<5} {line_percent:5.1f}% "
          f"{total[2]:5}/{total[3]:<5} {branch_percent:5.1f}%")
    for source, count in sorted(dropped.items()):
        print(f"excluded: {count} points of {source}")

    # An exclusion that matches nothing is out of date, and a run with no RTL points measured nothing
    for index, (pattern, span, _) in enumerate(exclusions):
        if index not in used:
            where = f" lines {span[0]} to {span[1]}" if span else ""
            print(f"coverage: the exclusion of {pattern}{where} matches no point")
            failed = True
    if total[1] == 0 or total[3] == 0:
        print("coverage: no RTL line or branch was measured")
        failed = True
    if line_percent < args.minimum or branch_percent < args.minimum:
        print(f"coverage: below {args.minimum:.0f}% of lines or branches")
        failed = True

    # Report the cover points
    bins = collections.OrderedDict()
    for text in logs:
        for point, name, count in COVER_LINE.findall(text):
            bins[(point, name)] = bins.get((point, name), 0) + int(count)
    print()
    for point in COVER_POINTS:
        entries = [(name, count) for (found, name), count in bins.items() if found == point]
        if not entries:
            print(f"cover point {point}: no data")
            failed = True
            continue
        missed = [name for name, count in entries if count == 0]
        shown = ", ".join(f"{name} {count}" for name, count in entries)
        print(f"cover point {point}: {len(entries) - len(missed)} of {len(entries)} bins hit ({shown})")
        if missed:
            print(f"cover point {point}: missed {' '.join(missed)}")
            failed = True

    print(f"coverage: {'failed' if failed else 'passed'} after {time.monotonic() - started:.0f} s, "
          f"{build_seconds:.0f} s of it building")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
