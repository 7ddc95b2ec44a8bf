#!/usr/bin/env python3
"""Equivalence proofs of mutant rows."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent.parent))

from draw import DrawError, read_table  # noqa: E402
from run import plant  # noqa: E402

CONFIG_DIR = Path("dv/mutants/equiv")


def prepare(row, repo_root, work):
    # Unchanged and mutated copies of rtl/, side by side, and the repository's dv/
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for side in ("gold", "gate"):
        shutil.copytree(repo_root / "rtl", work / side / "rtl")
    (work / "dv").symlink_to(repo_root / "dv")
    return plant(row, work / "gate", repo_root)


def prove(row, repo_root, out_dir, jobs, timeout):
    config = CONFIG_DIR / f"{row['id']}.eqy"
    if not (repo_root / config).is_file():
        return "no-config", f"{config} is missing"
    work = out_dir / row["id"]
    line = prepare(row, repo_root, work)
    if not line:
        return "line-gone", f"'{row['old']}' cannot be found in {row['file']}"
    print(f"equiv: {row['id']} planted at {row['file']}:{line}, proving in {work}", flush=True)

    # ABC hangs with a long TMPDIR
    environment = dict(os.environ, TMPDIR="/tmp")
    command = ["eqy", "-f", "-j", str(jobs), "-d", "proof", str(config)]
    try:
        completed = subprocess.run(command, cwd=work, env=environment, capture_output=True,
                                   text=True, timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return "timeout", f"no answer within {timeout} s"
    except OSError as error:
        return "ERROR", f"eqy did not start: {error}"
    (work / "eqy.log").write_text(completed.stdout + completed.stderr, encoding="utf-8")
    log = f"see {work / 'eqy.log'}"
    if completed.returncode != 0:
        verdict = "FAIL" if (work / "proof" / "FAIL").exists() else "ERROR"
        return verdict, f"exit status {completed.returncode}, {log}"

    # Count the partitions whose last strategy proved them
    proof = work / "proof"
    targets_path = proof / "summary_targets.list"
    targets = targets_path.read_text().split() if targets_path.exists() else []
    proved = sum(1 for target in targets
                 if (proof / target).exists() and (proof / target).read_text().startswith("PASS"))
    if not targets:
        return "ERROR", f"no partitions, {log}"
    if not (proof / "PASS").exists() or proved != len(targets):
        return "FAIL", f"{proved} of {len(targets)} partitions proved, {log}"
    return "PASS", f"all {len(targets)} partitions proved, {log}"


def main():
    parser = argparse.ArgumentParser(description="Prove mutant rows equivalent to the RTL.")
    parser.add_argument("ids", nargs="+", help="row ids, each with its own .eqy file")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per row")
    args = parser.parse_args()
    repo_root = Path.cwd().resolve()

    try:
        rows = {row["id"]: row for row in read_table(args.table).rows}
    except (DrawError, OSError) as error:
        print(f"equiv: {error}", file=sys.stderr)
        return 2

    failed = []
    for identifier in args.ids:
        if identifier not in rows:
            print(f"equiv: {identifier} is not a row of {args.table}")
            failed.append(identifier)
            continue
        status, detail = prove(rows[identifier], repo_root, Path(args.out).resolve(),
                               args.jobs, args.timeout)
        print(f"equiv: {identifier} {status} ({detail})", flush=True)
        if status != "PASS":
            failed.append(identifier)

    if failed:
        print(f"equiv: not proved: {', '.join(failed)}")
        return 1
    print(f"equiv: {len(args.ids)} rows proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
