#!/usr/bin/env python3
"""Table of the layout sign-off figures of every unit, and the verdict."""
import argparse
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_figures(path):
    figures = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                figures[words[0]] = words[1]
    return figures


def misses(figures):
    found = []
    if "cells" not in figures:
        return ["no layout"]
    if figures.get("unrouted_nets") != "0":
        found.append(f"unrouted nets {figures.get('unrouted_nets')}")
    if figures.get("constraints") != "pass":
        found.append("constraints " + figures.get("constraints", "not checked"))
    if figures.get("drc_violations") != "0":
        found.append(f"DRC {figures.get('drc_violations')}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            wns = figures.get(f"{check}_wns_{corner}")
            if wns is None or float(wns) < 0:
                found.append(f"{check} {corner} {wns}")
    if figures.get("equivalence") != "pass":
        found.append("equivalence " + figures.get("equivalence", "not run"))
    if figures.get("tmr", "pass") != "pass":
        found.append("TMR " + figures["tmr"])
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--tmr", nargs="*", default=[], help="units whose routed TMR copies are counted")
    parser.add_argument("--gate", nargs="*", default=[], help="result files of the gate-level runs")
    args = parser.parse_args()
    folder = args.folder
    units = args.units
    header = ["unit", "cells", "area um2"]
    for corner in CORNERS:
        header += [f"setup {corner}", f"hold {corner}"]
    header += ["DRC", "unrouted", "equivalence", "TMR", "layout s", "equiv s", "verdict"]
    rows = [header]
    failed = False
    for unit in units:
        figures = read_figures(folder / unit / "layout.txt")
        figures.update(read_figures(folder / unit / "equiv.txt"))
        if unit in args.tmr:
            figures.update(read_figures(folder / unit / "tmr.txt"))
            figures.setdefault("tmr", "not run")
        row = [unit, figures.get("cells", "-"), figures.get("area_um2", "-")]
        for corner in CORNERS:
            for check in ("setup", "hold"):
                wns = figures.get(f"{check}_wns_{corner}", "-")
                tns = figures.get(f"{check}_tns_{corner}", "-")
                row.append(f"{wns}/{tns}")
        row += [figures.get("drc_violations", "-"), figures.get("unrouted_nets", "-"),
                figures.get("equivalence", "-"), figures.get("tmr", "-"), figures.get("layout_seconds", "-"),
                figures.get("equivalence_seconds", "-")]
        found = misses(figures)
        row.append("pass" if not found else "FAIL " + ", ".join(found))
        failed |= bool(found)
        rows.append(row)

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
    lines.append("slack as WNS/TNS in ps")

    for result in args.gate:
        path = Path(result)
        verdict = path.read_text().strip().splitlines()[0] if path.exists() and path.read_text().strip() else "not run"
        lines.append(f"gate-level run {path.parent.name}/{path.stem}: {verdict}")
        failed |= verdict != "pass"
    if not args.gate:
        lines.append("gate-level run: none given")
        failed = True

    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
