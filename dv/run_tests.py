#!/usr/bin/env python3
"""Test runner for dv/tests.list."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field

ASSERT_FILELIST = "rtl/blm_lmon_assert.f"
PASS_LINE = "TEST PASSED"
SIM_SETTINGS = ("SIM_COMMAND", "SIM_FILELIST", "SIM_RANDOM_INIT", "SIM_ERROR_PATTERN")


@dataclass
class Test:
    name: str
    filelists: list
    top: str
    seed: int
    line: int
    with_asserts: bool = False
    init_module: str = ""
    plusargs: list = field(default_factory=list)
    known_issue: str = ""


class ListError(Exception):
    pass


def parse_list(path):
    tests = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, start=1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue

            # Split off the known-issue reason before the fields
            known_issue = ""
            marker = re.search(r"(^|\s)known:", text)
            if marker:
                known_issue = text[marker.end():].strip()
                text = text[:marker.start()]
                if not known_issue:
                    raise ListError(f"{path}:{number}: known: needs a reason")
            fields = text.split()
            if len(fields) < 4:
                raise ListError(f"{path}:{number}: expected name, file lists, top and seed")
            name, filelists, top, seed = fields[:4]
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", name):
                raise ListError(f"{path}:{number}: bad test name '{name}'")
            if name in names:
                raise ListError(f"{path}:{number}: test '{name}' is listed twice")
            if not seed.isdigit():
                raise ListError(f"{path}:{number}: seed '{seed}' is not a number")
            names.add(name)
            test = Test(name, filelists.split(","), top, int(seed), number,
                        known_issue=known_issue)

            # Options
            for option in fields[4:]:
                if option == "assert":
                    test.with_asserts = True
                elif option.startswith("init="):
                    test.init_module = option[len("init="):]
                elif option.startswith("+"):
                    test.plusargs.append(option)
                else:
                    raise ListError(f"{path}:{number}: unknown option '{option}'")
            tests.append(test)
    return tests


def expand(template, values, lists):
    """Fill a command template; a token that names a list expands to its words."""
    words = []
    for token in shlex.split(template):
        if token in lists:
            words.extend(lists[token])
        else:
            words.append(token.format(**values))
    return words


def build_command(test, settings, cache_dir):
    filelists = list(test.filelists)
    if test.with_asserts:
        filelists.append(ASSERT_FILELIST)
    values = {"top": test.top, "seed": test.seed, "cache": cache_dir}
    filelist_words = []
    for filelist in filelists:
        filelist_words += expand(settings["SIM_FILELIST"], {"file": filelist}, {})
    init_words = []
    if test.init_module:
        init_words = expand(settings["SIM_RANDOM_INIT"],
                            {"seed": test.seed, "module": test.init_module}, {})
    lists = {"{filelists}": filelist_words, "{init}": init_words, "{plusargs}": test.plusargs}
    return filelists, expand(settings["SIM_COMMAND"], values, lists)


def run_test(test, settings, log_dir, cache_dir, timeout):
    log_path = os.path.join(log_dir, f"{test.name}.log")
    filelists, command = build_command(test, settings, cache_dir)
    start = time.monotonic()

    # Refuse to start with a missing file list, so the failure names it
    missing = [path for path in filelists if not os.path.isfile(path)]
    if missing:
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"missing file list: {' '.join(missing)}\n")
        return test, False, f"missing {' '.join(missing)}", 0.0

    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + shlex.join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            log.write(f"cannot start the simulator: {error}\n")
            process = None
            status = -1
        if process:
            try:
                status = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                # End the simulator and anything it started, which share its session
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                status = None
    seconds = time.monotonic() - start

    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read()
    error_pattern = re.compile(settings["SIM_ERROR_PATTERN"], re.MULTILINE)
    if status is None:
        return test, False, f"timeout after {timeout} s", seconds
    if status != 0:
        return test, False, f"exit status {status}", seconds
    if error_pattern.search(text):
        return test, False, "error in log", seconds
    if not re.search(rf"^{PASS_LINE}\s*$", text, re.MULTILINE):
        return test, False, f"no '{PASS_LINE}' line", seconds
    return test, True, "", seconds


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list in the simulator.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--only", default="", help="run only tests whose name matches this regex")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    args = parser.parse_args()

    missing_settings = [name for name in SIM_SETTINGS if not os.environ.get(name)]
    if missing_settings:
        print(f"run_tests: {', '.join(missing_settings)} not set; run it through make test",
              file=sys.stderr)
        return 2
    settings = {name: os.environ[name] for name in SIM_SETTINGS}

    try:
        tests = parse_list(args.list)
    except (OSError, ListError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        return 2

    selected = [test for test in tests if re.search(args.only, test.name)]
    skipped = len(tests) - len(selected)
    if not selected:
        print(f"run_tests: no test in {args.list} matches '{args.only}'", file=sys.stderr)
        print(f"0 passed, 0 failed, {skipped} skipped")
        return 2

    # Remove the logs and compiled images of earlier runs, so none can stand in for this one
    os.makedirs(args.out, exist_ok=True)
    for entry in os.listdir(args.out):
        if entry.endswith(".log"):
            os.remove(os.path.join(args.out, entry))
    cache_dir = os.path.join(args.out, "cache")
    shutil.rmtree(cache_dir, ignore_errors=True)
    os.makedirs(cache_dir)

    print(f"run_tests: {len(selected)} tests from {args.list}, {args.jobs} at a time, "
          f"logs in {args.out}", flush=True)
    passed = 0
    failed = 0
    known_failures = []
    real_failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, settings, args.out, cache_dir, args.timeout)
                   for test in selected]
        for future in concurrent.futures.as_completed(futures):
            test, ok, reason, seconds = future.result()
            verdict = "PASS" if ok else "FAIL"
            note = ""
            if not ok:
                note = f"  ({reason})"
                if test.known_issue:
                    note += f"  known issue: {test.known_issue}"
                    known_failures.append(test.name)
                else:
                    real_failures.append(test.name)
                failed += 1
            else:
                passed += 1
                if test.known_issue:
                    note = "  (marked as a known issue, but passed)"
            print(f"{verdict}  {test.name:<32} seed {test.seed:<8} {seconds:7.1f} s{note}",
                  flush=True)

    if known_failures:
        print(f"known issues failing: {' '.join(sorted(known_failures))}")
    if real_failures:
        print(f"failing: {' '.join(sorted(real_failures))}")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    print(summary, flush=True)
    return 1 if real_failures else 0


if __name__ == "__main__":
    sys.exit(main())
