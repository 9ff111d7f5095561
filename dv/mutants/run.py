#!/usr/bin/env python3
"""Run the mutants of the committed table, each on a copy of the tree."""

import argparse
import concurrent.futures
import csv
import difflib
import io
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = "dv/mutants/table.csv"
COPIED = ["rtl", "dv", "tools", "Makefile"]
MAX_WAIVERS = 2


def log(message):
    print(message, flush=True)


def git(*args):
    return subprocess.run(["git", "-C", ROOT] + list(args), capture_output=True, text=True)


def committed_rows():
    """Rows of the table as committed; refuse a table with local changes."""
    if git("ls-files", "--error-unmatch", TABLE).returncode != 0:
        sys.exit(f"{TABLE} is not committed: commit the table before any mutant runs")
    if git("diff", "--quiet", "HEAD", "--", TABLE).returncode != 0:
        sys.exit(f"{TABLE} has uncommitted changes: commit the table before any mutant runs")
    shown = git("show", "HEAD:" + TABLE)
    if shown.returncode != 0:
        sys.exit(f"cannot read {TABLE} from HEAD: {shown.stderr.strip()}")
    return list(csv.DictReader(io.StringIO(shown.stdout)))


def make_copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name))
        else:
            shutil.copy(source, folder)


def drawn_source(row):
    """The row's file as committed with the row, or None when the history lacks it."""
    key = ",".join([row["id"], row["unit"], row["file"], row["line"]]) + ","
    found = git("log", "--reverse", "--format=%H", "-S", key, "--", TABLE)
    commits = found.stdout.split()
    if found.returncode != 0 or not commits:
        return None
    shown = git("show", f"{commits[0]}:{row['file']}")
    if shown.returncode != 0:
        return None
    lines = shown.stdout.split("\n")
    line = int(row["line"]) - 1
    if not (0 <= line < len(lines) and lines[line].strip() == row["old"]):
        return None
    return lines


def locate(lines, row):
    """Index of the row's line in lines, or None when it is gone or ambiguous."""
    line = int(row["line"]) - 1
    # Follow the line through the edits since the draw, which also tells apart
    # lines that have since gained a twin of the same text
    drawn = drawn_source(row)
    if drawn is not None:
        matcher = difflib.SequenceMatcher(None, drawn, lines, autojunk=False)
        for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
            if tag == "equal" and old_start <= line < old_end:
                moved = new_start + line - old_start
                return moved if lines[moved].strip() == row["old"] else None
    # Otherwise take the text only where it is unique
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(folder, row):
    """Change the row's line in the copy; return a note, or None when the line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    line = locate(lines, row)
    if line is None:
        return None
    indent = lines[line][:len(lines[line]) - len(lines[line].lstrip())]
    lines[line] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return f"line {line + 1}"


def make(folder, target, timeout):
    """Run one make target in the copy; return its exit status."""
    command = ["make", "-C", folder, "--no-print-directory", target, "BUILD=build",
               f"TEST_TIMEOUT={timeout}"]
    with open(os.path.join(folder, "run.log"), "a") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode


def run_test(folder, test, timeout, simulator):
    """Build and run one unit test with the project's own rule."""
    name = test.split(".")[0]
    if simulator == "sim":
        built = make(folder, f"elab-unit-{name}-sim", timeout) == 0
    else:
        make(folder, os.path.join("build", "unit", name, "vl", "sim"), timeout)
        built = os.path.exists(os.path.join(folder, "build", "unit", name, "vl", "sim"))
    if not built:
        return "no build"
    make(folder, f"test-unit-{test}-{simulator}", timeout)
    result_file = os.path.join(folder, "build", "test", "results", f"unit-{test}-{simulator}")
    if not os.path.exists(result_file):
        return "not run"
    with open(result_file) as handle:
        result = handle.read().strip()
    if result == "PASS":
        return "passed"
    if "timed out" in result:
        return "timed out"
    if result.startswith("FAIL"):
        return "failed"
    return "unexpected: " + result


def baseline(work, test, timeout, simulator):
    folder = os.path.join(work, "baseline-" + test)
    make_copy(folder)
    return test, run_test(folder, test, timeout, simulator)


def mutant(work, row, timeout, simulator):
    folder = os.path.join(work, row["id"])
    make_copy(folder)
    where = apply(folder, row)
    if where is None:
        return row, "line gone", ""
    outcome = run_test(folder, row["test"], timeout, simulator)
    verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    return row, verdict, where


def proof_file(row):
    """The eqy file named by an 'equivalent (eqy): file' status, or None."""
    kind, _, name = row["status"].partition(":")
    if kind.strip() != "equivalent (eqy)" or not name.strip():
        return None
    return os.path.join(ROOT, "dv", "mutants", name.strip())


def prove(work, row):
    """Run the row's equivalence proof of the original against the mutant."""
    folder = os.path.join(work, row["id"] + "-proof")
    shutil.rmtree(folder, ignore_errors=True)
    for side in ("gold", "gate"):
        os.makedirs(os.path.join(folder, side))
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, side, "rtl"))
    config = proof_file(row)
    if config is None or not os.path.exists(config):
        return row, "no proof file", ""
    where = apply(os.path.join(folder, "gate"), row)
    if where is None:
        return row, "line gone", ""
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        finished = subprocess.run(["eqy", "-f", config, "-d", "eqy"], cwd=folder, stdout=handle,
                                  stderr=subprocess.STDOUT)
    # eqy leaves one file named after its verdict in its folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if os.path.exists(os.path.join(folder, "eqy", name))]
    if not verdicts:
        return row, "proof did not run", where
    if finished.returncode == 0 and verdicts == ["PASS"]:
        return row, "proved", where
    return row, "not proved: " + " ".join(verdicts), where


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of a test")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--rows", help="comma-separated ids of the rows to run, all when absent")
    parser.add_argument("--simulator", choices=["sim", "vl"], default="sim",
                        help="run the unit tests under the simulator (sim) or Verilator (vl)")
    args = parser.parse_args()

    # A row is active, "removed: why" or "waived: reason"
    rows = committed_rows()
    waived = [row for row in rows if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waivers in {TABLE}, at most {MAX_WAIVERS} are allowed")
    for row in waived:
        if not row["status"].partition(":")[2].strip():
            sys.exit(f"{row['id']}: a waiver needs its reason")
    active = [row for row in rows if row["status"] == "active" or row in waived]
    proved = [row for row in rows if row["status"].startswith("equivalent")]
    for row in proved:
        if proof_file(row) is None:
            sys.exit(f"{row['id']}: an equivalence needs 'equivalent (eqy): file' as its status")
    unknown = [row for row in rows if row not in active and row not in proved
               and not row["status"].startswith("removed:")]
    if unknown:
        sys.exit(f"{unknown[0]['id']}: unknown status '{unknown[0]['status']}'")

    # Keep only the selected rows, once the whole table has been checked
    if args.rows:
        selected = [name.strip() for name in args.rows.split(",") if name.strip()]
        missing = sorted(set(selected) - {row["id"] for row in rows})
        if missing:
            sys.exit(f"no such rows in {TABLE}: {' '.join(missing)}")
        active = [row for row in active if row["id"] in selected]
        proved = [row for row in proved if row["id"] in selected]
    log(f"{len(active)} mutants to run under {args.simulator} and {len(proved)} proofs of "
        f"{len(rows)} rows, {args.jobs} at a time")

    os.makedirs(args.work, exist_ok=True)
    tests = sorted({row["test"] for row in active})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        log(f"Running the unchanged tests first: {' '.join(tests)}")
        broken = []
        runs = pool.map(lambda test: baseline(args.work, test, args.timeout, args.simulator), tests)
        for test, outcome in runs:
            log(f"  {test:24} {outcome}")
            if outcome != "passed":
                broken.append(test)
        if broken:
            sys.exit(f"unchanged tests do not pass: {' '.join(broken)}")

        failures = []
        results = []
        jobs = [pool.submit(mutant, args.work, row, args.timeout, args.simulator) for row in active]
        jobs += [pool.submit(prove, args.work, row) for row in proved]
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, where = job.result()
            waiver = row["status"].startswith("waived")
            test = "eqy" if row in proved else row["test"]
            log(f"  {row['id']:5} {row['unit']:8} {row['file']}:{row['line']:5} {test:18} "
                f"{verdict}{' (waived)' if waiver else ''}")
            results.append({"id": row["id"], "result": verdict, "applied at": where})
            if verdict not in ("killed", "proved") and not (waiver and verdict == "survived"):
                failures.append((row, verdict))

    results.sort(key=lambda result: result["id"])
    with open(os.path.join(args.work, "results.csv"), "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "result", "applied at"],
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(results)

    killed = sum(1 for result in results if result["result"] == "killed")
    equal = sum(1 for result in results if result["result"] == "proved")
    log(f"Killed {killed} and proved {equal} equivalent of {len(results)} mutants")
    for row, verdict in sorted(failures, key=lambda item: item[0]["id"]):
        advice = {"survived": "add a test or prove it equivalent",
                  "no build": "mark the row removed, as it does not build",
                  "line gone": "mark the row removed, as its line is gone",
                  "timed out": "a time-out is no kill, the test needs a watchdog"}.get(verdict, "rerun")
        log(f"  {row['id']} {verdict}: {row['file']}: {row['old']}  ->  {row['new']} ({advice})")
    if failures:
        sys.exit("make mutants: FAILED")
    log("make mutants: passed")


if __name__ == "__main__":
    main()
