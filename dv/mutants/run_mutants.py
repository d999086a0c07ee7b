#!/usr/bin/env python3
"""Mutant runner

Runs every test that a row of the mutant table names on an unmutated copy of the
RTL first, then applies each row to a copy of its own and runs the row's test
against it. A row is killed when its test fails on a check of the testbench or a
bound checker, its cycle watchdog included. A build error, a wall-clock time-out,
a simulator ended by a signal or a failure that no check reported is not a kill,
and no row is scored against a test that fails unmutated. A survivor counts as
proved equivalent only when its eqy proof passes in every partition. Rows listed
in the left-out file are not run and count as not met.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

# Rows of both blocks that a mutant may name as its test
TEST_LISTS = ["dv/tests/unit_list.txt", "dv/tests/test_list.txt",
              "dv/ftl/unit_list.txt", "dv/ftl/test_list.txt"]


# A failure message of a testbench, a model or a bound checker, which all live in dv/
CHECK_LINE = re.compile(r"^(ERROR|FATAL): dv/\S+:\d+")

# Blocks whose rows are counted apart: the FTL's units carry the ftl_ prefix
BLOCKS = ["Rottnest-NVMe", "FTL"]


def block_name(row):
    return "FTL" if row["unit"].startswith("ftl_") else "Rottnest-NVMe"


def read_list(path):
    names = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                text = line.split("#", 1)[0].strip()
                if text:
                    name, _, reason = text.partition(" ")
                    names[name] = reason.strip()
    return names


def make_copy(root, work, row=None):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for name in ("dv", "syn"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))
    if row is None:
        return ""
    path = os.path.join(work, row["file"])
    with open(path, newline="") as handle:
        lines = handle.readlines()

    # Find the row's line, with runs of spaces compared as one. Text found once is
    # followed wherever edits moved it. Text found more than once must sit on the
    # row's own line, because another copy may do another job.
    index = int(row["line"]) - 1
    old = " ".join(row["old"].split())
    matches = [number for number, text in enumerate(lines) if " ".join(text.split()) == old]
    if not matches:
        return "line gone"
    if len(matches) == 1:
        index = matches[0]
    elif index not in matches:
        found = ", ".join(str(number + 1) for number in matches)
        return f"text is on lines {found}, not on line {row['line']}"

    # Replace the text and keep the line's indent and ending
    body = lines[index].rstrip("\r\n")
    indent = body[: len(body) - len(body.lstrip())]
    lines[index] = indent + row["new"] + lines[index][len(body):]
    with open(path, "w", newline="") as handle:
        handle.writelines(lines)
    return ""


def build_and_run(work, test, build_template, template, timeout):
    """Build one test in a copy and run it; returns (ok, reason, seconds)"""
    built = subprocess.run(shlex.split(build_template.format(**test)), stdout=subprocess.PIPE,
                           stderr=subprocess.STDOUT, text=True, errors="replace", cwd=work)
    if built.returncode != 0:
        last = built.stdout.strip().splitlines()[-1:] or [""]
        return None, "does not build: " + last[0], 0.0
    result = run_tests.run_row(test, template, os.path.join(work, "log"), timeout, cwd=work)
    _, ok, reason, _, failed, seconds, log_path = result
    # Drop the simulator's cache of this copy to keep the disk use of a full run small
    shutil.rmtree(os.path.join(work, "log", test["name"], "cache"), ignore_errors=True)
    if ok:
        return ok, reason, seconds
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    if reason == "exit code -1" and "wall-clock limit" in log:
        return None, "wall-clock time-out", seconds
    if reason.startswith("exit code -"):
        return None, f"simulator ended by signal ({reason})", seconds

    # Count a failure only when a check of the testbench or a checker reported it
    check_lines = [line.strip() for line in log.splitlines() if CHECK_LINE.match(line)]
    if check_lines:
        return False, check_lines[0][:160], seconds
    if failed:
        return False, f"{failed} checks failed", seconds
    return None, f"test failed with no check reported ({reason})", seconds


def script_sections(text):
    """Split an eqy script into its sections: a list of (header, lines)"""
    sections = []
    for line in text.splitlines():
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        if stripped.startswith("[") and stripped.endswith("]"):
            sections.append((" ".join(stripped[1:-1].split()), []))
        elif sections:
            sections[-1][1].append(" ".join(stripped.split()))
    return sections


def check_script(text, row):
    """Return why a proof script cannot prove the row, or an empty string"""
    sections = script_sections(text)
    gold = [line for header, lines in sections if header == "gold" for line in lines]
    gate = [line for header, lines in sections if header == "gate" for line in lines]
    copy_file = f"build/mutants/{row['id']}/{row['file']}"

    # Read the original on the gold side and the mutated file on the gate side
    if any("build/mutants/" in line for line in gold):
        return "proof reads a mutated copy on the gold side"
    if not any(copy_file in line.split() for line in gate if line.startswith("read_verilog")):
        return f"proof does not read {copy_file} on the gate side"

    # Refuse a sat strategy without depth 1: its base case is empty in eqy, so a
    # deeper induction (5 when no depth is given) can pass a register that differs
    strategies = [lines for header, lines in sections if header.split()[0] == "strategy"]
    if not strategies:
        return "proof has no strategy"
    for lines in strategies:
        if "use sat" in lines and [line for line in lines if line.startswith("depth")] != ["depth 1"]:
            return "proof uses a sat strategy without depth 1, which can pass a differing register"
    return ""


def prove_equivalent(root, work, row, timeout):
    """Run the row's eqy proof, if it has one, against this mutated copy.

    Returns (verdict, reason): True for a proof, False for none, None for a proof
    that could not be decided.
    """
    script = os.path.join(root, "dv", "mutants", "equiv", row["id"] + ".eqy")
    if not os.path.exists(script):
        return False, "no proof"
    with open(script) as handle:
        text = handle.read()
    problem = check_script(text, row)
    if problem:
        return None, problem
    copy_path = f"build/mutants/{row['id']}/rtl/"

    text = text.replace(copy_path, os.path.join(work, "rtl") + "/")
    local = os.path.join(work, row["id"] + ".eqy")
    with open(local, "w") as handle:
        handle.write(text)
    directory = os.path.join(work, "equiv")
    environment = dict(os.environ, TMPDIR="/tmp")
    # Run eqy in a session of its own, so that a time-out stops its solvers too
    process = subprocess.Popen(["eqy", "-f", "-j", "4", "-d", directory, local], cwd=root,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=environment, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, f"proof not finished in {timeout} s"
    done = subprocess.CompletedProcess(process.args, process.returncode, output)
    with open(os.path.join(work, "equiv.log"), "w") as handle:
        handle.write(done.stdout)

    # Count the partitions: every one listed must be proved, and there must be some
    listed = 0
    list_path = os.path.join(directory, "partition.list")
    if os.path.exists(list_path):
        with open(list_path) as handle:
            listed = sum(1 for line in handle if line.strip())
    proved = done.stdout.count("Successfully proved equivalence of partition")
    unproved = done.stdout.count("Failed to prove equivalence of partition")
    if done.returncode != 0 or "DONE (PASS" not in done.stdout or unproved:
        return False, f"proof fails ({unproved} of {listed} partitions not proved)"
    if listed == 0 or proved != listed:
        return None, f"proof passes with {proved} of {listed} partitions proved"
    return True, f"eqy proves all {listed} partitions"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--left-out", default="dv/mutants/left_out.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--proof-timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="", help="run only the rows whose id matches this pattern")
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE", "")
    build_template = os.environ.get("SIM_BUILD_TEMPLATE", "")
    if not template or not build_template:
        sys.exit("run_mutants: SIM_TEMPLATE or SIM_BUILD_TEMPLATE is not set, so no mutant can run")
    root = os.getcwd()
    tests = {row["name"]: row for row in run_tests.read_rows(TEST_LISTS)}
    waived = read_list(args.waivers)
    with open(args.table) as handle:
        table = list(csv.DictReader(handle))
    ids = {row["id"] for row in table}

    # Check the waivers: each must be a row of the table with its reason, at most two
    # in each block
    for name, reason in waived.items():
        if name not in ids:
            sys.exit(f"run_mutants: {args.waivers} names {name}, which is not a row of the table")
        if not reason:
            sys.exit(f"run_mutants: {args.waivers} gives no reason for {name}")
    block_of = {row["id"]: block_name(row) for row in table}
    for block in BLOCKS:
        if sum(1 for name in waived if block_of[name] == block) > 2:
            sys.exit(f"run_mutants: {args.waivers} waives more than two rows of {block}")

    # Check the rows left out: each must be a row of the table and give its reason
    left_out = read_list(args.left_out)
    for name, reason in left_out.items():
        if name not in ids:
            sys.exit(f"run_mutants: {args.left_out} names {name}, which is not a row of the table")
        if not reason:
            sys.exit(f"run_mutants: {args.left_out} gives no reason for {name}")

    selected = [row for row in table if re.search(args.only, row["id"])]
    skipped = [row for row in selected if row["id"] in left_out]
    rows = [row for row in selected if row["id"] not in left_out]
    if not selected:
        sys.exit("run_mutants: no row selected, so no mutant ran")
    unknown = sorted({row["test"] for row in rows if row["test"] not in tests})
    if unknown:
        sys.exit(f"run_mutants: no test list has {', '.join(unknown)}, so their mutants cannot run")
    for row in skipped:
        print(f"{row['id']}  {row['unit']:10s} {row['test']:24s} LEFT OUT   {left_out[row['id']]}", flush=True)

    # Run each named test once on an unmutated copy
    names = sorted({row["test"] for row in rows})
    print(f"run_mutants: {len(names)} tests first run unmutated, {args.jobs} at a time", flush=True)

    def run_unmutated(name):
        work = os.path.abspath(os.path.join(args.build, "unmutated", name))
        try:
            make_copy(root, work)
            return name, build_and_run(work, dict(tests[name]), build_template, template, args.timeout)
        except OSError as error:
            return name, (None, f"runner error: {error}", 0.0)

    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, (ok, reason, seconds) in pool.map(run_unmutated, names):
            baseline[name] = (ok, reason)
            state = "passes" if ok else "FAILS"
            print(f"unmutated  {name:24s} {state:6s} {'' if ok else reason}  {seconds:5.1f} s", flush=True)

    # Run the rows whose test passed unmutated
    print(f"run_mutants: {len(rows)} mutants, {len(skipped)} left out", flush=True)

    def run_one(row):
        try:
            return score_one(row)
        except OSError as error:
            return row, "NO VERDICT", f"runner error: {error}", 0.0

    def score_one(row):
        ok, reason = baseline[row["test"]]
        if not ok:
            return row, "NO VERDICT", f"{row['test']} fails unmutated ({reason})", 0.0
        work = os.path.abspath(os.path.join(args.build, row["id"]))
        problem = make_copy(root, work, row)
        if problem:
            return row, "NO VERDICT", problem, 0.0
        test = dict(tests[row["test"]])
        test["name"] = row["id"] + "_" + test["name"]
        ok, reason, seconds = build_and_run(work, test, build_template, template, args.timeout)
        if ok is None:
            return row, "NO VERDICT", reason, seconds
        if ok:
            proved, why = prove_equivalent(root, work, row, args.proof_timeout)
            if proved:
                return row, "equivalent", why, seconds
            if proved is None:
                return row, "NO VERDICT", f"{reason}; {why}", seconds
            return row, ("WAIVED" if row["id"] in waived else "SURVIVED"), f"{reason}; {why}", seconds
        if row["id"] in waived:
            reason += f"; killed although {args.waivers} waives it"
        return row, "killed", reason, seconds

    verdicts = ["killed", "equivalent", "WAIVED", "SURVIVED", "NO VERDICT", "LEFT OUT"]
    counts = {block: dict.fromkeys(verdicts, 0) for block in BLOCKS + ["all"]}
    for row in skipped:
        for block in (block_of[row["id"]], "all"):
            counts[block]["LEFT OUT"] += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, reason, seconds = future.result()
            for block in (block_of[row["id"]], "all"):
                counts[block][verdict] += 1
            print(f"{row['id']}  {row['unit']:10s} {row['test']:24s} {verdict:10s} {reason}  {seconds:5.1f} s",
                  flush=True)

    # Print the counts of each block, then of the whole selection
    for block in BLOCKS + ["all"]:
        count = counts[block]
        total = sum(count.values())
        if total == 0:
            continue
        not_met = count["SURVIVED"] + count["NO VERDICT"] + count["LEFT OUT"]
        label = "all rows" if block == "all" else block
        print(f"run_mutants: {label}: {count['killed']} killed, {count['equivalent']} proved equivalent, "
              f"{count['WAIVED']} waived, {count['SURVIVED']} survived, {count['NO VERDICT']} without a verdict, "
              f"{count['LEFT OUT']} left out; {not_met} of {total} not met")
    count = counts["all"]
    return 0 if count["SURVIVED"] + count["NO VERDICT"] + count["LEFT OUT"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
