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

The target column holds a make target, optionally followed by "@" and a
comma-separated selection of that target's tests (test-issue@lanes4 or
test-top-mutant@smoke:1,faults:1). The selection reaches make as
MUTANT_TESTS, with the commas turned into spaces, and a target that honours
it runs only those tests. Every distinct target string gets its own
baseline.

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
import threading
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

BASELINE_MAKE = pathlib.Path(__file__).resolve().parent / "baseline_make.py"

# Every build of a run is compiled once, so the generated C++ gets little
# optimization. Command-line variables reach the make that Verilator starts.
# MUTANT drops the unit lint that some targets run first, because a lint
# failure is no kill. Rows run side by side, so a unit build and the
# complex MAC build take two jobs rather than one per core. Verilator writes
# one C++ file per part of the model instead of grouping them, so that a
# row recompiles only the parts that its fault changed.
MAKE_VARIABLES = ["BUILD=build", "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "MUTANT=1",
                  "UNIT_BUILD_JOBS=2", "CMAC_JOBS=2", "VERILATOR=verilator --output-groups 0"]

# eqy jobs of one proof
PROOF_JOBS = 2

# =============================================================================
# Table
# =============================================================================


def split_target(target):
    """Return (make target, list of selected tests) of a target column."""
    name, _, selection = target.partition("@")
    return name, [test for test in selection.split(",") if test]


def target_folder(target):
    """Folder name of a target string, free of the selection separators."""
    return re.sub(r"[^\w.-]", "_", target)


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
        # The target column changes when a row gets a shorter test, so the
        # draw is found through the columns up to the new text.
        row["drawn"] = "\t".join(fields[:COLUMNS.index("new") + 1])
        if not row["line"].isdigit():
            sys.exit(f"run_mutants: {path}:{number}: bad line number {row['line']}")
        name, selection = split_target(row["target"])
        if not name or ("@" in row["target"] and not selection):
            sys.exit(f"run_mutants: {path}:{number}: bad target {row['target']}")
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
            ["git", "-C", str(root), "log", "--reverse", "--format=%H", "-S", row["drawn"],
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


def run_process(command, log_path, limit, cwd=None, env=None):
    """Run a command in its own session, return (status, CPU seconds, peak RSS
    in MB, timed_out).

    The CPU time is user and system time of the command and every process
    below it that was waited for, which covers make and its compilers. The
    peak RSS is that of the largest single process among them."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() - start > limit:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                timed_out = True
                break
            time.sleep(0.5)
        # reaped by wait4, so Popen must not wait for it again
        process.returncode = -1
    code = -1 if timed_out else os.waitstatus_to_exitcode(status)
    return code, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024, timed_out


def run_target(copy, target, limit, log_path, baseline=None):
    """Run one make target in a copy, return (status, seconds, CPU seconds, peak RSS
    in MB, timed_out).

    With the fault-free build folder that the copy's build came from, the make
    that Verilator starts gives unchanged generated files their old times."""
    name, selection = split_target(target)
    variables = [*MAKE_VARIABLES]
    if selection:
        variables.append(f"MUTANT_TESTS={' '.join(selection)}")
    environment = {**os.environ, "MAKEFLAGS": ""}
    if baseline is not None:
        environment.update({"MAKE": str(BASELINE_MAKE), "MUTANT_COPY_BUILD": str(copy / "build"),
                            "MUTANT_BASELINE_BUILD": str(baseline)})
    start = time.monotonic()
    status, cpu, rss, timed_out = run_process(
        ["make", "--no-print-directory", "-C", str(copy), name, *variables], log_path, limit,
        env=environment)
    return status, time.monotonic() - start, cpu, rss, timed_out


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
    """Run the row's equivalence proof on its copy, return (closed, evidence, CPU seconds,
    peak RSS in MB)."""
    config = root / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    if not config.is_file():
        return False, f"no proof file {config.name}", 0.0, 0.0
    work = build / f"{row['id']}_eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    (work / "gold").symlink_to(root)
    (work / "gate").symlink_to(build / row["id"])
    log_path = build / f"{row['id']}_eqy.log"
    _, cpu, rss, timed_out = run_process(
        ["eqy", "-f", str(config), "-d", "proof", "-j", str(PROOF_JOBS)], log_path, limit,
        cwd=work, env={**os.environ, "TMPDIR": "/tmp"})
    if timed_out:
        return False, "eqy ran out of time", cpu, rss
    done = [EQY_DONE.search(line) for line in log_path.read_text(errors="replace").splitlines()]
    done = [match.group(1) for match in done if match]
    if not done:
        return False, f"eqy gave no result, see {log_path.name}", cpu, rss
    return done[-1] == "PASS", f"eqy {done[-1]}, see {log_path.name}", cpu, rss


def run_row(root, build, row, limit):
    copy = build / row["id"]
    log_path = build / f"{row['id']}.log"
    make_copy(root, copy)

    # The baseline's build goes in first with its times kept, so make rebuilds
    # only the parts of the target that read the changed file.
    built = build / "baseline" / target_folder(row["target"]) / "build"
    if built.is_dir():
        shutil.copytree(built, copy / "build", symlinks=True)
    else:
        built = None
    line, how, stale = apply_fault(copy, row)
    if stale:
        shutil.rmtree(copy)
        return "stale", 0.0, 0.0, 0.0, stale, line
    row["how"] = how
    start = time.monotonic()
    status, seconds, cpu, rss, timed_out = run_target(copy, row["target"], limit, log_path,
                                                      built)
    result, evidence = classify(copy, status, timed_out, log_path)
    if result == "survived" and row["waiver"].startswith(PROOF_TAG):
        closed, proof, proof_cpu, proof_rss = run_proof(root, build, row, limit)
        result = "equivalent" if closed else "survived"
        evidence = f"{evidence}; {proof}"
        cpu += proof_cpu
        rss = max(rss, proof_rss)
    return result, time.monotonic() - start, cpu, rss, evidence, line


class Budget:
    """Memory that the runs side by side may take, in MB.

    A run is charged the largest peak RSS seen so far in runs of its make
    target, or a first guess before one has finished. A run starts when its
    charge fits or when nothing else runs."""

    FIRST_GUESS = 1500.0

    def __init__(self, limit):
        self.limit = limit
        self.used = 0.0
        self.largest = {}

    def take(self, target, busy):
        share = self.largest.get(split_target(target)[0], self.FIRST_GUESS)
        if self.limit and busy and self.used + share > self.limit:
            return None
        self.used += share
        return share

    def give(self, target, share, rss):
        self.used -= share
        name = split_target(target)[0]
        self.largest[name] = max(self.largest.get(name, 0.0), rss)


BUILD_LOCKS = collections.defaultdict(threading.Lock)
BUILD_LOCKS_GUARD = threading.Lock()


def run_baseline(root, build, target, limit):
    copy = build / "baseline" / target_folder(target)
    log_path = build / "baseline" / f"{target_folder(target)}.log"
    name, _ = split_target(target)

    # Baselines of one make target with different selections build the same
    # simulators, so they run one at a time and each later one starts from
    # the build of the first that passed.
    shared = build / "baseline" / f"{name}.build"
    with BUILD_LOCKS_GUARD:
        lock = BUILD_LOCKS[name]
    with lock:
        make_copy(root, copy)
        if shared.is_dir():
            shutil.copytree(shared, copy / "build", symlinks=True)
        status, seconds, cpu, rss, timed_out = run_target(
            copy, target, limit, log_path, shared if shared.is_dir() else None)
        result, evidence = classify(copy, status, timed_out, log_path)
        if result == "survived" and not shared.is_dir() and (copy / "build").is_dir():
            shutil.copytree(copy / "build", shared, symlinks=True)
    # A selection that names no test of the target passes nothing.
    if result == "survived" and SUMMARY.match(evidence).group(1) == "0":
        return False, seconds, cpu, rss, f"no test ran ({evidence})"
    return result == "survived", seconds, cpu, rss, evidence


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
                        help="select rows by test target, with or without its selection "
                             "(test-issue, issue or test-issue@lanes4)")
    parser.add_argument("--id", action="append", default=[], help="select rows by id")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=5400.0,
                        help="wall-clock limit of one run in seconds")
    parser.add_argument("--memory", type=float, default=0.0,
                        help="memory budget of the runs side by side in MB, 0 for none")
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
                and (not targets or row["target"] in targets
                     or split_target(row["target"])[0] in targets)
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
    # Longer work starts first, so that the campaign does not end on one long
    # row: the targets of rows with a proof, then the targets with the most
    # rows. Among rows, those with a proof and those that run a whole target
    # go first.
    counts = collections.Counter(row["target"] for row in selected)
    proofs = {row["target"] for row in selected if row["waiver"].startswith(PROOF_TAG)}
    passing = {target: args.no_baseline
               for target in sorted(counts, key=lambda target: (target not in proofs,
                                                                -counts[target], target))}

    def order(task):
        kind, item, _ = task
        if kind == "baseline":
            return (1,)
        return (0 if item["waiver"].startswith(PROOF_TAG) else 2, "@" in item["target"])

    results = {}
    total_cpu = 0.0
    peak_rss = 0.0
    ready = []
    running = {}
    budget = Budget(args.memory)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:

        def queue_rows(target):
            for row in (row for row in selected if row["target"] == target):
                if not passing[target]:
                    results[row["id"]] = ("skipped", 0.0, 0.0, 0.0,
                                          f"{target} fails without a fault", 0)
                    continue
                ready.append(("row", row, target))
            ready.sort(key=order)

        for target in passing:
            if args.no_baseline:
                queue_rows(target)
            else:
                ready.append(("baseline", target, target))

        while ready or running:
            # start what the job count and the memory budget allow, in order
            while ready and len(running) < jobs:
                kind, item, target = ready[0]
                share = budget.take(target, bool(running))
                if share is None:
                    break
                ready.pop(0)
                if kind == "baseline":
                    future = pool.submit(run_baseline, snapshot, build, item, args.timeout)
                else:
                    future = pool.submit(run_row, snapshot, build, item, args.timeout)
                running[future] = (kind, item, target, share)

            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, target, share = running.pop(future)
                if kind == "baseline":
                    try:
                        ok, seconds, cpu, rss, evidence = future.result()
                    except Exception as error:
                        ok, seconds, cpu, rss, evidence = (False, 0.0, 0.0, 0.0,
                                                           f"runner: {error}")
                    budget.give(target, share, rss)
                    passing[item] = ok
                    total_cpu += cpu
                    peak_rss = max(peak_rss, rss)
                    state = "passes" if ok else f"fails ({evidence})"
                    print(f"baseline {item} {state} in {seconds:.0f} s, CPU {cpu:.0f} s, "
                          f"RSS {rss:.0f} MB", flush=True)
                    queue_rows(item)
                    continue
                row = item
                try:
                    results[row["id"]] = future.result()
                except Exception as error:
                    results[row["id"]] = ("error", 0.0, 0.0, 0.0, f"runner: {error}", 0)
                result, seconds, cpu, rss, evidence, line = results[row["id"]]
                budget.give(target, share, rss)
                if result in ("killed", "equivalent") and not args.keep:
                    shutil.rmtree(build / row["id"], ignore_errors=True)
                total_cpu += cpu
                peak_rss = max(peak_rss, rss)
                print(f"{row['id']} {result:<8} {row['target']:<24} {row['file']}:"
                      f"{where(row, line)} {row['operator']} ({seconds:.0f} s, CPU {cpu:.0f} s, "
                      f"RSS {rss:.0f} MB) {evidence}", flush=True)

    # report, in table order
    killed = failed = 0
    with open(build / "results.tsv", "w") as handle:
        handle.write("id\tresult\tunit\tkind\ttarget\tfile\tline\tused\toperator\tseconds\t"
                     "cpu_seconds\trss_mb\tevidence\n")
        for row in selected:
            result, seconds, cpu, rss, evidence, line = results[row["id"]]
            handle.write("\t".join([row["id"], result, row["unit"], row["kind"], row["target"],
                                    row["file"], row["line"], str(line or ""), row["operator"],
                                    f"{seconds:.0f}", f"{cpu:.0f}", f"{rss:.0f}", evidence]) + "\n")
            if result in ("killed", "equivalent"):
                killed += 1
            elif (not row["waiver"].strip() or row["waiver"].startswith(PROOF_TAG)
                  or result not in ("survived", "timeout")):
                failed += 1
            else:
                print(f"{row['id']} waived: {row['waiver']}")

    print(f"{len(selected)} rows in {time.monotonic() - started:.0f} s at -j {jobs}, "
          f"CPU {total_cpu:.0f} s, largest process {peak_rss:.0f} MB")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
