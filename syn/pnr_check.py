#!/usr/bin/env python3
"""Unit layout check"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
UNTIMED = ("inputs_without_delay", "outputs_without_delay", "unconstrained_endpoints",
           "unclocked_registers")
COUNTS = ("cells", "hold_buffers", "macros", "nets", "unrouted", "drc") + UNTIMED


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    corner = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        match = re.fullmatch(r"(unit) (\S+)", line)
        if match:
            figures["unit"] = match.group(2)
            continue
        match = re.fullmatch(r"(\w+) (\S+)", line)
        if match and match.group(1) in COUNTS:
            if not match.group(2).isdigit():
                raise ReportError(f"{path}:{number}: {match.group(1)} not counted: {match.group(2)}")
            figures[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"Design area ([\d.]+) u(?:m)?\^2 ([\d.]+)% utilization\.", line)
        if match:
            figures["area"] = float(match.group(1))
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold|recovery|removal)", line)
        if match:
            corner = (match.group(1), match.group(2))
            continue
        if corner is not None and (re.fullmatch(r"Group\s+Slack", line) or re.fullmatch(r"-+", line)):
            continue
        match = re.fullmatch(r"(\S+)\s+(-?[\d.]+(?:e[-+]?\d+)?)", line)
        if match and corner is not None and match.group(1) not in COUNTS:
            slack = float(match.group(2))
            figures[corner] = min(slack, figures.get(corner, slack))
            continue
        raise ReportError(f"{path}:{number}: cannot parse: {line}")
    missing = [name for name in COUNTS + ("area",) if name not in figures]
    missing += [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in figures]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return figures


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing equivalence result {path}")
    text = path.read_text().strip()
    match = re.fullmatch(r"exit (\d+)", text)
    if not match:
        raise ReportError(f"{path}: cannot parse: {text}")
    return int(match.group(1))


def read_synthesis(root, unit):
    """Synthesized cells, layout seconds and RTL commit of a unit"""
    report = root / unit / "synth" / "report.txt"
    if not report.is_file():
        raise ReportError(f"missing synthesis report {report}")
    match = re.search(r"^cells\s+(\d+)$", report.read_text(), re.MULTILINE)
    if not match:
        raise ReportError(f"{report}: no cell count")
    figures = {"synth_cells": int(match.group(1))}
    for name, path in (("layout_seconds", root / unit / "layout_seconds"),
                       ("rtl_commit", root / unit / "synth" / "rtl_commit.txt")):
        if not path.is_file():
            raise ReportError(f"missing {path}")
        figures[name] = path.read_text().strip()
    return figures


def check_unit(root, unit):
    results = root / unit / "reports" / "asap7" / unit / "base"
    figures = read_signoff(results / "signoff.rpt")
    figures.update(read_synthesis(root, unit))
    equivalence = read_equivalence(root / unit / "eq" / "result.txt")
    netlist = root / unit / "results" / "asap7" / unit / "base" / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"missing routed netlist {netlist}")
    if (root / unit / "eq" / "result.txt").stat().st_mtime < netlist.stat().st_mtime:
        raise ReportError("equivalence result is older than the routed netlist")
    misses = []
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        misses.append(f"{figures['drc']} router DRC violations")
    for name in UNTIMED:
        if figures[name]:
            misses.append(f"{name} {figures[name]}")
    for corner in CORNERS:
        for kind in CHECKS:
            if figures[(corner, kind)] < 0:
                misses.append(f"negative {kind} slack at {corner}")
    if equivalence != 0:
        misses.append(f"equivalence exit {equivalence}")
    return figures, equivalence, misses


def route_note(root, unit):
    """Router violations left, for a unit whose final reports are missing"""
    path = root / unit / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    if not path.is_file():
        return ""
    count = sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))
    return f" (router left {count} violations)"


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def skip_parameters(text, position):
    """Position after the parameter list that opens at position, or None"""
    match = re.compile(r"#\s*\(").match(text, position)
    if not match:
        return None
    depth = 1
    position = match.end()
    while depth and position < len(text):
        depth += {"(": 1, ")": -1}.get(text[position], 0)
        position += 1
    return position if depth == 0 else None


def top_instances(path):
    """Module and instance names of the ctr_ units instantiated in the top"""
    if not path.is_file():
        raise ReportError(f"missing top-level RTL {path}")
    text = strip_comments(path.read_text())
    name_pattern = re.compile(r"\s*([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)?\(")
    instances = []
    for match in re.finditer(r"\b(ctr_\w+)\s*", text):
        if re.search(r"\bmodule\s+$", text[:match.start()]):
            continue
        position = match.end()
        if text.startswith("#", position):
            position = skip_parameters(text, position)
            if position is None:
                raise ReportError(f"{path}: unbalanced parameter list after {match.group(1)}")
        name = name_pattern.match(text, position)
        if name:
            instances.append((match.group(1), name.group(1)))
    if not instances:
        raise ReportError(f"{path}: no unit instance found")
    return instances


def check_coverage(top, units):
    """Instances of the top whose module is not among the checked units"""
    return [f"{module} ({instance})" for module, instance in top_instances(top)
            if module not in units]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--top", type=Path, required=True,
                        help="top-level RTL whose units must all be laid out")
    parser.add_argument("--skip-coverage", action="store_true",
                        help="the units are a selection, so the top's instances are not checked against them")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"{'unit':16} {'cells':>8} {'synth':>8} {'hold':>7} {'area um2':>10} {'macros':>6} "
          f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
          f"{'WC rec':>8} {'WC rem':>7} {'BC rec':>8} {'BC rem':>7} {'DRC':>5} {'untimed':>7} "
          f"{'equiv':>5} {'layout s':>8} {'RTL':>10}  result")
    failed = 0
    for unit in args.units:
        try:
            figures, equivalence, misses = check_unit(args.root, unit)
        except ReportError as error:
            print(f"{unit:16} FAIL: {error}{route_note(args.root, unit)}")
            failed += 1
            continue
        result = "PASS" if not misses else "FAIL: " + ", ".join(misses)
        failed += bool(misses)
        print(f"{unit:16} {figures['cells']:>8} {figures['synth_cells']:>8} {figures['hold_buffers']:>7} "
              f"{figures['area']:>10.1f} {figures['macros']:>6} "
              f"{figures[('WC', 'setup')]:>9.1f} {figures[('WC', 'hold')]:>8.1f} "
              f"{figures[('BC', 'setup')]:>9.1f} {figures[('BC', 'hold')]:>8.1f} "
              f"{figures[('WC', 'recovery')]:>8.1f} {figures[('WC', 'removal')]:>7.1f} "
              f"{figures[('BC', 'recovery')]:>8.1f} {figures[('BC', 'removal')]:>7.1f} "
              f"{figures['drc']:>5} {sum(figures[name] for name in UNTIMED):>7} "
              f"{equivalence:>5} {figures['layout_seconds']:>8} "
              f"{figures['rtl_commit']:>10}  {result}")
    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units pass")

    if args.skip_coverage:
        print(f"pnr: coverage of {args.top} skipped, because only {' '.join(args.units)} "
              f"{'was' if len(args.units) == 1 else 'were'} named")
        return 1 if failed else 0
    try:
        uncovered = check_coverage(args.top, set(args.units))
    except ReportError as error:
        print(f"pnr: coverage FAIL: {error}")
        return 1
    if uncovered:
        print(f"pnr: coverage FAIL: not among the units checked: {', '.join(uncovered)}")
        return 1
    print(f"pnr: coverage PASS: every unit instance of {args.top} is among the units checked")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
