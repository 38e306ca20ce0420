#!/usr/bin/env python3
"""Summary of make synth or make pnr for each block."""

import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

CLOCK_PERIOD_PS = 1876.0
MACRO_SHAPE = re.compile(r"^fake(?:ram7|regfile)_(\d+)x(\d+)$")
TIMING_LINE = re.compile(
    r"^(WC|BC) (max|min) slack (-?\d+(?:\.\d+)?) start (\S+) end (\S+) failing (\d+)$")
PART_LINE = re.compile(r"^part (\S+) cells (\d+) macros (\d+) slack "
                       r"(?:(-?\d+(?:\.\d+)?) start (\S+) end (\S+)|none)$")
COUNT_LINE = re.compile(r"^\s+(\d+)\s+(?:(?:-|[\d.E+-]+)\s+)?(\S+)$")
RESET_TREE_LINE = re.compile(r"^reset tree loads (\d+) buffers (\d+) levels (\d+)$")
RESET_HOLD_LINE = re.compile(
    r"^reset BC min slack (-?\d+(?:\.\d+)?) start (\S+) end (\S+) failing (\d+)$")
RESET_SETUP_LINE = re.compile(
    r"^reset (port|core|unit (\S+)) WC max slack (-?\d+(?:\.\d+)?) start (\S+) end (\S+) "
    r"failing (\d+)(?: area (\d+))?(?: span (\d+) repeaters (\d+))?$")
ROUTE_TIMING_LINE = re.compile(
    r"^(WC|BC) (setup|hold) slack (-?\d+(?:\.\d+)?) failing (\d+) start (\S+) end (\S+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
ROUTE_CELL_LINE = re.compile(
    r"^cells (\d+) macros (\d+) area (\d+(?:\.\d+)?) core (\d+(?:\.\d+)?)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_stat(path):
    """Cell count and cell types of the whole design from Yosys's stat."""
    lines = read_lines(path)
    headers = [i for i, line in enumerate(lines) if line.startswith("=== ")]
    if not headers:
        raise ReportError(f"{path}: no module section")

    # The hierarchy section counts submodules in; a flat netlist has one module
    start = headers[-1]
    if len(headers) > 1 and lines[start] != "=== design hierarchy ===":
        raise ReportError(f"{path}: several modules but no design hierarchy section")
    cells = None
    types = Counter()
    for line in lines[start + 1:]:
        match = COUNT_LINE.match(line)
        if not match:
            continue
        count, name = int(match.group(1)), match.group(2)
        if name == "cells":
            cells = count
        elif cells is not None and MACRO_SHAPE.match(name):
            types[name] += count
    if cells is None:
        raise ReportError(f"{path}: no cell count")
    return cells, types


def parse_timing(path, full):
    """Worst paths per corner, the reset tree, per unit of the full build, and the macros."""
    paths = {}
    reset = {}
    parts = []
    macros = []
    ended = False
    for line in read_lines(path):
        if ended:
            raise ReportError(f"{path}: text after the end line: {line}")
        match = TIMING_LINE.match(line)
        tree = RESET_TREE_LINE.match(line)
        hold = RESET_HOLD_LINE.match(line)
        setup = RESET_SETUP_LINE.match(line)
        if match:
            corner, check, slack, start, end, failing = match.groups()
            paths[(corner, check)] = (float(slack), start, end, int(failing))
        elif tree:
            reset["loads"], reset["buffers"], reset["levels"] = map(int, tree.groups())
        elif hold:
            slack, start, end, failing = hold.groups()
            reset["hold"] = (float(slack), start, end, int(failing))
        elif setup:
            kind, unit, slack, start, end, failing, area, span, repeaters = setup.groups()
            kind = kind.split()[0]
            # The port paths have no wire, the core wire no area, a unit wire both
            if (span is None) != (kind == "port") or (area is None) != (kind != "unit"):
                raise ReportError(f"{path}: cannot parse: {line}")
            row = (kind, unit or "", float(slack), start, end, int(failing),
                   None if span is None else int(span),
                   None if repeaters is None else int(repeaters))
            if kind == "unit":
                reset.setdefault("units", []).append(row)
            elif kind in reset:
                raise ReportError(f"{path}: second reset {kind} line")
            else:
                reset[kind] = row
        elif PART_LINE.match(line):
            part, cells, macro_count, slack, start, end = PART_LINE.match(line).groups()
            slack = None if slack is None else float(slack)
            parts.append((part, int(cells), int(macro_count), slack, start, end))
        elif line.startswith("macro "):
            fields = line.split()
            if len(fields) != 3 or not MACRO_SHAPE.match(fields[2]):
                raise ReportError(f"{path}: cannot parse: {line}")
            macros.append((fields[1], fields[2]))
        elif line == "end":
            ended = True
        else:
            raise ReportError(f"{path}: cannot parse: {line}")
    if not ended:
        raise ReportError(f"{path}: cut short, no end line")
    for key in (("WC", "max"), ("BC", "min")):
        if key not in paths:
            raise ReportError(f"{path}: no {key[0]} {key[1]} path")
    # A full build has the reset pipeline, a unit alone only its own reset
    for key in ("loads", "hold", "units") + (("port", "core") if full else ()):
        if key not in reset:
            raise ReportError(f"{path}: no reset {key} line")
    if not full and len(reset["units"]) != 1:
        raise ReportError(f"{path}: {len(reset['units'])} reset unit lines for a unit")
    if full and not parts:
        raise ReportError(f"{path}: no unit lines for the full build")
    return paths, reset, parts, macros


def unit_of(part):
    """Unit instance of the full build that a kept module lies in."""
    match = re.match(r"^((?:g_\w+\[\d+\]\.)*u_\w+)", part)
    return match.group(1) if match else "top"


def merge_units(parts):
    units = {}
    for part, cells, macro_count, slack, start, end in parts:
        unit = unit_of(part)
        total_cells, total_macros, worst = units.get(unit, (0, 0, None))
        if slack is not None and (worst is None or slack < worst[0]):
            worst = (slack, start, end)
        units[unit] = (total_cells + cells, total_macros + macro_count, worst)
    return units


def memory_of(instance):
    """RAM wrapper that a macro belongs to, with bank and slot indices dropped."""
    match = re.match(r"^(.*?)[./]g_macro\b", instance)
    if not match:
        raise ReportError(f"macro {instance} is not inside a RAM wrapper")
    return re.sub(r"\\?\[\d+\\?\]", "", match.group(1)).replace("/", ".")


def macro_bits(master):
    depth, width = MACRO_SHAPE.match(master).groups()
    return int(depth) * int(width)


def parse_route(path):
    """Slack and failing endpoints per corner and check, unrouted nets and cells of a routed block."""
    slacks = {}
    unrouted = None
    cells = None
    ended = False
    for line in read_lines(path):
        if ended:
            raise ReportError(f"{path}: text after the end line: {line}")
        timing = ROUTE_TIMING_LINE.match(line)
        cell_match = ROUTE_CELL_LINE.match(line)
        if timing:
            corner, check, slack, failing, start, end = timing.groups()
            slacks[(corner, check)] = (float(slack), int(failing), start, end)
        elif cell_match:
            cells = (int(cell_match.group(1)), int(cell_match.group(2)),
                     float(cell_match.group(3)), float(cell_match.group(4)))
        elif re.match(r"^unrouted \d+$", line):
            unrouted = int(line.split()[1])
        elif line == "end":
            ended = True
        else:
            raise ReportError(f"{path}: cannot parse: {line}")
    if not ended:
        raise ReportError(f"{path}: cut short, no end line")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {corner} {check} line")
    if unrouted is None or cells is None:
        raise ReportError(f"{path}: no unrouted or cells line")
    return slacks, unrouted, cells


def count_drc(path):
    """Violations left by the detailed router."""
    return sum(1 for line in read_lines(path) if line.startswith("violation type"))


def flow_seconds(log_dir):
    """Wall-clock time of every flow step, from synthesis to the final report."""
    logs = [path for path in sorted(log_dir.glob("*.log")) if not path.name.startswith("vb_")]
    if not logs:
        raise ReportError(f"no flow logs in {log_dir}")
    total = 0.0
    for path in logs:
        for line in read_lines(path):
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return round(total)


def main_pnr(out, blocks):
    failed = False
    print(f"Routed units, clock period {CLOCK_PERIOD_PS:.0f} ps, slack in ps, "
          "WC the slow corner and BC the fast one")
    print(f"{'block':<12} {'routed':>6} {'DRC':>5} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'cells':>7} {'area um2':>9} {'util':>5} {'time s':>7}")
    for block in blocks:
        base = out / block
        reports = base / "reports" / "asap7" / block / "base"
        try:
            slacks, unrouted, cells = parse_route(reports / "vb_route.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
            seconds = flow_seconds(base / "logs" / "asap7" / block / "base")
        except ReportError as error:
            print(f"ERROR {block}: {error}")
            failed = True
            continue
        count, _, area, core = cells
        values = [slacks[(corner, check)][0]
                  for corner in ("WC", "BC") for check in ("setup", "hold")]
        print(f"{block:<12} {'yes' if unrouted == 0 else 'no':>6} {drc:>5} {values[0]:>9.1f} "
              f"{values[1]:>8.1f} {values[2]:>9.1f} {values[3]:>8.1f} {count:>7} {area:>9.1f} "
              f"{100 * area / core:>4.0f}% {seconds:>7}")
        if unrouted:
            print(f"  {unrouted} nets not routed")
        for (corner, check), (slack, failing, start, end) in sorted(slacks.items()):
            if slack < 0:
                print(f"  {corner} {check}: {failing} failing endpoints, worst {start} -> {end}")
        if unrouted or drc or min(values) < 0:
            failed = True

    if failed:
        print("pnr: FAIL")
        return 1
    print("pnr: PASS")
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "--pnr":
        return main_pnr(Path(sys.argv[2]), sys.argv[3:])
    if len(sys.argv) < 3:
        print("usage: report.py [--pnr] OUTDIR BLOCK...")
        return 2
    out = Path(sys.argv[1])
    blocks = sys.argv[2:]
    rows = []
    cells_of = {}
    memories = []
    resets = []
    failed = False
    for block in blocks:
        reports = out / block / "reports" / "asap7" / block / "base"
        try:
            cells, stat_macros = parse_stat(reports / "synth_stat.txt")
            paths, reset, parts, macros = parse_timing(reports / "vb_timing.rpt",
                                                       block.startswith("vb_top"))
        except ReportError as error:
            print(f"ERROR {block}: {error}")
            failed = True
            continue

        # Yosys and the database must agree on the macros
        odb_macros = Counter(master for _, master in macros)
        if odb_macros != stat_macros:
            print(f"ERROR {block}: macros differ, stat {dict(stat_macros)}, "
                  f"database {dict(odb_macros)}")
            failed = True
            continue

        rows.append((block, cells, len(macros), paths, parts))
        resets.append((block, reset))
        cells_of[block] = cells
        grouped = defaultdict(list)
        for instance, master in macros:
            grouped[memory_of(instance)].append(master)
        for memory in sorted(grouped):
            masters = grouped[memory]
            shapes = ", ".join(f"{n} x {m}" for m, n in sorted(Counter(masters).items()))
            memories.append((block, memory, shapes, sum(macro_bits(m) for m in masters)))

    # Blocks
    print(f"Setup at WC and hold at BC, clock period {CLOCK_PERIOD_PS:.0f} ps, "
          "before placement, reset through a buffer tree without wire")
    print(f"{'block':<12} {'cells':>8} {'macros':>6} {'WC setup ps':>11} {'failing':>7} "
          f"{'BC hold ps':>10}  worst setup path")
    for block, cells, macro_count, paths, _ in rows:
        setup = paths[("WC", "max")]
        hold = paths[("BC", "min")]
        print(f"{block:<12} {cells:>8} {macro_count:>6} {setup[0]:>11.1f} {setup[3]:>7} "
              f"{hold[0]:>10.1f}  {setup[1]} -> {setup[2]}")
        if setup[0] < 0:
            failed = True

    # Reset trees, hold without wires, and setup of each kind of reset path with
    # a repeated wire where the net crosses the core or a unit
    print()
    print("Reset trees and hold without wires")
    print(f"{'block':<12} {'loads':>6} {'buffers':>7} {'levels':>6} {'BC hold ps':>10} "
          f"{'failing':>7}  worst hold path")
    for block, reset in resets:
        hold = reset["hold"]
        print(f"{block:<12} {reset['loads']:>6} {reset['buffers']:>7} {reset['levels']:>6} "
              f"{hold[0]:>10.1f} {hold[3]:>7}  {hold[1]} -> {hold[2]}")
    print()
    print("Reset setup from the pin, across the core to the unit registers, and through each unit")
    print(f"{'block':<12} {'kind':<5} {'unit':<24} {'span um':>7} {'repeaters':>9} "
          f"{'WC setup ps':>11} {'failing':>7}  worst setup path")
    for block, reset in resets:
        rows_of_block = [reset[kind] for kind in ("port", "core") if kind in reset]
        for kind, unit, slack, start, end, failing, span, repeaters in rows_of_block + reset["units"]:
            span_text = "-" if span is None else str(span)
            repeater_text = "-" if repeaters is None else str(repeaters)
            print(f"{block:<12} {kind:<5} {unit:<24} {span_text:>7} {repeater_text:>9} "
                  f"{slack:>11.1f} {failing:>7}  {start} -> {end}")
            if slack < 0:
                failed = True

    # Units of the full build
    for block, _, _, _, parts in rows:
        if not parts:
            continue
        print()
        print(f"{block}: cells, macros and worst setup path of each unit")
        print(f"{'unit':<24} {'cells':>8} {'macros':>6} {'WC setup ps':>11}  worst setup path")
        for unit, (cells, macro_count, worst) in sorted(merge_units(parts).items()):
            if worst is None:
                print(f"{unit:<24} {cells:>8} {macro_count:>6} {'no path':>11}")
            else:
                print(f"{unit:<24} {cells:>8} {macro_count:>6} {worst[0]:>11.1f}  "
                      f"{worst[1]} -> {worst[2]}")
        if sum(part[1] for part in parts) != cells_of[block]:
            print(f"ERROR {block}: unit cells do not add up to the block's")
            failed = True

    # Memories
    print()
    print(f"{'block':<12} {'memory':<44} {'macros':<28} {'macro bits':>10}")
    for block, memory, shapes, bits in memories:
        print(f"{block:<12} {memory:<44} {shapes:<28} {bits:>10}")
    total_macros = sum(row[2] for row in rows)
    total_bits = sum(row[3] for row in memories)
    print(f"{'total':<12} {'':<44} {total_macros:<28} {total_bits:>10}")

    if failed:
        print("synth: FAIL")
        return 1
    print("synth: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
