#!/usr/bin/env python3
# Unit synthesis and timing summary

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_RE = re.compile(
    r"^(WC|BC)(_buffered)? (setup|hold) worst_slack (\S+) total_negative_slack (\S+)$")
ROW_FIELDS = ("cells", "macros", "area_um2", "wc_setup_raw", "wc_hold_raw", "bc_setup_raw",
              "bc_hold_raw", "wc_setup_buffered", "wc_hold_buffered", "bc_setup_buffered",
              "bc_hold_buffered", "synth_peak_gb", "timing_peak_gb", "synth_minutes")


def fail(message):
    print(f"summary: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def sections(text):
    """Split a Yosys stat report into its module sections."""
    parts = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^=== (.+) ===$", line)
        if match:
            name = match.group(1)
            parts[name] = []
        elif name is not None:
            parts[name].append(line)
    return parts


def parse_stat(path, top):
    parts = sections(read(path))
    if "design hierarchy" not in parts:
        fail(f"{path} has no design hierarchy section")
    modules = {}
    for name, lines in parts.items():
        if name == "design hierarchy":
            continue
        cells = area = None
        children = {}
        in_children = False
        for line in lines:
            fields = line.split()
            if len(fields) == 3 and fields[2] == "cells":
                cells = int(fields[0])
            elif line.strip().startswith("Chip area for module"):
                area = float(line.split(":")[1])
            elif len(fields) == 3 and fields[1:] == ["-", "submodules"]:
                in_children = True
            elif in_children and len(fields) == 3 and fields[1] == "-":
                children[fields[2]] = int(fields[0])
            elif in_children and fields:
                in_children = False
        if area is None:
            fail(f"{path} module {name} has no area")
        # A module that holds only submodules has no cell line
        cells = cells or 0
        modules[name] = {"cells": cells, "area": area, "children": children}

    # Totals of the top module from the hierarchy section
    total_cells = total_area = sequential = None
    macros = 0
    for line in parts["design hierarchy"]:
        fields = line.split()
        if len(fields) == 3 and fields[2] == "cells":
            total_cells = int(fields[0])
        elif len(fields) == 3 and fields[2].startswith("fake"):
            macros += int(fields[0])
        elif line.strip().startswith("Chip area for top module"):
            total_area = float(line.split(":")[1])
        elif "used for sequential elements" in line:
            sequential = float(line.split(":")[1].split()[0])
    if total_cells is None or total_area is None or sequential is None:
        fail(f"{path} hierarchy section lacks cells, area or sequential area")
    if top not in modules:
        fail(f"{path} has no section for top module {top}")

    # Count instances and subtree totals from the top down
    count = {top: 1}
    order = [top]
    for name in order:
        for child, number in modules[name]["children"].items():
            if child not in modules:
                fail(f"{path} names submodule {child} without its own section")
            if child not in count:
                order.append(child)
                count[child] = 0
            count[child] += count[name] * number

    def subtree(name):
        node = modules[name]
        cells, area = node["cells"], node["area"]
        for child, number in node["children"].items():
            child_cells, child_area = subtree(child)
            cells += number * child_cells
            area += number * child_area
        return cells, area

    cells, area = subtree(top)
    if cells != total_cells:
        fail(f"{path} module cells add up to {cells}, hierarchy total is {total_cells}")
    table = []
    for name in order:
        sub_cells, sub_area = subtree(name)
        table.append((name, count[name], modules[name]["cells"], sub_cells, sub_area))
    return total_cells, total_area, sequential, macros, table


def parse_slack(reports):
    slack = {}
    for corner in CORNERS:
        for suffix in ("", "_buffered"):
            path = reports / f"synth_timing_{corner.lower()}{suffix}.rpt"
            for line in read(path).splitlines():
                match = SLACK_RE.match(line.strip())
                if match:
                    kind = "buffered" if match.group(2) else "raw"
                    slack[(match.group(1), match.group(3), kind)] = float(match.group(4))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for kind in ("raw", "buffered"):
                if (corner, check, kind) not in slack:
                    fail(f"no {corner} {check} {kind} slack line in {reports}")
    return slack


def parse_time(path):
    text = read(path)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    if not peak or not wall:
        fail(f"{path} lacks peak memory or elapsed time")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return int(peak.group(1)) / 1048576, seconds / 60


def parse_boundary(path):
    lines = [line for line in read(path).splitlines() if line.startswith("boundary ")]
    for group in ("to_output", "input_to_output"):
        if not any(line.startswith(f"boundary WC {group} ") for line in lines):
            fail(f"{path} lacks the WC {group} line")
    if not any(line.startswith("boundary output ") for line in lines):
        fail(f"{path} lists no output port")
    return lines


def summarize(args):
    reports = Path(args.reports)
    work = Path(args.work)
    cells, area, sequential, macros, table = parse_stat(reports / "synth_stat.txt", args.top)
    slack = parse_slack(reports)
    synth_peak, synth_minutes = parse_time(work / "synth.time")
    timing_peak, _ = parse_time(work / "timing.time")
    boundary = parse_boundary(reports / "synth_boundary.rpt")

    row = {
        "cells": str(cells),
        "macros": str(macros),
        "area_um2": f"{area:.0f}",
        "synth_peak_gb": f"{synth_peak:.1f}",
        "timing_peak_gb": f"{timing_peak:.1f}",
        "synth_minutes": f"{synth_minutes:.0f}",
    }
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for kind in ("raw", "buffered"):
                value = slack[(corner, check, kind)] / 1000
                row[f"{corner.lower()}_{check}_{kind}"] = f"{value:+.2f}"

    out = [f"unit {args.unit}", f"top {args.top}", f"parameters {args.params or '-'}"]
    out += [f"{field} {row[field]}" for field in ROW_FIELDS]
    out.append(f"sequential_um2 {sequential:.0f}")
    out.append("")
    out.append("# slack in ns, raw as synthesized, buffered after repair_design")
    out.append("")
    out.append(f"{'module':60} {'instances':>9} {'own cells':>10} {'cells':>10} {'area um2':>10}")
    for name, number, own, sub_cells, sub_area in table:
        out.append(f"{name:60} {number:9d} {own:10d} {sub_cells:10d} {sub_area:10.0f}")
    out.append("")
    out += boundary
    Path(args.out).write_text("\n".join(out) + "\n")


def collect(directory, units):
    header = ["unit"] + list(ROW_FIELDS)
    print("\t".join(header))
    for unit in units:
        path = Path(directory) / unit / "summary.txt"
        if not path.is_file():
            fail(f"no summary for unit {unit} in {path}")
        values = {}
        for line in path.read_text().splitlines():
            fields = line.split(maxsplit=1)
            if len(fields) == 2:
                values.setdefault(fields[0], fields[1])
        missing = [field for field in header if field not in values]
        if missing:
            fail(f"{path} lacks {', '.join(missing)}")
        print("\t".join(values[field] for field in header))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--top")
    parser.add_argument("--params", default="")
    parser.add_argument("--work")
    parser.add_argument("--reports")
    parser.add_argument("--out")
    parser.add_argument("--collect", help="print one row per unit from the summaries in this folder")
    parser.add_argument("--units", nargs="+", default=[])
    args = parser.parse_args()
    if args.collect and args.units:
        collect(args.collect, args.units)
    elif all((args.unit, args.top, args.work, args.reports, args.out)):
        summarize(args)
    else:
        parser.error("give --collect with --units, or --unit, --top, --work, --reports and --out")


if __name__ == "__main__":
    main()
