#!/usr/bin/env python3
"""Summary of make pnr: a row for each laid-out unit, then its worst paths."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Both blocks run at 480 MHz, and a layout at a longer period misses.
CLOCK_PERIOD_PS = 1e6 / 480
FIGURES = ["cells", "area", "unrouted_nets"] + [
    f"{kind}_{corner}"
    for corner in CORNERS
    for kind in ("setup_wns", "setup_tns", "hold_wns", "hold_tns")
]

PATHS = [f"{check}_path_{corner}" for corner in CORNERS for check in ("setup", "hold")]
CROSSINGS = [f"{check}_cross_{corner}" for corner in CORNERS for check in ("setup", "hold")]


class ReportError(Exception):
    pass


def port_timing(results, unit):
    """Clock period of the routed constraints, and the port bits of the routed
    netlist that lack a minimum or a maximum delay"""
    netlist = results / "6_final.v"
    sdc = results / "6_final.sdc"
    for path in (netlist, sdc):
        if not path.is_file():
            raise ReportError(f"{unit}: {path.name} is missing")

    ports = {}
    text = netlist.read_text().split("endmodule")[0]
    for direction, msb, lsb, name in re.findall(
        r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;", text, re.M
    ):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            for bit in range(low, high + 1):
                ports[f"{name}[{bit}]"] = direction
        else:
            ports[name] = direction
    if not ports:
        raise ReportError(f"{unit}: no ports read from 6_final.v")

    clocks = set()
    periods = []
    delays = set()
    for line in sdc.read_text().splitlines():
        targets = re.search(r"\[get_ports \{([^}]*)\}\]\s*$", line)
        if line.startswith("create_clock") and targets:
            clocks.update(targets.group(1).split())
            period = re.search(r"\s-period\s+([0-9.]+)", line)
            if not period:
                raise ReportError(f"{unit}: 6_final.sdc: no period in '{line}'")
            periods.append(float(period.group(1)))
        kind = re.match(r"set_(input|output)_delay\b", line)
        bound = re.search(r"\s-(min|max)\b", line)
        if kind and bound and targets:
            for port in targets.group(1).split():
                delays.add((port, kind.group(1), bound.group(1)))
    if not clocks:
        raise ReportError(f"{unit}: 6_final.sdc creates no clock on a port")

    untimed = 0
    for port, direction in ports.items():
        if port in clocks:
            continue
        if direction == "inout" or any((port, direction, bound) not in delays for bound in ("min", "max")):
            untimed += 1
    return max(periods), untimed


def unit_figures(unit_dir, unit, top):
    reports = unit_dir / "flow" / "reports" / "asap7" / top / "base"

    # figures of the final report hook
    path = reports / "6_unit.rpt"
    if not path.is_file():
        raise ReportError(f"{unit}: 6_unit.rpt is missing")
    figures = {}
    paths = {}
    crossings = {}
    for line in path.read_text().splitlines():
        words = line.split()
        # worst paths, and those between the instances of a whole block's top level
        kind = re.fullmatch(r"(setup|hold)_(path|cross)_\w+", words[0]) if words else None
        if kind and kind.group(2) == "cross" and words[1:] == ["none"]:
            crossings[words[0]] = None
            continue
        if kind and len(words) == 5:
            target = paths if kind.group(2) == "path" else crossings
            try:
                target[words[0]] = (float(words[1]), int(words[2]), words[3], words[4])
            except ValueError:
                raise ReportError(f"{unit}: 6_unit.rpt: cannot read '{line}'")
            continue
        if len(words) != 2:
            raise ReportError(f"{unit}: 6_unit.rpt: cannot read '{line}'")
        figures[words[0]] = words[1]
    if figures.get("design") != top:
        raise ReportError(f"{unit}: 6_unit.rpt names design {figures.get('design')}, not {top}")
    for name in FIGURES:
        if name not in figures:
            raise ReportError(f"{unit}: 6_unit.rpt has no {name}")
        try:
            figures[name] = float(figures[name])
        except ValueError:
            raise ReportError(f"{unit}: 6_unit.rpt: {name} is not a number")
    for name in PATHS:
        if name not in paths:
            raise ReportError(f"{unit}: 6_unit.rpt has no {name}")
    figures["paths"] = paths
    if crossings and set(crossings) != set(CROSSINGS):
        raise ReportError(f"{unit}: 6_unit.rpt gives only some of the paths between instances")
    figures["crossings"] = crossings

    # The router writes its violations to the DRC report, which stays empty
    # when there are none.
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        raise ReportError(f"{unit}: the router's DRC report 5_route_drc.rpt is missing")
    text = path.read_text()
    figures["drc"] = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and figures["drc"] == 0:
        raise ReportError(f"{unit}: 5_route_drc.rpt lists no violation it can read")

    # minimum and maximum delays of every port but the clock
    figures["period"], figures["untimed_ports"] = port_timing(unit_dir / "flow" / "results" / "asap7" / top / "base", unit)

    # cell count of the unit's synthesis, before the layout's buffers
    path = unit_dir / "synth" / "cell_count"
    if not path.is_file():
        raise ReportError(f"{unit}: the synthesis cell count is missing")
    try:
        figures["synth_cells"] = int(path.read_text())
    except ValueError:
        raise ReportError(f"{unit}: the synthesis cell count is not a number")

    # equivalence verdict
    path = unit_dir / "eq" / "verdict"
    if not path.is_file():
        raise ReportError(f"{unit}: the equivalence verdict is missing")
    figures["equivalence"] = path.read_text().strip() or "empty verdict"

    # Wall time of the run, from the copy of the sources at its start to the
    # equivalence verdict at its end.
    sources = unit_dir / "src"
    if not sources.is_dir():
        raise ReportError(f"{unit}: the copy of the sources is missing")
    figures["minutes"] = (path.stat().st_mtime - sources.stat().st_mtime) / 60
    return figures


def closed(figures):
    return (
        figures["period"] <= CLOCK_PERIOD_PS
        and figures["unrouted_nets"] == 0
        and figures["drc"] == 0
        and figures["untimed_ports"] == 0
        and all(figures[f"setup_wns_{c}"] >= 0 and figures[f"hold_wns_{c}"] >= 0 for c in CORNERS)
    )


def parse_unit(word):
    """BLOCK:UNIT:TOP, where UNIT names the run's folder and TOP its module"""
    parts = word.split(":")
    if len(parts) != 3 or not all(parts):
        sys.exit(f"report.py: cannot read unit '{word}', expected BLOCK:UNIT:TOP")
    return parts


def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py PNR_BUILD BLOCK:UNIT:TOP...")
    build = Path(sys.argv[1])
    units = [parse_unit(word) for word in sys.argv[2:]]

    header = ["Block", "Unit", "Synthesized", "Routed", "Area (um2)", "Clock (ps)"]
    for corner in CORNERS:
        header += [f"WNS {corner}", f"TNS {corner}", f"Hold WNS {corner}"]
    header += ["DRC", "Unrouted", "Untimed ports", "Layout", "Equivalence", "Time (min)"]
    rows = []
    reported = []
    errors = []
    failed = False
    for block, unit, top in units:
        try:
            figures = unit_figures(build / unit, unit, top)
        except ReportError as error:
            errors.append(str(error))
            failed = True
            rows.append([block, unit] + ["-"] * (len(header) - 4) + ["no report", "-"])
            continue
        row = [block, unit, f"{figures['synth_cells']:,}", f"{figures['cells']:,.0f}", f"{figures['area']:,.1f}"]
        row.append(f"{figures['period']:.0f}")
        for corner in CORNERS:
            row += [
                f"{figures[f'setup_wns_{corner}']:+.1f}",
                f"{figures[f'setup_tns_{corner}']:.1f}",
                f"{figures[f'hold_wns_{corner}']:+.1f}",
            ]
        layout = "met" if closed(figures) else "missed"
        row += [str(figures["drc"]), f"{figures['unrouted_nets']:.0f}", str(figures["untimed_ports"])]
        row += [layout, figures["equivalence"]]
        row.append(f"{figures['minutes']:.1f}")
        failed |= layout != "met" or figures["equivalence"] != "pass"
        rows.append(row)
        reported.append((block, unit, figures))

    print_table(header, rows)

    # worst path of each check and corner
    print()
    path_rows = []
    for block, unit, figures in reported:
        for name in PATHS:
            slack, levels, start, end = figures["paths"][name]
            check, _, corner = name.split("_")
            path_rows.append([unit, f"{check} {corner}", f"{slack:+.1f}", str(levels), start, end])
    print_table(["Unit", "Check", "Slack", "Levels", "Start", "End"], path_rows)

    # worst paths between the units and queues of a block laid out whole
    cross_rows = []
    for block, unit, figures in reported:
        for name, path in figures["crossings"].items():
            check, _, corner = name.split("_")
            if path is None:
                cross_rows.append([unit, f"{check} {corner}", "-", "-", "none found", "-"])
                continue
            slack, levels, start, end = path
            cross_rows.append([unit, f"{check} {corner}", f"{slack:+.1f}", str(levels), start, end])
    if cross_rows:
        print()
        print("Between instances of the top level")
        print_table(["Unit", "Check", "Slack", "Levels", "Start", "End"], cross_rows)

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
