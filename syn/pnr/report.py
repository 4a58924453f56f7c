#!/usr/bin/env python3
"""One table row per laid-out unit, from the reports of make pnr."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "area", "unrouted_nets"] + [
    f"{kind}_{corner}"
    for corner in CORNERS
    for kind in ("setup_wns", "setup_tns", "hold_wns", "hold_tns")
]


class ReportError(Exception):
    pass


def unit_figures(unit_dir, unit):
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"

    # figures of the final report hook
    path = reports / "6_unit.rpt"
    if not path.is_file():
        raise ReportError(f"{unit}: 6_unit.rpt is missing")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{unit}: 6_unit.rpt: cannot read '{line}'")
        figures[words[0]] = words[1]
    if figures.get("design") != unit:
        raise ReportError(f"{unit}: 6_unit.rpt names design {figures.get('design')}")
    for name in FIGURES:
        if name not in figures:
            raise ReportError(f"{unit}: 6_unit.rpt has no {name}")
        try:
            figures[name] = float(figures[name])
        except ValueError:
            raise ReportError(f"{unit}: 6_unit.rpt: {name} is not a number")

    # The router writes its violations to the DRC report, which stays empty
    # when there are none.
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        raise ReportError(f"{unit}: the router's DRC report 5_route_drc.rpt is missing")
    text = path.read_text()
    figures["drc"] = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and figures["drc"] == 0:
        raise ReportError(f"{unit}: 5_route_drc.rpt lists no violation it can read")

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
    return figures


def closed(figures):
    return (
        figures["unrouted_nets"] == 0
        and figures["drc"] == 0
        and all(figures[f"setup_wns_{c}"] >= 0 and figures[f"hold_wns_{c}"] >= 0 for c in CORNERS)
    )


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py PNR_BUILD UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]

    header = ["Unit", "Synthesized", "Routed", "Area (um2)"]
    for corner in CORNERS:
        header += [f"WNS {corner}", f"TNS {corner}", f"Hold WNS {corner}"]
    header += ["DRC", "Unrouted", "Layout", "Equivalence"]
    rows = []
    errors = []
    failed = False
    for unit in units:
        try:
            figures = unit_figures(build / unit, unit)
        except ReportError as error:
            errors.append(str(error))
            failed = True
            rows.append([unit] + ["-"] * (len(header) - 2) + ["no report"])
            continue
        row = [unit, f"{figures['synth_cells']:,}", f"{figures['cells']:,.0f}", f"{figures['area']:,.1f}"]
        for corner in CORNERS:
            row += [
                f"{figures[f'setup_wns_{corner}']:+.1f}",
                f"{figures[f'setup_tns_{corner}']:.1f}",
                f"{figures[f'hold_wns_{corner}']:+.1f}",
            ]
        layout = "met" if closed(figures) else "missed"
        row += [str(figures["drc"]), f"{figures['unrouted_nets']:.0f}", layout, figures["equivalence"]]
        failed |= layout != "met" or figures["equivalence"] != "pass"
        rows.append(row)

    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(rule)

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
