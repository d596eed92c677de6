#!/usr/bin/env python3
"""Run the mutant table: apply each fault to a copy of the RTL and run its unit testbench."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

COPIED = ("rtl", "dv", "formal", "scripts", "sw")
BUILD_FAILED = 3
CHECK_FAILED = re.compile(r"^(FAIL|ERROR)\b|\bFAIL(ED)?\b|\bERROR\b|Assertion failed|[Ww]atchdog|"
                          r"TIMEOUT|^[0-9]+ passed, [1-9][0-9]* failed", re.MULTILINE)
CRASHED = re.compile(r"Segmentation fault|core dumped|Aborted \(|terminate called|Bus error")


def load_rows(table):
    rows = []
    for number, text in enumerate(pathlib.Path(table).read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 8:
            raise SystemExit(f"mutants: {table}:{number} has {len(fields)} fields, not 8")
        ident, path, line, klass, old, new, test, resolution = fields
        rows.append(dict(id=ident, path=path, line=int(line), klass=klass, old=old, new=new,
                         test=test, resolution=resolution))
    return rows


def locate(row, root):
    """Find the row's line in the current RTL: its own number, else the nearest exact match."""
    target = root / row["path"]
    if not target.exists():
        return None
    lines = target.read_text().splitlines()
    if row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]:
        return row["line"]
    matches = [n for n, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda n: abs(n - row["line"]))


def update_lines(table, root):
    """Rewrite the line number of every moved row, leaving its text as it is."""
    lines = pathlib.Path(table).read_text().splitlines()
    for index, text in enumerate(lines):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        row = dict(path=fields[1], line=int(fields[2]), old=fields[4])
        line = locate(row, root)
        if line is not None and line != row["line"]:
            fields[2] = str(line)
            lines[index] = "\t".join(fields)
            print(f"mutant {fields[0]}: line number set to {line}")
    pathlib.Path(table).write_text("\n".join(lines) + "\n")


def make_copy(row, root, work, line):
    copy = work / "tree"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in COPIED:
        if (root / folder).exists():
            shutil.copytree(root / folder, copy / folder, symlinks=True)

    # Apply the fault to the copy only
    target = copy / row["path"]
    lines = target.read_text().splitlines(keepends=True)
    lines[line - 1] = lines[line - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return copy


def run_process(command, env, cwd, timeout, log):
    """Run a command in its own process group and stop the whole group on a time-out."""
    with open(log, "w") as out:
        process = subprocess.Popen(command, env=env, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop_session(process.pid)
            process.wait()
            return None


def stop_session(session):
    """Kill every process of a session that this script started, whatever its group."""
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            try:
                os.kill(int(stat.parent.name), signal.SIGKILL)
            except OSError:
                pass


def run_test(row, copy, work, timeout):
    env = dict(os.environ, DTX_ROOT=str(copy), BUILD_DIR=str(work / "obj"))
    log = work / "run.log"
    status = run_process(["bash", str(copy / "dv" / "unit" / row["test"] / "run.sh")], env,
                         str(copy), timeout, log)
    text = log.read_text(errors="replace")
    if status is None:
        return "timeout", f"no result within {timeout} s"
    if status == BUILD_FAILED:
        return "build-error", "the testbench did not build"
    if status == 0:
        return "survived", "every test passed"
    check = CHECK_FAILED.search(text)
    if check and not CRASHED.search(text):
        first = text[check.start():].splitlines()[0].strip()
        return "killed", first[:100]
    return "crash", f"exit status {status} without a failing check"


def run_proof(row, root, copy, work, timeout):
    """Prove the mutant equivalent with the row's eqy configuration."""
    config = root / row["resolution"].split()[1]
    if not config.exists():
        return "proof-missing", f"{config} is missing"
    text = config.read_text().replace("@GOLD@", str(root)).replace("@GATE@", str(copy))
    (work / "proof.eqy").write_text(text)
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM", "xterm"))
    status = run_process(["eqy", "-f", "-d", str(work / "eqy"), str(work / "proof.eqy")], env,
                         str(work), timeout, work / "proof.log")
    log = (work / "proof.log").read_text(errors="replace")
    if status is None:
        return "proof-timeout", f"no result within {timeout} s"
    if status == 0 and "Successfully proved designs equivalent" in log:
        return "equivalent", f"proved by {config.relative_to(root)}"
    return "proof-failed", f"eqy exit status {status}, see {work / 'proof.log'}"


def run_row(row, root, build, timeout):
    work = pathlib.Path(build) / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    line = locate(row, root)
    if line is None:
        return "line-gone", f"'{row['old']}' is no longer in {row['path']}", None
    moved = None if line == row["line"] else line
    copy = make_copy(row, root, work, line)
    if row["resolution"].startswith("equivalent"):
        status, detail = run_proof(row, root, copy, work, timeout)
    else:
        status, detail = run_test(row, copy, work, timeout)
    if status in ("killed", "equivalent", "survived"):
        shutil.rmtree(copy, ignore_errors=True)
    return status, detail, moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build") + "/mutants")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per row")
    parser.add_argument("--units", nargs="*", help="run only the rows of these testbenches")
    parser.add_argument("--only", nargs="*", help="run only these row ids")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--check-lines", action="store_true",
                        help="only report whether each row still applies to the RTL")
    parser.add_argument("--update-lines", action="store_true",
                        help="with --check-lines, write moved line numbers into the table")
    args = parser.parse_args()

    root = pathlib.Path.cwd().resolve()
    build = pathlib.Path(args.build).resolve()
    rows = load_rows(args.table)
    if args.units:
        rows = [r for r in rows if r["test"] in args.units]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("mutants: no row selected, so the run fails")
        return 1

    # Check that every row still finds its line after RTL changes
    if args.check_lines:
        gone = 0
        for row in rows:
            line = locate(row, root)
            if line is None:
                gone += 1
                print(f"mutant {row['id']}: no longer applies, '{row['old']}' is gone from {row['path']}")
            elif line != row["line"]:
                print(f"mutant {row['id']}: applies at line {line} of {row['path']} (table says {row['line']})")
            else:
                print(f"mutant {row['id']}: applies at line {line} of {row['path']}")
        print(f"mutants: {len(rows) - gone} rows apply, {gone} no longer apply")
        if args.update_lines:
            update_lines(args.table, root)
        return 0 if gone == 0 else 1

    # Each parallel row builds with its share of the compile threads
    os.environ.setdefault("CCACHE_DIR", str(build.parent / "ccache"))
    os.environ.setdefault("BUILD_JOBS", "1")

    print(f"mutants: {len(rows)} rows, {args.jobs} at a time", flush=True)
    start = time.time()

    def one(row):
        begin = time.time()
        sys.stdout.write(f"mutant {row['id']}: {row['path']}:{row['line']} ({row['klass']}) "
                         f"against {row['test']}, {row['resolution'].split(':')[0]}\n")
        sys.stdout.flush()
        status, detail, moved = run_row(row, root, build, args.timeout)
        return row, status, detail, moved, int(time.time() - begin)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(one, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, status, detail, moved, seconds = future.result()
            results.append((row, status, detail, moved))
            place = f" (now line {moved})" if moved else ""
            print(f"mutant {row['id']}: {status}{place} in {seconds} s: {detail}", flush=True)

    # A row passes when its test kills it, its proof holds or its waiver is written in the table
    passed = failed = 0
    gone = []
    for row, status, detail, moved in sorted(results, key=lambda r: r[0]["id"]):
        waived = row["resolution"].startswith("waived")
        if status in ("killed", "equivalent"):
            passed += 1
        elif status == "survived" and waived:
            passed += 1
            print(f"mutant {row['id']}: survives and is waived: {row['resolution']}")
        else:
            failed += 1
            if status == "line-gone":
                gone.append(row["id"])
            else:
                print(f"mutant {row['id']}: FAILED ({status})")
    for ident in gone:
        print(f"mutant {ident}: no longer applies because its line is gone; remove the row from the "
              "table and say so in the commit")
    print(f"mutants: {passed} passed, {failed} failed in {int(time.time() - start)} s")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
