#!/usr/bin/env python3
"""Summarize the synthesis reports of the OpenROAD flow for one design."""

import argparse
import os
import re
import sys

CELL_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S+)\s*$")
AREA_LINE = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)")
PATH_LINE = re.compile(r"^(-?[0-9.]+) (\S+) (\S+)$")
HIER_LINE = re.compile(r"^\s*(\d+)\s+\S+ ( *)(\S+)$")
WORST_PATHS = 10
RESET_HEAD = "reset assertion, reset net unbuffered"


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def cell_table(lines, design):
    # the whole-design table follows the last "Count including submodules"
    # header when the netlist keeps its hierarchy, else the design's own section
    starts = [i for i, line in enumerate(lines) if "Count including submodules" in line]
    modules = [line for line in lines if line.startswith("=== ") and "hierarchy" not in line]
    if starts:
        begin = starts[-1]
    elif len(modules) > 1:
        raise ReportError("synth_stat.txt has several modules and no hierarchy table")
    else:
        heads = [i for i, line in enumerate(lines) if line.strip() == f"=== {design} ==="]
        if not heads:
            raise ReportError(f"no cell table for {design} in synth_stat.txt")
        begin = heads[0]

    total = None
    cells = {}
    area = None
    for line in lines[begin:]:
        found = AREA_LINE.match(line)
        if found:
            area = float(found.group(2))
            break
        found = CELL_LINE.match(line)
        if not found:
            continue
        count, name = int(found.group(1)), found.group(3)
        if name == "cells":
            total = count
        elif total is not None and name != "submodules" and "$" not in name:
            cells[name] = cells.get(name, 0) + count
        if name == "submodules":
            break

    if total is None or not cells:
        raise ReportError("cell table of synth_stat.txt has no cell lines")
    if area is None:
        for line in lines[begin:]:
            found = AREA_LINE.match(line)
            if found:
                area = float(found.group(2))
                break
    if area is None:
        raise ReportError("synth_stat.txt has no chip area line")
    if sum(cells.values()) != total:
        raise ReportError(f"cell types add up to {sum(cells.values())}, not {total}")
    return total, cells, area


def unit_cells(lines, design):
    # The hierarchy table gives each module's own cells, its submodules
    # indented below it, so a unit's count adds up its indented rows.
    starts = [i for i, line in enumerate(lines) if line.strip() == "=== design hierarchy ==="]
    units = []
    if not starts:
        return units
    for line in lines[starts[-1] + 1:]:
        found = HIER_LINE.match(line)
        if not found:
            if units and not line.strip():
                break
            continue
        count, indent, name = int(found.group(1)), found.group(2), found.group(3)
        if name == design or not name.startswith("brc_"):
            continue
        if not indent:
            units.append([name.split("$")[0], count])
        elif units:
            units[-1][1] += count
    return units


def path_table(lines, end, what):
    # "key value" lines, then one path a line from "slack startpoint endpoint" to the end line
    header = {}
    paths = []
    in_table = False
    for line in lines:
        if not in_table:
            if line == "slack startpoint endpoint":
                in_table = True
            elif line and " " in line:
                key, value = line.split(" ", 1)
                header[key] = value
            continue
        if line == end:
            if "paths" not in header or not paths or len(paths) != int(header["paths"]):
                raise ReportError(f"{what} path count does not match its table")
            return header, paths
        found = PATH_LINE.match(line)
        if not found:
            raise ReportError(f"unparsed {what} line: {line}")
        paths.append((float(found.group(1)), found.group(2), found.group(3)))
    raise ReportError(f"synth_timing.rpt has no complete {what} table")


def timing_table(lines):
    header, paths = path_table(lines, "end of paths", "timing")
    for key in ("corner", "checks", "period"):
        if key not in header:
            raise ReportError(f"synth_timing.rpt header lacks {key}")
    if header["corner"] != "WC":
        raise ReportError(f"timing is at corner {header['corner']}, not WC")
    return header, paths


def reset_table(lines):
    # listed after the data pins when the constraints time the fall of rst_n
    heads = [i for i, line in enumerate(lines) if line == RESET_HEAD]
    if not heads:
        return None
    return path_table(lines[heads[0] + 1:], "end of reset paths", "reset timing")[1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="flow work folder (WORK_HOME)")
    parser.add_argument("--design", default=os.environ.get("DESIGN_NAME", "brc_afd_top"))
    args = parser.parse_args()

    base = os.path.join(args.work, "reports", "asap7", args.design, "base")
    netlist = os.path.join(args.work, "results", "asap7", args.design, "base", "1_2_yosys.v")
    try:
        stat = read(os.path.join(base, "synth_stat.txt"))
        total, cells, area = cell_table(stat, args.design)
        units = unit_cells(stat, args.design)
        timing_path = os.path.join(base, "synth_timing.rpt")
        timing = read(timing_path)
        header, paths = timing_table(timing)
        reset_paths = reset_table(timing)
        if reset_paths is None and args.design == "brc_afd_top":
            raise ReportError("synth_timing.rpt has no reset assertion table for the top")
        if not os.path.isfile(netlist):
            raise ReportError(f"missing netlist {netlist}")
        if os.path.getmtime(timing_path) < os.path.getmtime(netlist):
            raise ReportError("synth_timing.rpt is older than the netlist")
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 2

    macros = {name: count for name, count in cells.items() if name.startswith("fake")}
    flops = sum(count for name, count in cells.items() if name.startswith(("DFF", "SDF")))
    latches = sum(count for name, count in cells.items() if name.startswith(("DHL", "DLL")))
    std_cells = total - sum(macros.values())

    print(f"design            {args.design}")
    print(f"cells             {total} ({std_cells} standard cells)")
    print(f"flops             {flops}")
    print(f"latches           {latches}")
    for name in sorted(macros):
        print(f"macro             {name} x {macros[name]}")
    print(f"area              {area:.1f} um2")
    for name, count in units:
        print(f"unit              {name} {count} cells")

    failing = [path for path in paths if path[0] < 0]
    worst = paths[0][0]
    print(f"timing            corner {header['corner']}, {header['checks']}, period {float(header['period']):.0f} ps")
    print(f"worst slack       {worst:.1f} ps")
    print(f"failing endpoints {len(failing)} of the {len(paths)} worst")
    print("slack(ps)  startpoint -> endpoint")
    for slack, start, end in paths[:WORST_PATHS]:
        print(f"{slack:9.1f}  {start} -> {end}")

    # The reset net has no buffers before placement, so this slack is printed
    # and does not fail the target.
    if reset_paths:
        print("reset assertion   reset net unbuffered, not a check before placement")
        print(f"reset worst slack {reset_paths[0][0]:.1f} ps over {len(reset_paths)} outputs")
        for slack, start, end in reset_paths[:WORST_PATHS]:
            print(f"{slack:9.1f}  {start} -> {end}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
