#!/usr/bin/env python3
"""Run the mutant table against the tests that must catch each fault.

Every row whose unit is listed in enabled_units.txt is applied to its own copy of the source
tree under <build-dir>/<id>, and its test target is built and run there by make. The copy has
the same layout as the project, so the compiler cache (ccache, when it is on PATH) finds every
object that the fault does not change, and a row's build waits until the unmodified build of its
target has filled the cache. Each target is also run once without a fault, since a target that
already fails would appear to catch every fault.

A row's test is stopped at the first line in which the testbench reports a failing case or
check (FAIL_LINE below), since the target then fails whatever follows, and the row counts as
killed. That holds only while the target's run without a fault prints no such line, so a row
stopped early is run again to the end when the unmodified run's log has one.

Outcomes:
    KILLED            the test failed, by a check, an assertion or its cycle watchdog
    SURVIVED          the test passed with the fault in place
    NOT-KILLED-BUILD  the target did not build with the fault in place
    TIMEOUT           the build or the test ran past the wall-clock limit
    LINE-GONE         the old text is no longer in the file
    BASELINE-FAIL     the target fails without any fault
    EQUIVALENT        the test passed, but the row is listed in equivalent.tsv and its proof
                      command passed again in this run

A survivor listed in equivalent.tsv has its proof re-run here, and a proof that fails or is
undecided leaves the row SURVIVED. KILLED, EQUIVALENT, and SURVIVED for a row listed in
waivers.tsv (at most two rows, each with a reason) count as passed. Anything else fails the run.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "target"]
MAX_WAIVERS = 2
PROOF_COLUMNS = ["id", "method", "command", "reason"]
MOVED_COLUMNS = ["id", "file", "line", "reason"]

# Generated inputs of a target that do not depend on the RTL. A row's copy takes them from the
# unmodified build instead of running their generators again.
SHARED_INPUTS = {
    "test-be": ["be/cases"],
    "test-eng": ["fw", "engtb/cases"],
    "test-fe": ["fe/cases"],
}

# The testbenches' verdict lines for a failing case or check
FAIL_LINE = re.compile(r"^(case \S+: FAIL\b|  FAIL: \d+ errors|FAIL\b|  FAIL  )")


def read_rows(path, columns):
    rows = []
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == columns[0]:
                continue
            rows.append(dict(zip(columns, fields)))
    return rows


def read_units(path):
    with open(path) as listing:
        return [line.split("#")[0].strip() for line in listing if line.split("#")[0].strip()]


def make(target, tree, log_path, timeout, stop_at_failure=False):
    """Run one make target in a tree copy; return its exit code, None on time-out, or the
    failing line at which it was stopped."""
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    command = ["make", "--no-print-directory", "-C", tree, "RTL_DIR=rtl", "BUILD_DIR=build", target]
    with open(log_path, "a") as log, open(log_path) as reader:
        reader.seek(0, os.SEEK_END)
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        deadline = time.time() + timeout
        partial = ""
        while True:
            try:
                status = process.wait(timeout=0.5)
            except subprocess.TimeoutExpired:
                status = None
            if stop_at_failure:
                partial += reader.read()
                lines = partial.split("\n")
                partial = lines.pop()
                failing = next((line for line in lines if FAIL_LINE.match(line)), None)
                if failing is not None and status is None:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return failing.strip()
            if status is not None:
                return status
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return None


def has_fail_line(log_path):
    """True when a log holds a line that would stop a row's test."""
    if not os.path.exists(log_path):
        return True
    with open(log_path, errors="replace") as log:
        return any(FAIL_LINE.match(line) for line in log)


def copy_tree(work, build_dir):
    """Copy the source tree into work, leaving out git and the build folders."""
    skip = {".git", "build"}
    inside = os.path.relpath(build_dir, ROOT)
    if not inside.startswith(".."):
        skip.add(inside.split(os.sep)[0])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for entry in sorted(os.listdir(ROOT)):
        if entry in skip:
            continue
        source = os.path.join(ROOT, entry)
        if os.path.isdir(source) and not os.path.islink(source):
            shutil.copytree(source, os.path.join(work, entry), symlinks=True)
        else:
            shutil.copy2(source, os.path.join(work, entry), follow_symlinks=False)


def share_inputs(target, source_build, work):
    """Copy the target's generated inputs from the unmodified build, keeping their times so that
    make finds them up to date."""
    for folder in SHARED_INPUTS.get(target, []):
        source = os.path.join(source_build, folder)
        copy = os.path.join(work, "build", folder)
        if not os.path.isdir(source):
            continue

        # Leave a folder that changed during the copy to make, which then generates it again
        try:
            shutil.copytree(source, copy, symlinks=True, dirs_exist_ok=True)
        except (shutil.Error, OSError):
            shutil.rmtree(copy, ignore_errors=True)


def use_compiler_cache(build_dir):
    """Let Verilator's builds share objects through ccache within this run."""
    if os.environ.get("OBJCACHE") is not None or shutil.which("ccache") is None:
        return os.environ.get("OBJCACHE") or "off (ccache is not on PATH)"
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", os.path.join(build_dir, "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", ROOT)
    return f"ccache in {os.environ['CCACHE_DIR']}"


def apply_fault(row, rtl_copy):
    """Replace the row's old line in the copy; return a note, or None if the line is gone."""
    path = os.path.join(rtl_copy, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as source:
        lines = source.read().split("\n")
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    wanted = int(row["line"]) - 1
    index = min(matches, key=lambda candidate: abs(candidate - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return "" if index == wanted else f" (line moved to {index + 1})"


def run_proof(proof, build_dir, timeout):
    """Run a recorded proof command into the row's build folder; return (passed, note)."""
    work = os.path.join(build_dir, proof["id"], "equiv")
    command = shlex.split(proof["command"]) + ["--build-dir", work]
    log_path = os.path.join(build_dir, proof["id"], "proof.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, " (proof timed out)"
    if status == 0:
        return True, f" (proved by {proof['method']})"
    reason = "counterexample" if status == 1 else "undecided"
    return False, f" (proof {reason}, see {os.path.relpath(log_path, ROOT)})"


def run_row(row, build_dir, timeout, proof=None, moved=None, stop_at_failure=True, source_build=None):
    """Return the outcome, a note, the seconds taken and whether the test was stopped early."""
    started = time.time()
    if moved is not None:
        row = dict(row, file=moved["file"], line=moved["line"])
    work = os.path.join(build_dir, row["id"])
    copy_tree(work, build_dir)
    note = apply_fault(row, os.path.join(work, "rtl"))
    if note is None:
        return "LINE-GONE", "", 0.0, False
    if source_build is not None:
        share_inputs(row["target"], source_build, work)
    status = make(row["target"] + ".build", work, os.path.join(work, "build.log"), timeout)
    if status is None:
        return "TIMEOUT", note, time.time() - started, False
    if status != 0:
        return "NOT-KILLED-BUILD", note, time.time() - started, False
    status = make(row["target"], work, os.path.join(work, "test.log"), timeout, stop_at_failure)
    if status is None:
        return "TIMEOUT", note, time.time() - started, False
    if isinstance(status, str):
        return "KILLED", note + f" (stopped at: {status[:60]})", time.time() - started, True
    if status != 0:
        return "KILLED", note, time.time() - started, False

    # Re-run the equivalence proof of a listed survivor
    if proof is not None:
        proved, proof_note = run_proof(proof, build_dir, timeout)
        return ("EQUIVALENT" if proved else "SURVIVED"), note + proof_note, time.time() - started, False
    return "SURVIVED", note, time.time() - started, False


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "enabled_units.txt"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--equivalent", default=os.path.join(HERE, "equivalent.tsv"))
    parser.add_argument("--moved", default=os.path.join(HERE, "moved.tsv"))
    parser.add_argument("--baseline-from", help="take each target's unmodified result from the "
                        "<target>.status files that a test run beside this one writes into this folder")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per build and per test")
    parser.add_argument("--only", nargs="*", help="run just these row ids")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)

    units = read_units(args.units)
    if not units:
        print(f"mutants: no unit is enabled yet in {os.path.relpath(args.units, ROOT)}, so no mutant runs")
        return 0

    rows = [row for row in read_rows(args.table, COLUMNS) if row["unit"] in units]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    empty = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if empty and not args.only:
        print(f"mutants: FAIL, enabled units without rows: {' '.join(empty)}")
        return 1

    waivers = read_rows(args.waivers, ["id", "reason"])
    waived = {waiver["id"] for waiver in waivers if waiver.get("reason", "").strip()}
    if len(waivers) > MAX_WAIVERS or len(waived) != len(waivers):
        print(f"mutants: FAIL, {args.waivers} must hold at most {MAX_WAIVERS} rows, each with a reason")
        return 1

    proofs = {}
    for proof in read_rows(args.equivalent, PROOF_COLUMNS) if os.path.exists(args.equivalent) else []:
        if not all(proof.get(column, "").strip() for column in PROOF_COLUMNS) or proof["id"] not in proof["command"].split():
            print(f"mutants: FAIL, {args.equivalent} row {proof['id']} needs a method, a command naming the row and a reason")
            return 1
        proofs[proof["id"]] = proof

    # Follow lines that moved when a module was split
    moved = {}
    for entry in read_rows(args.moved, MOVED_COLUMNS) if os.path.exists(args.moved) else []:
        if not all(entry.get(column, "").strip() for column in MOVED_COLUMNS):
            print(f"mutants: FAIL, {args.moved} row {entry['id']} needs a file, a line and a reason")
            return 1
        moved[entry["id"]] = entry

    print(f"mutants: {len(rows)} rows for {' '.join(units)}, {args.jobs} at a time")
    os.makedirs(build_dir, exist_ok=True)

    # Start the longest rows first, because the run ends with its longest row. A waived row runs
    # its whole target, while most others stop within seconds at their first failing case.
    per_target = {}
    for row in rows:
        per_target[row["target"]] = per_target.get(row["target"], 0) + 1
    rows.sort(key=lambda row: (row["id"] not in waived, row["target"].endswith("-smoke"), -per_target[row["target"]],
                               row["target"], row["id"]))
    targets = sorted(per_target, key=lambda target: (target.endswith("-smoke"), -per_target[target], target))
    print(f"mutants: compiler cache {use_compiler_cache(build_dir)}", flush=True)

    started_at = time.time()
    built = {target: threading.Event() for target in targets}
    verdicts = {}

    # Build and run each target once without a fault, in a tree copy laid out like a row's
    def own_baseline(target):
        work = os.path.join(build_dir, "baseline-" + target)
        copy_tree(work, build_dir)
        log = os.path.join(work, "test.log")
        started = time.time()
        try:
            status = make(target + ".build", work, log, args.timeout)
        finally:
            built[target].set()
        if status == 0:
            status = make(target, work, log, args.timeout)
        print(f"mutants: baseline {target}: {'pass' if status == 0 else 'FAIL, see ' + log} "
              f"({time.time() - started:.0f} s)", flush=True)
        return status == 0

    # Take the verdict from the test run beside this one, whose build and result files are
    # written after this run started
    def fresh(path):
        return os.path.exists(path) and os.path.getmtime(path) >= started_at - 1

    def baseline_from_tests(target):
        status_path = os.path.join(args.baseline_from, f"{target}.status")
        built_path = os.path.join(args.baseline_from, f"{target}.built")
        deadline = started_at + 2 * args.timeout
        while time.time() < deadline:
            if fresh(built_path) or fresh(status_path):
                built[target].set()
            if fresh(status_path):
                with open(status_path) as status_file:
                    verdict = status_file.read().strip()
                print(f"mutants: baseline {target}: {'pass' if verdict == 'pass' else 'FAIL'} "
                      f"(from the test run, {status_path})", flush=True)
                return verdict == "pass"
            time.sleep(2)
        built[target].set()
        print(f"mutants: baseline {target}: FAIL, no result in {status_path}", flush=True)
        return False

    def baseline_log(target):
        if args.baseline_from:
            return os.path.join(args.baseline_from, f"{target}.log")
        return os.path.join(build_dir, "baseline-" + target, "test.log")

    # The unmodified build of a target, whose generated inputs the rows reuse
    def source_build(target):
        if args.baseline_from:
            return os.path.dirname(os.path.abspath(args.baseline_from))
        return os.path.join(build_dir, "baseline-" + target, "build")

    passed = 0
    failed = 0
    outcomes = {}
    full_runs = set()
    watchers = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(targets)))
    waived_rows = sum(1 for row in rows if row["id"] in waived)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + waived_rows) as pool:
        running = set()
        if args.baseline_from:
            for target in targets:
                verdicts[target] = watchers.submit(baseline_from_tests, target)
        else:
            for target in targets:
                verdicts[target] = pool.submit(own_baseline, target)
                running.add(verdicts[target])

        # Start a row once its target's unmodified build is done and a place is free. A waived
        # row runs its whole target, so it is the longest row of its target and starts at once,
        # beside the others. A row is judged once its target's verdict is in.
        pending = list(rows)
        futures = {}
        finished = []
        beside = set()
        while pending or futures or finished:
            while True:
                ready = [row for row in pending if built[row["target"]].is_set()]
                row = next((row for row in ready if row["id"] in waived), None)
                if row is None and ready and len(running - beside) < args.jobs:
                    row = ready[0]
                if row is None:
                    break
                pending.remove(row)
                future = pool.submit(run_row, row, build_dir, args.timeout, proofs.get(row["id"]),
                                     moved.get(row["id"]), row["id"] not in full_runs, source_build(row["target"]))
                futures[future] = row
                running.add(future)
                if row["id"] in waived:
                    beside.add(future)
            if running or futures:
                done, _ = concurrent.futures.wait(running | set(futures), timeout=2,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            else:
                time.sleep(2)
                done = set()
            running -= {future for future in running if future.done()}
            beside -= {future for future in beside if future.done()}
            for future in [future for future in done if future in futures]:
                finished.append((futures.pop(future), future.result()))

            for item in [item for item in finished if verdicts[item[0]["target"]].done()]:
                finished.remove(item)
                row, (outcome, note, seconds, stopped) = item

                # Run a row again to the end when the target prints failing lines without a fault
                if stopped and has_fail_line(baseline_log(row["target"])):
                    full_runs.add(row["id"])
                    pending.insert(0, row)
                    continue

                # A row of a target that fails without a fault proves nothing
                if not verdicts[row["target"]].result():
                    outcome, note = "BASELINE-FAIL", ""
                outcomes[row["id"]] = outcome
                ok = outcome in ("KILLED", "EQUIVALENT") or (outcome == "SURVIVED" and row["id"] in waived)
                passed += ok
                failed += not ok
                waiver_note = " (waived)" if outcome == "SURVIVED" and row["id"] in waived else ""
                place = moved[row["id"]] if row["id"] in moved else row
                print(f"{row['id']} {outcome}{waiver_note} {place['file']}:{place['line']}{note} "
                      f"{row['class']} {row['target']} ({seconds:.0f} s)", flush=True)
        for target in targets:
            verdicts[target].result()
    watchers.shutdown()
    print(f"mutants: {len(rows)} rows in {time.time() - started_at:.0f} s", flush=True)

    counts = {}
    for outcome in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    equivalent = counts.get("EQUIVALENT", 0)
    waived_count = sum(1 for key, outcome in outcomes.items() if outcome == "SURVIVED" and key in waived)
    print(f"mutants: {passed} passed as {counts.get('KILLED', 0)} killed, {equivalent} proved equivalent "
          f"and {waived_count} waived")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
