#!/usr/bin/env python3
"""Summary of the synthesis and layout reports of Rottnest-NVMe."""

import argparse
import json
import re
import sys
from pathlib import Path

FLOP_BUDGET = 11000
EXPECTED_MACROS = {
    "fakeram_256x64": 2,
    "fakeram7_256x256": 1,
    "fakeram7_256x32": 1,
    "fakeregfile_128x64": 1,
}
FLOP_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
MACRO_CELL = re.compile(r"^fake")
WORST_COUNT = 10


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def parse_number(text, where):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"cannot read a number from '{text}' in {where}") from error


def read_cells(path):
    """Count flops, latches and macros by library cell."""
    text = read_report(path)
    counts = {}
    total = None
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[1] == "-" and fields[2] in ("ports", "port"):
            continue
        if len(fields) >= 3 and fields[2] == "cells" and total is None:
            total = int(parse_number(fields[0], path))
            continue
        if len(fields) == 3 and re.fullmatch(r"\d+", fields[0]):
            parse_number(fields[1], path)
            counts[fields[2]] = counts.get(fields[2], 0) + int(fields[0])
    if total is None or not counts:
        raise ReportError(f"no cell table in {path}")
    if sum(counts.values()) != total:
        raise ReportError(f"cell table of {path} adds up to {sum(counts.values())}, not {total}")
    return counts, total


def read_results(path):
    text = read_report(path)
    values = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} (\S+)$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"no '{key}' line in {path}")
        values[key] = parse_number(match.group(1), path)
    return values


def read_endpoints(path):
    text = read_report(path)
    pattern = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")
    endpoints = []
    for line in text.splitlines():
        if not line.startswith("Endpoint"):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"cannot parse endpoint line '{line}' in {path}")
        endpoints.append((parse_number(match.group(2), path), match.group(1), match.group(3)))
    if not endpoints:
        raise ReportError(f"no endpoints in {path}")
    endpoints.sort(key=lambda item: item[0])
    return endpoints


def read_macro_instances(path):
    if not path.is_file():
        raise ReportError(f"missing netlist {path}")
    pattern = re.compile(r"^\s*(fake\w+)\s+(\S+)\s*\(")
    instances = []
    with path.open() as netlist:
        for line in netlist:
            match = pattern.match(line)
            if match:
                instances.append((match.group(1), match.group(2).lstrip("\\")))
    return instances


def register_name(pin):
    """Strip the pin and the cell tag from a register pin name."""
    name = pin.rsplit("/", 1)[0]
    return name.split("$", 1)[0]


def module_path(pin):
    name = register_name(pin)
    parts = name.split(".")
    return ".".join(parts[:-1]) if len(parts) > 1 else "(top)"


def report_synth(folder, budget=FLOP_BUDGET, expected_macros=None):
    failures = []
    counts, total = read_cells(folder / "cells.rpt")
    results = read_results(folder / "results.rpt")
    endpoints = read_endpoints(folder / "endpoints.rpt")
    instances = read_macro_instances(folder / "synth.v")

    flops = sum(n for cell, n in counts.items() if FLOP_CELL.match(cell))
    latches = sum(n for cell, n in counts.items() if LATCH_CELL.match(cell))
    macros = {cell: n for cell, n in counts.items() if MACRO_CELL.match(cell)}
    if flops + latches != int(results["registers"]):
        raise ReportError(
            f"flop and latch cells ({flops + latches}) differ from the register count "
            f"({int(results['registers'])})")

    print(f"report: cells {total}, area {results['area']:.1f} um2")
    expected = EXPECTED_MACROS if expected_macros is None else expected_macros
    verdict = "within" if flops <= budget else "OVER"
    print(f"report: flip-flops outside macros {flops} ({verdict} the budget of {budget})")
    if latches:
        print(f"report: latches {latches}")
        failures.append(f"{latches} latches")
    if flops > budget:
        failures.append(f"{flops} flip-flops over the budget of {budget}")

    print("report: macro instances by type")
    for cell in sorted(set(macros) | set(expected)):
        found = macros.get(cell, 0)
        names = ", ".join(name for kind, name in instances if kind == cell)
        print(f"  {cell:20s} {found}  {names}")
        if found != expected.get(cell, 0):
            failures.append(f"{found} x {cell}, expected {expected.get(cell, 0)}")
    if len(instances) != sum(macros.values()):
        raise ReportError(f"netlist holds {len(instances)} macros, cell table {sum(macros.values())}")

    worst = results["worst slack"]
    print(f"report: worst setup slack {worst:.1f} ps, total negative slack "
          f"{results['total negative slack']:.1f} ps")
    if abs(worst - endpoints[0][0]) > 0.5:
        raise ReportError(f"worst slack {worst} differs from the worst endpoint {endpoints[0][0]}")
    if worst < 0:
        failures.append(f"setup slack {worst:.1f} ps")

    print(f"report: the {WORST_COUNT} worst endpoints")
    print(f"  {'slack/ps':>9s}  {'module':24s} {'start':44s} end")
    for slack, end, start in endpoints[:WORST_COUNT]:
        start_name = start if "/" not in start else register_name(start)
        print(f"  {slack:9.1f}  {module_path(end):24s} {start_name:44s} {register_name(end)}")

    return failures


def read_metrics(folder):
    """Merge the flow's metric files, later stages last."""
    metrics = {}
    files = sorted(folder.glob("logs/asap7/rnv/base/*.json"))
    for path in files:
        try:
            metrics.update(json.loads(path.read_text()))
        except json.JSONDecodeError as error:
            raise ReportError(f"cannot read metrics {path}: {error}") from error
    return metrics


LAYOUT_STAGES = [
    ("synth", "1_synth.odb"),
    ("floorplan", "2_floorplan.odb"),
    ("place", "3_place.odb"),
    ("cts", "4_cts.odb"),
    ("global route", "5_1_grt.odb"),
    ("detailed route", "5_route.odb"),
    ("finish", "6_final.odb"),
    ("gds", "6_final.gds"),
]


def metric(metrics, key, failures):
    if key not in metrics:
        failures.append(f"no metric {key}")
        return None
    value = metrics[key]
    if isinstance(value, str):
        try:
            value = float(value)
        except ValueError:
            failures.append(f"metric {key} reads '{value}'")
            return None
    return value


def worst_path_corners(path):
    """Corner of the worst setup and hold path in the final timing report."""
    text = read_report(path)
    corners = {}
    for kind in ("max", "min"):
        header = f"report_checks -path_delay {kind}\n"
        at = text.find(header)
        if at < 0:
            raise ReportError(f"no '{header.strip()}' section in {path}")
        match = re.search(r"^Corner: (\S+)$", text[at:], re.MULTILINE)
        if not match:
            raise ReportError(f"no corner in the '{header.strip()}' section of {path}")
        corners[kind] = match.group(1)
    return corners


def read_wiring(path):
    text = read_report(path)
    match = re.search(r"^layout check: wiring faults (\S+)$", text, re.MULTILINE)
    if not match:
        raise ReportError(f"no wiring fault count in {path}")
    return int(parse_number(match.group(1), path))


def report_layout(folder):
    failures = []
    results = folder / "results/asap7/rnv/base"
    reached = None
    for stage, name in LAYOUT_STAGES:
        if (results / name).is_file():
            reached = stage
    print(f"report: layout reached {reached or 'nothing'}")
    if reached != "gds":
        failures.append(f"layout stopped after {reached or 'nothing'}")
        return failures

    metrics = read_metrics(folder)
    if not metrics:
        raise ReportError(f"no metrics in {folder}/logs")
    corners = worst_path_corners(folder / "reports/asap7/rnv/base/6_finish.rpt")
    wiring = read_wiring(folder / "wiring.log")

    rows = [
        ("instances", "finish__design__instance__count", "{:.0f}"),
        ("std cells", "finish__design__instance__count__stdcell", "{:.0f}"),
        ("std cell area/um2", "finish__design__instance__area__stdcell", "{:.1f}"),
        ("core area/um2", "finish__design__core__area", "{:.1f}"),
        ("utilization", "finish__design__instance__utilization", "{:.3f}"),
        ("setup WNS/ps", "finish__timing__setup__ws", "{:.1f}"),
        ("setup TNS/ps", "finish__timing__setup__tns", "{:.1f}"),
        ("hold WNS/ps", "finish__timing__hold__ws", "{:.1f}"),
        ("hold TNS/ps", "finish__timing__hold__tns", "{:.1f}"),
        ("route DRC errors", "detailedroute__route__drc_errors", "{:.0f}"),
        ("antenna nets", "detailedroute__antenna__violating__nets", "{:.0f}"),
    ]
    for label, key, form in rows:
        value = metric(metrics, key, failures)
        if value is None:
            continue
        note = ""
        if label == "setup WNS/ps":
            note = f"  (worst path at corner {corners['max']}, both corners timed)"
        if label == "hold WNS/ps":
            note = f"  (worst path at corner {corners['min']}, both corners timed)"
        print(f"  {label:22s} {form.format(value)}{note}")
        if "WNS" in label and value < 0:
            failures.append(f"{label} {value:.1f}")
        if label in ("route DRC errors", "antenna nets") and value > 0:
            failures.append(f"{label} {value:.0f}")
    print(f"  {'wiring faults':22s} {wiring}")
    if wiring:
        failures.append(f"{wiring} wiring faults (opens or dead ends)")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=["synth", "layout"])
    parser.add_argument("folder", type=Path)
    parser.add_argument("--budget", type=int, default=FLOP_BUDGET,
                        help="flip-flop budget outside the macros")
    parser.add_argument("--macros", default="",
                        help="expected macro counts as name=count,name=count")
    args = parser.parse_args()
    expected = None
    if args.macros:
        expected = {}
        for item in args.macros.split(","):
            name, _, count = item.partition("=")
            expected[name.strip()] = int(count)
    try:
        if args.kind == "synth":
            failures = report_synth(args.folder, args.budget, expected)
        else:
            failures = report_layout(args.folder)
    except ReportError as error:
        print(f"report: error: {error}")
        return 2
    if failures:
        print("report: FAILED: " + "; ".join(failures))
        return 1
    print("report: all targets met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
