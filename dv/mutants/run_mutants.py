#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : Runs the tests against planted RTL faults
# =============================================================================
"""Run the tests against the planted faults of the mutant table.

Results per row:

  killed    the target failed through a check, an assertion or a watchdog
  survived  the target passed
  timeout   the wall-clock limit ran out (counted with the survivors)
  no-build  the copy did not compile (no kill, the row must leave the table)
  lint      only the lint step of the target failed (no kill)
  error     the target failed with no check, assertion or watchdog named
  stale     the old text is gone from the file
  skipped   the target fails without a fault (counted as failed)
  equivalent  the target passed and the eqy proof named in the waiver closed

A waiver that starts with "eqy:" names a proof in dv/mutants/eqy/<id>.eqy
that is run on every survivor of that row. Only a closed proof accepts the
row, and such rows do not count against the waivers.

A row whose old text has left its recorded line is applied where the text
is now. When the text occurs more than once, the occurrence is taken that
held the row at its draw (the same rank, found through the commit that
added the row), or else the one nearest the recorded line. The result line
names the line used.

The last line is "N passed, M failed", where passed counts killed rows and
failed counts the others, stale, skipped and no-build rows included. The
exit status is non-zero when any row is not killed, unless the row carries a
waiver.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "target", "operator", "waiver"]
COPIED = ["rtl", "dv", "syn", "include", "Makefile"]
MAX_WAIVERS = 2
PROOF_TAG = "eqy:"
EQY_DONE = re.compile(r"DONE \((PASS|FAIL|UNKNOWN|ERROR)\b")

# The count may follow the target name, as in "test-mmse-chan: 3 passed, 0 failed".
SUMMARY = re.compile(r"^(?:[\w-]+: )?(\d+) passed, (\d+) failed$")

# build failures: Verilator or the C++ compiler refused the copy
BUILD_ERROR = re.compile(r"Exiting due to|\.(cpp|h):\d+:\d+: error:")

# failures that come from the tests: checks, assertions, mismatches, watchdogs
KILL_EVIDENCE = re.compile(
    r"^(FAIL|ERROR|MISMATCH)\b|MISMATCH|Assertion failed|%Error: .*\.sv:\d+|%Fatal|"
    r"watchdog|time-out|no entry for \d+ cycles|did not finish|never issued|"
    r"^\s*error\b|collision assertion did not fire|: \d+ passed, [1-9]\d* failed$",
    re.IGNORECASE)

# exit status of timeout(1) inside a target
INNER_TIMEOUT = re.compile(r"(exit|status) 124\b")

LINT_FAILURE = re.compile(r"^FAIL lint\b")

# Every build of a run is compiled once, so the generated C++ gets little
# optimization. Command-line variables reach the make that Verilator starts.
# MUTANT drops the unit lint that some targets run first, because a lint
# failure is no kill.
MAKE_VARIABLES = ["BUILD=build", "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "MUTANT=1"]

# =============================================================================
# Table
# =============================================================================


def read_table(path):
    rows = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                sys.exit(f"run_mutants: {path}:{number}: unexpected columns")
            continue
        if len(fields) == len(COLUMNS) - 1:
            fields.append("")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run_mutants: {path}:{number}: expected {len(COLUMNS)} fields, "
                     f"found {len(fields)}")
        row = dict(zip(COLUMNS, fields))
        row["raw"] = raw
        if not row["line"].isdigit():
            sys.exit(f"run_mutants: {path}:{number}: bad line number {row['line']}")
        rows.append(row)
    return rows


# =============================================================================
# Copies and runs
# =============================================================================


def make_copy(root, destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, destination / name,
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif source.is_file():
            shutil.copy2(source, destination / name)
        else:
            raise FileNotFoundError(source)


def holds_old(text, row):
    return text.split("//", 1)[0].strip() == row["old"]


def drawn_rank(root, table, row):
    """Rank of the row's line among the lines holding its old text when the row
    was drawn, as (rank, count), or None without that history."""
    try:
        commits = subprocess.run(
            ["git", "-C", str(root), "log", "--reverse", "--format=%H", "-S", row["raw"],
             "--", str(table)], capture_output=True, text=True, check=True).stdout.split()
        if not commits:
            return None
        text = subprocess.run(["git", "-C", str(root), "show", f"{commits[0]}:{row['file']}"],
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    found = [number for number, line in enumerate(text.split("\n"), 1) if holds_old(line, row)]
    recorded = int(row["line"])
    if recorded not in found:
        return None
    return found.index(recorded), len(found)


def apply_fault(copy, row):
    """Apply the row's change to the copy, return (line used, how, None or why stale)."""
    path = copy / row["file"]
    if not path.is_file():
        return 0, "", f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    recorded = int(row["line"])
    how = ""
    found = [number for number in range(1, len(lines) + 1) if holds_old(lines[number - 1], row)]
    if recorded in found:
        number = recorded
    elif not found:
        return 0, "", f"{row['file']}:{recorded} old text is gone from the file"
    elif len(found) == 1:
        number = found[0]
        how = "moved"
    elif row.get("rank") and row["rank"][1] == len(found):
        number = found[row["rank"][0]]
        how = f"occurrence {row['rank'][0] + 1} of {len(found)} as drawn"
    else:
        # The rank at the draw is unknown or the count has changed, so the
        # nearest occurrence is the best guess.
        number = min(found, key=lambda candidate: (abs(candidate - recorded), candidate))
        how = f"nearest of lines {', '.join(str(candidate) for candidate in found)}"
    current = lines[number - 1]
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return number, how, None


def run_target(copy, target, limit, log_path):
    """Run one make target in a copy, return (status, seconds, timed_out)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            ["make", "--no-print-directory", "-C", str(copy), target, *MAKE_VARIABLES],
            stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
            env={**os.environ, "MAKEFLAGS": ""})
        try:
            status = process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = -1
            timed_out = True
    return status, time.monotonic() - start, timed_out


def build_failed(copy):
    """True when a build log of the copy names a compile error."""
    for log in (copy / "build").rglob("build*.log"):
        for line in log.read_text(errors="replace").splitlines():
            if BUILD_ERROR.search(line):
                return True
    return False


def named_logs(copy, output):
    """Simulation logs that the target output points at (see <log>)."""
    lines = []
    for name in sorted({match for line in output for match in re.findall(r"see (\S+\.log)", line)}):
        path = copy / name
        if path.is_file():
            lines.extend(path.read_text(errors="replace").splitlines())
    return lines


def classify(copy, status, timed_out, log_path):
    """Return (result, evidence) for one finished run."""
    output = log_path.read_text(errors="replace").splitlines()
    if timed_out:
        return "timeout", "wall-clock limit"
    summary = [line for line in output if SUMMARY.match(line)]
    if status == 0:
        if summary and SUMMARY.match(summary[-1]).group(2) == "0":
            return "survived", summary[-1]
        return "error", "target passed without a summary line"
    if build_failed(copy):
        return "no-build", "compile error, see build logs"
    # A test that ran out of time kills nothing, but another test of the same
    # target may still have failed through a check.
    evidence = [line.strip() for line in output + named_logs(copy, output)
                if KILL_EVIDENCE.search(line) and not LINT_FAILURE.match(line)
                and not INNER_TIMEOUT.search(line)]
    if evidence:
        return "killed", evidence[0][:160]
    if any(INNER_TIMEOUT.search(line) for line in output):
        return "timeout", next(line for line in output if INNER_TIMEOUT.search(line))
    if any(LINT_FAILURE.match(line) for line in output):
        return "lint", next(line for line in output if LINT_FAILURE.match(line))
    return "error", f"target failed (status {status}) with no check named"


def run_proof(root, build, row, limit):
    """Run the row's equivalence proof on its copy, return (closed, evidence)."""
    config = root / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    if not config.is_file():
        return False, f"no proof file {config.name}"
    work = build / f"{row['id']}_eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    (work / "gold").symlink_to(root)
    (work / "gate").symlink_to(build / row["id"])
    log_path = build / f"{row['id']}_eqy.log"
    with open(log_path, "w") as log:
        try:
            subprocess.run(["eqy", "-f", str(config), "-d", "proof", "-j", "2"], cwd=work,
                           stdout=log, stderr=subprocess.STDOUT, timeout=limit,
                           env={**os.environ, "TMPDIR": "/tmp"})
        except subprocess.TimeoutExpired:
            return False, "eqy ran out of time"
    done = [EQY_DONE.search(line) for line in log_path.read_text(errors="replace").splitlines()]
    done = [match.group(1) for match in done if match]
    if not done:
        return False, f"eqy gave no result, see {log_path.name}"
    return done[-1] == "PASS", f"eqy {done[-1]}, see {log_path.name}"


def run_row(root, build, row, limit):
    copy = build / row["id"]
    log_path = build / f"{row['id']}.log"
    make_copy(root, copy)

    # The baseline's build goes in first with its times kept, so make rebuilds
    # only the parts of the target that read the changed file.
    built = build / "baseline" / row["target"] / "build"
    if built.is_dir():
        shutil.copytree(built, copy / "build", symlinks=True)
    line, how, stale = apply_fault(copy, row)
    if stale:
        shutil.rmtree(copy)
        return "stale", 0.0, stale, line
    row["how"] = how
    start = time.monotonic()
    status, seconds, timed_out = run_target(copy, row["target"], limit, log_path)
    result, evidence = classify(copy, status, timed_out, log_path)
    if result == "survived" and row["waiver"].startswith(PROOF_TAG):
        closed, proof = run_proof(root, build, row, limit)
        result = "equivalent" if closed else "survived"
        evidence = f"{evidence}; {proof}"
    return result, time.monotonic() - start, evidence, line


def run_baseline(root, build, target, limit):
    copy = build / "baseline" / target
    log_path = build / "baseline" / f"{target}.log"
    make_copy(root, copy)
    status, seconds, timed_out = run_target(copy, target, limit, log_path)
    result, evidence = classify(copy, status, timed_out, log_path)
    return result == "survived", seconds, evidence


def where(row, line):
    """The line a fault went in, with the recorded line when it moved."""
    if not line:
        return row["line"]
    if str(line) == row["line"]:
        return str(line)
    return f"{line} (recorded {row['line']}, {row.get('how') or 'moved'})"


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--unit", action="append", default=[], help="select rows by unit")
    parser.add_argument("--target", action="append", default=[],
                        help="select rows by test target (test-cmac or cmac)")
    parser.add_argument("--id", action="append", default=[], help="select rows by id")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=5400.0,
                        help="wall-clock limit of one run in seconds")
    parser.add_argument("--no-baseline", action="store_true",
                        help="assume every selected target passes without a fault")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed rows")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    table = pathlib.Path(args.table)
    if not (root / "rtl").is_dir() or not table.is_file():
        sys.exit("run_mutants: run from the repository root with the table in place")
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    rows = read_table(table)
    waivers = [row for row in rows
               if row["waiver"].strip() and not row["waiver"].startswith(PROOF_TAG)]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run_mutants: {len(waivers)} waivers in the table, at most {MAX_WAIVERS}")
    targets = {name if name.startswith("test-") else f"test-{name}" for name in args.target}
    selected = [row for row in rows
                if (not args.unit or row["unit"] in args.unit)
                and (not targets or row["target"] in targets)
                and (not args.id or row["id"] in args.id)]
    if not selected:
        sys.exit("run_mutants: no row selected")
    jobs = max(1, args.jobs)
    for row in selected:
        row["rank"] = drawn_rank(root, table, row)

    # Every copy is taken from one snapshot, so edits made to the product
    # during the campaign reach neither the baselines nor the faults.
    started = time.monotonic()
    snapshot = build / "snapshot"
    make_copy(root, snapshot)

    # Rows of a target start once that target has passed without a fault.
    # The targets with the most rows start first, because their rows take
    # longest as a whole.
    counts = collections.Counter(row["target"] for row in selected)
    passing = {target: args.no_baseline
               for target in sorted(counts, key=lambda target: (-counts[target], target))}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {}

        def submit_rows(target):
            for row in selected:
                if row["target"] != target:
                    continue
                if not passing[target]:
                    results[row["id"]] = ("skipped", 0.0, f"{target} fails without a fault", 0)
                    continue
                pending[pool.submit(run_row, snapshot, build, row, args.timeout)] = ("row", row)

        for target in passing:
            if args.no_baseline:
                submit_rows(target)
            else:
                pending[pool.submit(run_baseline, snapshot, build, target, args.timeout)] = (
                    "baseline", target)

        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "baseline":
                    try:
                        ok, seconds, evidence = future.result()
                    except Exception as error:
                        ok, seconds, evidence = False, 0.0, f"runner: {error}"
                    passing[item] = ok
                    state = "passes" if ok else f"fails ({evidence})"
                    print(f"baseline {item} {state} in {seconds:.0f} s", flush=True)
                    submit_rows(item)
                    continue
                row = item
                try:
                    results[row["id"]] = future.result()
                except Exception as error:
                    results[row["id"]] = ("error", 0.0, f"runner: {error}", 0)
                result, seconds, evidence, line = results[row["id"]]
                if result in ("killed", "equivalent") and not args.keep:
                    shutil.rmtree(build / row["id"], ignore_errors=True)
                print(f"{row['id']} {result:<8} {row['target']:<15} {row['file']}:"
                      f"{where(row, line)} {row['operator']} ({seconds:.0f} s) {evidence}",
                      flush=True)

    # report, in table order
    killed = failed = 0
    with open(build / "results.tsv", "w") as handle:
        handle.write("id\tresult\tunit\tkind\ttarget\tfile\tline\tused\toperator\tseconds\t"
                     "evidence\n")
        for row in selected:
            result, seconds, evidence, line = results[row["id"]]
            handle.write("\t".join([row["id"], result, row["unit"], row["kind"], row["target"],
                                    row["file"], row["line"], str(line or ""), row["operator"],
                                    f"{seconds:.0f}", evidence]) + "\n")
            if result in ("killed", "equivalent"):
                killed += 1
            elif not row["waiver"].strip() or result not in ("survived", "timeout"):
                failed += 1
            else:
                print(f"{row['id']} waived: {row['waiver']}")

    print(f"{len(selected)} rows in {time.monotonic() - started:.0f} s at -j {jobs}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
