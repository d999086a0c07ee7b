#!/usr/bin/env python3
"""Mutant runner

Applies each row of the mutant table to a copy of the RTL and runs the row's
test against it. A row is killed when its test fails, its cycle watchdog
included. A build error or a wall-clock time-out is not a kill.
"""

import argparse
import concurrent.futures
import csv
import os
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

# Rows of both blocks that a mutant may name as its test
TEST_LISTS = ["dv/tests/unit_list.txt", "dv/tests/test_list.txt",
              "dv/ftl/unit_list.txt", "dv/ftl/test_list.txt"]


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


def make_copy(root, work, row):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for name in ("dv", "syn"):
        os.symlink(os.path.join(root, name), os.path.join(work, name))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    # Follow the line if edits above it moved it; take the nearest copy
    index = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return ""


def prove_equivalent(root, work, row):
    """Run the row's eqy proof, if it has one, against this mutated copy"""
    script = os.path.join(root, "dv", "mutants", "equiv", row["id"] + ".eqy")
    if not os.path.exists(script):
        return False
    with open(script) as handle:
        text = handle.read().replace(f"build/mutants/{row['id']}/rtl/", os.path.join(work, "rtl") + "/")
    local = os.path.join(work, row["id"] + ".eqy")
    with open(local, "w") as handle:
        handle.write(text)
    environment = dict(os.environ, TMPDIR="/tmp")
    done = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "equiv"), local], cwd=root,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          errors="replace", env=environment)
    with open(os.path.join(work, "equiv.log"), "w") as handle:
        handle.write(done.stdout)
    return done.returncode == 0 and "DONE (PASS" in done.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--enabled", default="dv/mutants/enabled_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE", "")
    build_template = os.environ.get("SIM_BUILD_TEMPLATE", "")
    if not template or not build_template:
        sys.exit("run_mutants: SIM_TEMPLATE or SIM_BUILD_TEMPLATE is not set, so no mutant can run")
    root = os.getcwd()
    tests = {row["name"]: row for row in run_tests.read_rows(TEST_LISTS)}
    enabled = read_list(args.enabled)
    waived = read_list(args.waivers)
    if len(waived) > 2:
        sys.exit("run_mutants: at most two survivors may be waived")
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle) if row["unit"] in enabled]
    if not rows:
        sys.exit("run_mutants: no unit is enabled, so no mutant ran")
    unknown = sorted({row["test"] for row in rows if row["test"] not in tests})
    if unknown:
        sys.exit(f"run_mutants: no test list has {', '.join(unknown)}, so their mutants cannot run")

    print(f"run_mutants: {len(rows)} mutants of units {', '.join(sorted(enabled))}", flush=True)

    def run_one(row):
        work = os.path.abspath(os.path.join(args.build, row["id"]))
        problem = make_copy(root, work, row)
        if problem:
            return row, "NO VERDICT", problem, 0.0
        test = dict(tests[row["test"]])
        test["name"] = row["id"] + "_" + test["name"]
        built = subprocess.run(shlex.split(build_template.format(**test)), stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace", cwd=work)
        if built.returncode != 0:
            last = built.stdout.strip().splitlines()[-1:] or [""]
            return row, "NO VERDICT", "does not build: " + last[0], 0.0
        result = run_tests.run_row(test, template, os.path.join(work, "log"), args.timeout, cwd=work)
        _, ok, reason, _, _, seconds, _ = result
        if ok:
            if prove_equivalent(root, work, row):
                return row, "equivalent", "eqy proof passes", seconds
            return row, ("WAIVED" if row["id"] in waived else "SURVIVED"), reason, seconds
        if reason == "exit code -1":
            return row, "NO VERDICT", "wall-clock time-out", seconds
        return row, "killed", reason, seconds

    killed = survived = broken = equivalent = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, reason, seconds in pool.map(run_one, rows):
            killed += verdict == "killed"
            equivalent += verdict == "equivalent"
            survived += verdict == "SURVIVED"
            broken += verdict == "NO VERDICT"
            print(f"{row['id']}  {row['unit']:9s} {row['test']:24s} {verdict:10s} {reason}  {seconds:5.1f} s",
                  flush=True)

    print(f"run_mutants: {killed} killed, {equivalent} proved equivalent, {survived} survived, "
          f"{broken} without a verdict")
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
