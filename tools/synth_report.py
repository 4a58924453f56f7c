#!/usr/bin/env python3
"""Summary of a synth.sh run; exits 1 on a missing or unparsed report."""

import re
import sys
from pathlib import Path

LOOPS = {
    "bae_range": "arithmetic coder range update (range_q to range_q)",
    "bae_low": "arithmetic coder low update (low_q to low_q)",
    "ctx_forward": "context update and forward (written_state_q to written_state_q)",
    "ctx_write": "context update into the array (update_read_q to ctx_q)",
    "ctx_read": "context read (ctx_q to update_read_q)",
}


class ReportError(Exception):
    pass


def read(out_dir, name):
    path = out_dir / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{name}: missing or empty")
    return path.read_text()


def flow_figures(log):
    match = re.search(
        r"FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the clock of (\d+) ps is (met with|missed by) ([\d.]+) ps", log)
    if not match:
        raise ReportError("synth.log: no FLOW-040 figure in a known form")
    slack = float(match[6]) * (1 if match[5] == "met with" else -1)
    return {"cells": int(match[1]), "registers": int(match[2]),
            "area": float(match[3]), "period": int(match[4]), "slack": slack}


def results(text):
    figures = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} (-?[\d.]+)$", text, re.M)
        if not match:
            raise ReportError(f"results.txt: no '{key}'")
        figures[key] = float(match[1])
    return figures


def hierarchy(text):
    modules = {}
    total = None
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        match = re.search(r"^\s+(\d+)\s+([\d.]+) cells$", body, re.M)
        if not match:
            raise ReportError(f"cells_by_module.txt: no cell line for {name}")
        if name == "design hierarchy":
            total = (int(match[1]), float(match[2]))
            continue
        subs = [(int(n), m) for n, m in re.findall(r"^\s+(\d+)\s+-\s{3}(\S+)$", body, re.M)]
        macros = [(int(n), float(a), c) for n, a, c in
                  re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(fakeram\S*)$", body, re.M)]
        modules[name] = {"cells": int(match[1]), "area": float(match[2]),
                         "subs": subs, "macros": macros}
    if total is None:
        raise ReportError("cells_by_module.txt: no design hierarchy total")
    return modules, total


def subtree(modules, name):
    """Cells and area of a module and everything below it."""
    module = modules.get(name)
    if module is None:
        raise ReportError(f"cells_by_module.txt: no section for {name}")
    cells = module["cells"]
    area = module["area"]
    for count, sub in module["subs"]:
        sub_cells, sub_area = subtree(modules, sub)
        cells += count * sub_cells
        area += count * sub_area
    return cells, area


def unit_name(module):
    if module.startswith("akb_fifo"):
        return "queues between units (akb_fifo)"
    return module


def paths(text, name):
    found = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.M):
        head = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", block)
        if not head:
            continue
        start = re.search(r"^Startpoint (\S+),", block, re.M)
        rows = re.findall(r"^\s+-?[\d.]+\s+-?[\d.]+ [v^].* -> ", block, re.M)
        if not start or not rows:
            raise ReportError(f"{name}: path to {head[1]} does not parse")
        # levels count the logic cells, not the launching register
        levels = sum(1 for row in rows if "/CLK -> " not in row)
        found.append({"end": head[1], "slack": float(head[2]), "start": start[1],
                      "levels": levels})
    if not found:
        raise ReportError(f"{name}: no timed path")
    return found


def estimate_paths(text):
    found = []
    for block in re.split(r"^(?=Path from )", text, flags=re.M):
        head = re.match(r"Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
                        r"is needed at (-?[\d.]+), slack (-?[\d.]+)", block)
        if not head:
            continue
        rows = re.findall(r"^\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+ \(", block, re.M)
        if not rows:
            raise ReportError(f"estimate.txt: path to {head[2]} does not parse")
        found.append({"start": head[1], "end": head[2], "slack": float(head[6]),
                      "levels": len(rows) - 1})
    if not found:
        raise ReportError("estimate.txt: no path")
    return sorted(found, key=lambda path: path["slack"])


def ends(text):
    found = re.findall(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", text, re.M)
    if not found:
        raise ReportError("worst_ends.txt: no endpoint")
    return [(end, float(slack), start) for end, slack, start in found]


def main():
    out_dir = Path(sys.argv[1])
    top = sys.argv[2]
    flow = flow_figures(read(out_dir, "synth.log"))
    timed = results(read(out_dir, "results.txt"))
    modules, total = hierarchy(read(out_dir, "cells_by_module.txt"))

    print(f"Cells {flow['cells']} ({flow['registers']} registers), area {flow['area']:.1f} um2")
    print(f"Clock {flow['period']} ps: slack {flow['slack']:+.1f} ps by the layout estimate, "
          f"{timed['worst slack']:+.1f} ps (total {timed['total negative slack']:.1f} ps) "
          f"by ideal clocks and fan-out wires")

    # units: the modules below the top, and the top's own glue logic
    units = {}
    for count, sub in modules[top]["subs"]:
        cells, area = subtree(modules, sub)
        entry = units.setdefault(unit_name(sub), [0, 0, 0.0])
        entry[0] += count
        entry[1] += count * cells
        entry[2] += count * area
    units[f"{top} (logic between units)"] = [1, modules[top]["cells"], modules[top]["area"]]
    sum_cells = sum(entry[1] for entry in units.values())
    sum_area = sum(entry[2] for entry in units.values())
    if sum_cells != total[0] or abs(sum_area - total[1]) > 0.01 * len(units):
        raise ReportError(f"cells_by_module.txt: units add up to {sum_cells} cells, "
                          f"{sum_area:.1f}, not {total[0]}, {total[1]:.1f}")
    print("\nUnit                                  Cells        Area")
    for name, (_, cells, area) in sorted(units.items(), key=lambda item: -item[1][2]):
        print(f"{name:36s} {cells:8d} {area:11.1f}")
    print(f"{'total':36s} {total[0]:8d} {total[1]:11.1f}")

    macros = {}
    for module in modules.values():
        for count, area, cell in module["macros"]:
            macros.setdefault(cell, [0, area])
    flat = read(out_dir, "cells.txt")
    print("\nMacro                 Count        Area")
    for cell in sorted(macros):
        match = re.search(rf"^\s+(\d+)\s+([\d.]+)\s+{cell}$", flat, re.M)
        if not match:
            raise ReportError(f"cells.txt: no count for {cell}")
        print(f"{cell:20s} {int(match[1]):6d} {float(match[2]):11.1f}")
    if not macros:
        print("none")
    memories = read(out_dir, "memories.txt")
    built = [line for line in memories.splitlines() if line and not line.startswith("#")]
    print(f"Memories built from registers: {len(built)}")
    for line in built:
        print(f"  {line}")

    print("\nLatest paths by the layout estimate (slack ps, logic levels, start -> end)")
    for path in estimate_paths(read(out_dir, "estimate.txt")):
        print(f"{path['slack']:9.1f} {path['levels']:4d}  {path['start']} -> {path['end']}")

    print("\nBy ideal clocks and fan-out wires, before repair")
    print("Worst endpoints (slack ps, end, start)")
    for end, slack, start in ends(read(out_dir, "worst_ends.txt")):
        print(f"{slack:9.1f}  {end}  from {start}")
    print("\nWorst paths (slack ps, logic levels, start -> end)")
    for path in paths(read(out_dir, "worst_paths.txt"), "worst_paths.txt"):
        print(f"{path['slack']:9.1f} {path['levels']:4d}  {path['start']} -> {path['end']}")

    # only the encoder has loops planned around
    loops = LOOPS if top == "akb_ec" else {}
    if loops:
        print("\nCritical loops (worst path of each)")
    for name, label in loops.items():
        path = paths(read(out_dir, f"loop_{name}.txt"), f"loop_{name}.txt")[0]
        print(f"{path['slack']:9.1f} {path['levels']:4d}  {label}: "
              f"{path['start']} -> {path['end']}")

    # The estimate counts the clock tree at the ports and the buffers that
    # repair adds, and it is the figure that synthesis builds for. Ideal-clock
    # slack is shown for the shape of the paths, and it is not a verdict.
    if flow["slack"] < 0:
        print(f"\nTiming: fail, the layout estimate misses the clock by {-flow['slack']:.1f} ps")
        return 1
    print(f"\nTiming: pass, {flow['slack']:.1f} ps to spare by the layout estimate")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        sys.exit(1)
