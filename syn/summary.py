#!/usr/bin/env python3
"""Collect the per-unit synthesis and timing results into one table."""

import argparse
import json
import pathlib
import re
import sys

OUT = pathlib.Path("build/synth")
RAM_MAX_BITS = 4096


def read_stat(path):
    text = path.read_text()
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.search(r"Chip area for module .*: ([\d.]+)", text)
    if not cells or not area:
        raise ValueError(f"{path}: no cell count or area")
    macros = sum(int(m.group(1)) for m in re.finditer(r"^\s+(\d+)\s+\S+\s+fakeram\S+$", text, re.M))
    return int(cells.group(1)), float(area.group(1)), macros


def large_rams(path):
    """Writable memories left for Yosys that should have gone through the macros."""
    design = json.loads(path.read_text())
    found = []
    for module, info in design["modules"].items():
        for name, cell in info["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            params = {key: int(value, 2) for key, value in cell["parameters"].items() if key in ("SIZE", "WIDTH", "WR_PORTS")}
            bits = params["SIZE"] * params["WIDTH"]
            if params["WR_PORTS"] > 0 and bits > RAM_MAX_BITS:
                found.append(f"{module}.{name} ({params['SIZE']} x {params['WIDTH']})")
    return found


def read_summary(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, *rest = line.split()
        fields[key] = rest
    needed = ("path", "failing_endpoints", "port_out", "port_in", "port_through")
    if any(key not in fields for key in needed):
        raise ValueError(f"{path}: incomplete timing summary")
    start, end, slack = fields["path"]
    stage = fields.get("stage", ["-", "-"])
    ports = {}
    for key, column in (("port_out", 2), ("port_in", 3), ("port_through", 3)):
        ports[key] = "-" if fields[key] == ["none"] else f"{float(fields[key][column]):.1f}"
    return (start, end, float(slack), int(fields["failing_endpoints"][0]), f"{stage[0]}/{stage[1]}",
            ports["port_out"], ports["port_in"], ports["port_through"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="large")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    problems = []
    for unit in args.units:
        report = OUT / "reports" / f"{unit}_{args.build}"
        error = report.with_suffix(".error")
        if error.exists():
            problems.append(f"{unit}: {error.read_text().strip()}")
            rows.append((unit, "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "not run"))
            continue
        try:
            cells, area, macros = read_stat(report.with_suffix(".stat"))
            start, end, slack, failing, stage, out_arrival, in_slack, through_slack = read_summary(
                report.with_suffix(".summary"))
        except (OSError, ValueError) as exc:
            problems.append(f"{unit}: {exc}")
            rows.append((unit, "-", "-", "-", "-", "-", "-", "-", "-", "-", "-", "unreadable"))
            continue
        name = f"{unit}_{args.build}"
        try:
            rams = large_rams(OUT / name / "results" / "asap7" / name / "base" / "mem.json")
        except (OSError, ValueError, KeyError) as exc:
            rams = [f"memory list unreadable ({exc})"]
        for ram in rams:
            problems.append(f"{unit}: writable memory over {RAM_MAX_BITS} bits outside the macros: {ram}")
        if slack < 0:
            problems.append(f"{unit}: setup slack {slack:.1f} ps on {failing} endpoints")
        rows.append((unit, str(cells), f"{area:.1f}", str(macros), f"{slack:.1f}", str(failing), stage,
                     out_arrival, in_slack, through_slack, start, end))

    header = ("unit", "cells", "area um2", "macros", "WC slack ps", "failing", "stage ps/fanout",
              "output arrival ps", "input slack ps", "through slack ps", "startpoint", "endpoint")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(col.ljust(width) for col, width in zip(row, widths)).rstrip() for row in [header] + rows]
    table = "\n".join(lines)
    print(table)
    (OUT / f"summary_{args.build}.txt").write_text(table + "\n")

    for problem in problems:
        print("synth:", problem)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
