#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import collections
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

RESULT_LINE = run_tests.RESULT_LINE
COVER_LINE = re.compile(r"^\s*cover\s+(\S+)\s+(\d+)\s*$")

# Testbench code carries no line coverage, which also keeps the build fast.
# The checkers keep theirs, so that their cover properties are counted.
CONFIG_TEXT = """`verilator_config
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
"""

# Verilator refuses a task marked no_inline_task that touches module variables
# (IMPURE) unless that warning is off. Such marks keep the top-level testbench
# from being copied into every call site, without which its build did not end
# within 15 minutes. The C++ is compiled at -O1, because -O2 took 75% more
# compile time for runs only 6% faster.
BUILD_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN", "-Wno-IMPURE",
    "--output-split", "4000", "--output-split-cfuncs", "200",
    "-CFLAGS", "-O1",
]


def log(text):
    print(text, flush=True)


# Test lists

def read_rows(paths):
    return run_tests.read_rows([os.path.join(ROOT, path) for path in paths])


def read_known(path):
    return run_tests.read_known(os.path.join(ROOT, path))


def bench_key(row):
    return (row["filelist"], row["top"])


def bench_dir(build, key):
    # Name the folder by the file list too, since one top is built from several lists
    filelist, top = key
    stem = os.path.basename(os.path.dirname(filelist)) or "tb"
    name = os.path.splitext(os.path.basename(filelist))[0]
    return os.path.join(build, "bench", f"{stem}_{name}_{top}")


# Build and run

def source_bytes(filelist):
    """Size of every source a file list names, through nested lists, as a build cost"""
    total = 0
    with open(os.path.join(ROOT, filelist)) as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if index > 0 and words[index - 1] == "-f":
            total += source_bytes(word)
        elif not word.startswith(("+", "-")) and os.path.isfile(os.path.join(ROOT, word)):
            total += os.path.getsize(os.path.join(ROOT, word))
    return total


def build_bench(key, build, config, threads, timeout):
    filelist, top = key
    directory = bench_dir(build, key)
    os.makedirs(directory, exist_ok=True)
    log_path = os.path.join(directory, "build.log")
    objects = os.path.join(directory, "obj")
    command = ["verilator"] + BUILD_FLAGS + ["-j", str(threads), config,
                                             "--top-module", top, "-f", filelist,
                                             "-Mdir", objects]
    start = time.time()
    try:
        done = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, errors="replace",
                              timeout=timeout)
        output, code = done.stdout, done.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout if isinstance(expired.stdout, str) else ""
        output += f"\ncoverage: build limit of {timeout} s reached\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n" + output)
    binary = os.path.join(objects, "V" + top)
    ok = code == 0 and os.path.exists(binary)

    # Drop the objects and precompiled headers, about 1.5 GB over all testbenches
    if ok:
        for name in os.listdir(objects):
            if name.endswith((".o", ".a", ".gch")):
                os.remove(os.path.join(objects, name))
    errors = [line for line in output.splitlines() if line.startswith("%Error")]
    return key, ok, binary, errors[:5], time.time() - start, log_path


def run_row(row, binary, build, timeout):
    runs = os.path.join(build, "runs")
    data_path = os.path.join(runs, row["name"] + ".dat")
    log_path = os.path.join(runs, row["name"] + ".log")
    if os.path.exists(data_path):
        os.remove(data_path)
    command = [binary, f"+verilator+seed+{row['seed']}",
               f"+verilator+coverage+file+{data_path}"] + row["plusargs"].split()
    start = time.time()

    # Write the log as the run goes, so that a long test can be followed
    with open(log_path, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\ncoverage: run limit of {timeout} s reached\n")
            code = -1
        handle.write(f"coverage: exit code {code} after {time.time() - start:.1f} s\n")
    return judge(row, log_path, data_path)


TRAILER = re.compile(r"^coverage: exit code (-?\d+) after ([\d.]+) s$")


def judge(row, log_path, data_path):
    """Verdict, checks, cover counts and run time of one run, read from its log"""
    output = ""
    if os.path.exists(log_path):
        with open(log_path, errors="replace") as handle:
            output = handle.read()
    code, seconds = None, 0.0
    passed = failed = None
    covers = collections.Counter()
    for line in output.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            passed, failed = int(match.group(1)), int(match.group(2))
        match = COVER_LINE.match(line)
        if match:
            covers[match.group(1)] += int(match.group(2))
        match = TRAILER.match(line)
        if match:
            code, seconds = int(match.group(1)), float(match.group(2))
    ok = code == 0 and passed is not None and failed == 0 and passed > 0
    if ok and not os.path.exists(data_path):
        ok, reason = False, "no coverage data written"
    elif code is None:
        reason = "no run recorded"
    elif code != 0:
        reason = f"exit code {code}"
    elif passed is None:
        reason = "no result line"
    elif passed == 0:
        reason = "no check passed"
    else:
        reason = f"{failed} checks failed"
    return row, ok, reason, passed, covers, data_path, seconds, log_path


# Coverage data

def parse_points(path):
    """Verilator coverage points as dictionaries of their keys, with counts"""
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("'")
            body, count = line[3:end], int(line[end + 1:].strip())
            fields = {}
            for part in body.split("\x01")[1:]:
                key, _, value = part.partition("\x02")
                fields[key] = value
            fields["count"] = count
            points.append(fields)
    return points


def line_set(text, fallback):
    lines = set()
    for part in (text or "").split(","):
        part = part.strip()
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def collect(points):
    """Per rtl/ file: line -> hit, and branch id -> count, summed over every instance"""
    totals = collections.Counter()
    user_hits = collections.Counter()
    for point in points:
        path = os.path.normpath(point.get("f", ""))
        kind = point.get("t", "")
        if point.get("page", "").startswith("v_user") or kind == "user":
            user_hits[point.get("h") or point.get("o", "")] += point["count"]
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        ident = (path, int(point.get("l", "0")), point.get("n", "0"), kind,
                 point.get("o", ""), point.get("S", ""))
        totals[ident] += point["count"]

    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    for (path, line, column, kind, comment, span), count in totals.items():
        # Count the statements of blocks and of branch arms as lines
        if span or kind == "line":
            for number in line_set(span, line):
                # A line counts as hit only when every block on it ran
                line_hits[path][number] = line_hits[path].get(number, True) and count > 0

        # Count if and else arms, both sides of ?: and case items as branches
        if kind == "branch" or comment == "case":
            key = (line, column, comment)
            branch_hits[path][key] = branch_hits[path].get(key, 0) + count
    return line_hits, branch_hits, user_hits


# Exclusions

def read_exclusions(path):
    exclusions, problems = [], []
    full = os.path.join(ROOT, path)
    if not os.path.exists(full):
        return exclusions, [f"{path}: missing"]
    with open(full) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            where = f"{path}:{number}"
            if len(words) < 3 or len(words[2].split()) < 3:
                problems.append(f"{where}: an exclusion needs a file, a line or range, and a reason")
                continue
            file_name, span, reason = words
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                problems.append(f"{where}: '{span}' is not a line or a range")
                continue
            low = int(match.group(1))
            high = int(match.group(2) or low)
            file_name = os.path.normpath(file_name)
            source = os.path.join(ROOT, file_name)
            if not file_name.startswith("rtl/") or not os.path.exists(source):
                problems.append(f"{where}: {file_name} is not a file under rtl/")
                continue
            with open(source) as source_handle:
                length = sum(1 for _ in source_handle)
            if high < low or high > length:
                problems.append(f"{where}: lines {span} are outside {file_name}")
                continue
            exclusions.append({"file": file_name, "low": low, "high": high,
                               "reason": reason, "where": where, "lines": 0, "branches": 0,
                               "hit": 0})
    return exclusions, problems


def apply_exclusions(line_hits, branch_hits, exclusions):
    for rule in exclusions:
        lines = line_hits.get(rule["file"], {})
        branches = branch_hits.get(rule["file"], {})
        for number in [n for n in lines if rule["low"] <= n <= rule["high"]]:
            rule["lines"] += 1
            rule["hit"] += 1 if lines[number] else 0
            del lines[number]
        for ident in [b for b in branches if rule["low"] <= b[0] <= rule["high"]]:
            rule["branches"] += 1
            rule["hit"] += 1 if branches[ident] else 0
            del branches[ident]


# Test plan cover points

def read_plan_covers(path):
    """First-column names of the table under the test plan's 'Cover points' heading"""
    full = os.path.join(ROOT, path)
    if not os.path.exists(full):
        return None
    with open(full) as handle:
        lines = handle.read().splitlines()
    start = None
    for index in range(len(lines) - 1):
        if lines[index].strip() == "Cover points" and set(lines[index + 1].strip()) == {"-"}:
            start = index + 2
            break
    if start is None:
        return None
    borders, names = 0, []
    for line in lines[start:]:
        if re.fullmatch(r"=+(\s+=+)+", line.strip()):
            borders += 1
            if borders == 3:
                break
            continue
        if borders == 2 and line and not line[0].isspace():
            first = re.split(r"\s{2,}", line.strip())[0]
            names.extend(name.strip().strip("`") for name in first.split(",") if name.strip())
    return names


# Report

def unit_map():
    mapping = {}
    path = os.path.join(ROOT, "dv/mutants/units.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                for word in words[3:]:
                    mapping[os.path.normpath(word)] = words[0]
    return mapping


def unit_of(path, mapping):
    if path in mapping:
        return mapping[path]
    if path.startswith("rtl/common/"):
        return "common"
    return os.path.splitext(os.path.basename(path))[0].replace("rnv_", "")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def uncovered_ranges(numbers):
    ranges, numbers = [], sorted(numbers)
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(f"{low}" if low == high else f"{low}-{high}" for low, high in ranges)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--lists", nargs="+",
                        default=["dv/tests/unit_list.txt", "dv/tests/test_list.txt"])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--testplan", default="doc/testplan.rst")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--run-timeout", type=int, default=3600)
    parser.add_argument("--report-only", action="store_true",
                        help="report from the logs and data of the last runs in --build")
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    started = time.time()
    build = os.path.abspath(args.build)
    os.makedirs(os.path.join(build, "runs"), exist_ok=True)
    config = os.path.join(build, "coverage.vlt")
    with open(config, "w") as handle:
        handle.write(CONFIG_TEXT)
    failures = []

    # Check the tools, since a missing one fails the run
    missing = [tool for tool in ("verilator", "verilator_coverage") if not shutil.which(tool)]
    if missing and not args.report_only:
        log(f"coverage: {', '.join(missing)} not found")
        log("coverage: FAILED")
        return 1

    # Check the exclusions first
    exclusions, problems = read_exclusions(args.exclusions)
    for problem in problems:
        log(f"coverage: {problem}")
    failures.extend(problems)

    # Select the rows
    rows = read_rows(args.lists)
    if args.only:
        rows = [row for row in rows if re.search(args.only, row["name"])]
    if not rows:
        sys.exit("coverage: no test selected")
    known = read_known(args.known)
    keys = list(dict.fromkeys(bench_key(row) for row in rows))

    # Start the runs that took longest last time first, then the top-level ones
    def last_seconds(row):
        path = os.path.join(build, "runs", row["name"] + ".log")
        return judge(row, path, path)[6] if os.path.exists(path) else 0.0

    def ordered(chosen):
        return sorted(chosen, key=lambda row: (-last_seconds(row), row["top"] != "tb_top"))

    data_files = []
    covers = collections.Counter()

    def record(result):
        row, ok, reason, checks, row_covers, data_path, seconds, log_path = result
        if ok:
            data_files.append(data_path)
            covers.update(row_covers)
            log(f"PASS  {row['name']:28s} {checks} checks, {seconds:6.1f} s")
        elif row["name"] in known:
            log(f"KNOWN {row['name']:28s} {reason}: {known[row['name']]}  [{log_path}]")
        else:
            log(f"FAIL  {row['name']:28s} {reason}  [{log_path}]")
            failures.append(f"{row['name']} failed: {reason}")

    if args.report_only:
        log(f"coverage: reporting {len(rows)} earlier runs")
        runs = os.path.join(build, "runs")
        for row in ordered(rows):
            record(judge(row, os.path.join(runs, row["name"] + ".log"),
                         os.path.join(runs, row["name"] + ".dat")))
    else:
        # Build the largest testbench on every job and the others beside it, and
        # start the rows of each as soon as it is built
        keys.sort(key=lambda key: source_bytes(key[0]), reverse=True)
        log(f"coverage: building {len(keys)} testbenches and running {len(rows)} tests, "
            f"{args.jobs} jobs")
        builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2))
        runners = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
        pending = {}
        for index, key in enumerate(keys):
            threads = args.jobs if index == 0 else 2
            future = builders.submit(build_bench, key, build, config, threads,
                                     args.build_timeout)
            pending[future] = ("build", key)
        built = 0
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key = pending.pop(future)
                if kind == "run":
                    record(future.result())
                    continue

                key, ok, binary, errors, seconds, log_path = future.result()
                built += 1
                chosen = [row for row in rows if bench_key(row) == key]
                if ok:
                    log(f"BUILT {key[1]:16s} {key[0]:28s} {seconds:6.1f} s")
                    for row in ordered(chosen):
                        run = runners.submit(run_row, row, binary, build, args.run_timeout)
                        pending[run] = ("run", key)
                else:
                    log(f"NOBUILD {key[1]:14s} {key[0]:28s} [{log_path}]")
                    for error in errors:
                        log(f"    {error}")
                    failures.append(f"testbench {key[1]} ({key[0]}) does not build")
                    for row in chosen:
                        log(f"SKIP  {row['name']:28s} its testbench does not build")
                        failures.append(f"{row['name']} not run")
                if built == len(keys):
                    log(f"coverage: every testbench built after {time.time() - started:.0f} s")
        builders.shutdown()
        runners.shutdown()

    if not data_files:
        log("coverage: no coverage data, so nothing can be measured")
        log("coverage: FAILED")
        return 1

    # Merge the data of the passing runs
    merged = os.path.join(build, "merged.dat")
    steps = [["--write", merged] + sorted(data_files),
             ["--write-info", os.path.join(build, "merged.info"), merged],
             ["--annotate", os.path.join(build, "annotated"), "--annotate-points", merged]]
    for step in steps:
        done = subprocess.run(["verilator_coverage"] + step, cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True, errors="replace")
        if done.returncode != 0:
            log(done.stdout.rstrip())
            log(f"coverage: verilator_coverage {step[0]} exited with {done.returncode}")
            log("coverage: FAILED")
            return 1
    log(f"coverage: merged {len(data_files)} runs into {os.path.relpath(merged, ROOT)}")

    line_hits, branch_hits, user_hits = collect(parse_points(merged))
    apply_exclusions(line_hits, branch_hits, exclusions)

    # Print the per-file table
    mapping = unit_map()
    files = sorted(set(line_hits) | set(branch_hits))
    log("")
    log(f"{'file':34s} {'unit':9s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    totals = collections.Counter()
    units = collections.defaultdict(collections.Counter)
    report = []
    for path in files:
        lines = line_hits.get(path, {})
        branches = branch_hits.get(path, {})
        line_hit = sum(1 for hit in lines.values() if hit)
        branch_hit = sum(1 for count in branches.values() if count)
        unit = unit_of(path, mapping)
        figures = {"lines": len(lines), "lines_hit": line_hit,
                   "branches": len(branches), "branches_hit": branch_hit}
        totals.update(figures)
        units[unit].update(figures)
        log(f"{path:34s} {unit:9s} {line_hit:6d}/{len(lines):<6d} "
            f"{percent(line_hit, len(lines)):6.1f} {branch_hit:6d}/{len(branches):<6d} "
            f"{percent(branch_hit, len(branches)):6.1f}")
        missed = [n for n, hit in lines.items() if not hit]
        missed += [ident[0] for ident, count in branches.items() if not count]
        if missed:
            report.append(f"{path}: {uncovered_ranges(set(missed))}")

    # Print the per-unit table and the totals
    log("")
    log(f"{'unit':12s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for unit in sorted(units):
        figures = units[unit]
        log(f"{unit:12s} {figures['lines_hit']:6d}/{figures['lines']:<6d} "
            f"{percent(figures['lines_hit'], figures['lines']):6.1f} "
            f"{figures['branches_hit']:6d}/{figures['branches']:<6d} "
            f"{percent(figures['branches_hit'], figures['branches']):6.1f}")
    line_percent = percent(totals["lines_hit"], totals["lines"])
    branch_percent = percent(totals["branches_hit"], totals["branches"])
    log(f"{'total':12s} {totals['lines_hit']:6d}/{totals['lines']:<6d} {line_percent:6.1f} "
        f"{totals['branches_hit']:6d}/{totals['branches']:<6d} {branch_percent:6.1f}")

    # Write the uncovered lines for review
    missed_path = os.path.join(build, "uncovered.txt")
    with open(missed_path, "w") as handle:
        handle.write("\n".join(report) + "\n")
    log(f"coverage: uncovered lines and branch lines in {os.path.relpath(missed_path, ROOT)}, "
        f"annotated sources in {os.path.relpath(os.path.join(build, 'annotated'), ROOT)}")

    # Report the exclusions
    log("")
    log(f"coverage: {len(exclusions)} exclusions")
    for rule in exclusions:
        note = f", {rule['hit']} of them hit" if rule["hit"] else ""
        log(f"  {rule['file']}:{rule['low']}-{rule['high']} removes {rule['lines']} lines and "
            f"{rule['branches']} branches{note}: {rule['reason']}")
        # A stale exclusion fails only a full run, since a partial run may not build its file
        if rule["lines"] + rule["branches"] == 0:
            log(f"coverage: {rule['where']}: exclusion matches no coverage point")
            if not args.only:
                failures.append(f"{rule['where']}: exclusion matches nothing")

    # Check the limits
    if totals["lines"] == 0 or totals["branches"] == 0:
        failures.append("no RTL line or branch was instrumented")
    if line_percent < args.limit:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.limit:.0f}%")
    if branch_percent < args.limit:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.limit:.0f}%")

    # Check the test plan's cover points
    log("")
    plan = read_plan_covers(args.testplan)
    if plan is None:
        log(f"coverage: no cover point table found in {args.testplan}")
        failures.append("test plan cover points not found")
        plan = []
    log(f"coverage: {len(plan)} cover points in the test plan")
    matched = set()
    for name in plan:
        hits = {key: count for key, count in covers.items() if fnmatch.fnmatchcase(key, name)}
        matched.update(hits)
        total = sum(hits.values())
        state = "hit " if total else "MISS"
        detail = ""
        if "*" in name:
            detail = "  (" + ", ".join(f"{key} {count}" for key, count in sorted(hits.items())) + ")"
        log(f"  {state} {name:30s} {total}{detail}")
        if not total:
            failures.append(f"cover point {name} never reached")
    for name in sorted(set(covers) - matched):
        log(f"  also {name:30s} {covers[name]}")
    if user_hits:
        log("coverage: cover properties in the checkers")
        for name in sorted(user_hits):
            state = "hit " if user_hits[name] else "MISS"
            log(f"  {state} {name:50s} {user_hits[name]}")
            if not user_hits[name]:
                failures.append(f"cover property {name} never reached")

    # Give the verdict
    log("")
    log(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
        f"{len(data_files)} runs merged, {time.time() - started:.0f} s")
    if failures:
        for failure in failures:
            log(f"coverage: FAIL {failure}")
        log("coverage: FAILED")
        return 1
    log("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
