#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the RTL and run the test that should catch it."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time


def load_rows(table):
    rows = []
    for text in pathlib.Path(table).read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        ident, path, line, klass, old, new, test = text.split("\t")[:7]
        rows.append(dict(id=ident, path=path, line=int(line), klass=klass, old=old, new=new,
                         test=test))
    return rows


def run_row(row, root, build, timeout):
    copy = pathlib.Path(build) / row["id"] / "tree"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "formal"):
        shutil.copytree(pathlib.Path(root) / folder, copy / folder)

    # Apply the fault to the copy only
    target = copy / row["path"]
    lines = target.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        return "line-gone", ""
    lines[row["line"] - 1] = lines[row["line"] - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    env = dict(os.environ, DTX_ROOT=str(copy), BUILD_DIR=str(pathlib.Path(build) / row["id"] / "obj"))
    script = copy / "dv" / "unit" / row["test"] / "run.sh"
    try:
        result = subprocess.run(["bash", str(script)], env=env, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", ""
    log = result.stdout + result.stderr
    (pathlib.Path(build) / row["id"] / "run.log").write_text(log)
    if "Exiting due to" in log or "make: ***" in log:
        return "build-error", log
    if result.returncode != 0:
        return "killed", log
    return "survived", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/mutants")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    waived = set()
    if pathlib.Path(args.waivers).exists():
        for text in pathlib.Path(args.waivers).read_text().splitlines():
            if text and not text.startswith("#"):
                waived.add(text.split("\t")[0])

    rows = load_rows(args.table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    killed = failed = 0

    def one(row):
        start = time.time()
        status, _ = run_row(row, root, args.build, args.timeout)
        return row, status, int(time.time() - start)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row in rows:
            print(f"mutant {row['id']}: {row['path']}:{row['line']} ({row['klass']}) "
                  f"against {row['test']}", flush=True)
        for row, status, seconds in pool.map(one, rows):
            if status == "killed":
                killed += 1
            elif status == "survived" and row["id"] in waived:
                status = "survived, waived"
                killed += 1
            else:
                failed += 1
            print(f"mutant {row['id']}: {status} in {seconds}s", flush=True)
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
