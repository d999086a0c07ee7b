#!/usr/bin/env python3
"""Regression runner

Runs every row of the test lists through the simulator command given in the
SIM_TEMPLATE environment variable and judges each run by its exit code and its
closing line "N passed, M failed". A row whose options include the word
random-init also gets SIM_RANDOM_INIT, which starts the design from a random
state.
"""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

RESULT_LINE = re.compile(r"^(?:\w+: )?(\d+) passed, (\d+) failed")


def read_rows(paths):
    rows = []
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                words = text.split()
                if len(words) < 4:
                    sys.exit(f"{path}:{number}: expected 'name filelist top seed [options]'")
                rows.append({
                    "name": words[0],
                    "filelist": words[1],
                    "top": words[2],
                    "seed": words[3],
                    "plusargs": " ".join(word for word in words[4:] if word != "random-init"),
                    "random_init": "random-init" in words[4:],
                })
    return rows


KNOWN_LINE = re.compile(r"^\* Test ``(\S+)`` fails: (.*)")


def read_known(path):
    """Failing tests listed in the known-issues list, with their reasons"""
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                match = KNOWN_LINE.match(line.strip())
                if match:
                    known[match.group(1)] = match.group(2)
    return known


def run_row(row, template, build, timeout, cwd=None):
    log_path = os.path.join(build, row["name"] + ".log")
    row_build = os.path.join(build, row["name"])
    os.makedirs(row_build, exist_ok=True)
    if row["random_init"]:
        random_init = os.environ.get("SIM_RANDOM_INIT", "")
        if not random_init:
            sys.exit(f"run_tests: {row['name']} asks for a random start, but SIM_RANDOM_INIT is not set")
        template = template + " " + random_init
    command = template.format(build=row_build, **row)
    start = time.time()
    try:
        done = subprocess.run(shlex.split(command), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, text=True,
                              errors="replace", cwd=cwd)
        output, code = done.stdout, done.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or "") if isinstance(expired.stdout, str) else ""
        output += f"\nrunner: wall-clock limit of {timeout} s reached\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write(f"$ {command}\n{output}")
    passed = failed = None
    for line in output.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            passed, failed = int(match.group(1)), int(match.group(2))
    ok = code == 0 and passed is not None and failed == 0 and passed > 0
    if code == 0 and passed is None:
        reason = "no result line"
    elif code == 0 and passed == 0:
        reason = "no check passed"
    elif code != 0:
        reason = f"exit code {code}"
    else:
        reason = f"{failed} checks failed"
    return row, ok, reason, passed, failed, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    template = os.environ.get("SIM_TEMPLATE", "")
    if not template:
        sys.exit("run_tests: SIM_TEMPLATE is not set, so no test can run")
    os.makedirs(args.build, exist_ok=True)
    rows = read_rows(args.lists)
    if args.only:
        rows = [row for row in rows if re.search(args.only, row["name"])]
    if not rows:
        sys.exit("run_tests: no test selected")
    known = read_known(args.known)

    print(f"run_tests: {len(rows)} tests, {args.jobs} at a time", flush=True)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, template, args.build, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, ok, reason, checks, bad, seconds, log_path = future.result()
            name = row["name"]
            if ok:
                passed += 1
                note = "  (listed as a known issue, now passes)" if name in known else ""
                print(f"PASS  {name:32s} {checks} checks, {seconds:6.1f} s{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name:32s} {reason}: {known[name]}  [{log_path}]", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name:32s} {reason}  [{log_path}]", flush=True)

    if known_failed:
        print(f"run_tests: {known_failed} failing tests are in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
