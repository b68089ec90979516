#!/usr/bin/env python3
"""Prints the figures of one unit's layout from the flow's reports.

Usage: syn/pnr_report.py RUN_DIR UNIT [--header]
Exits 1 when a report, a section or a line is missing or unreadable, and 3
when the layout misses sign-off: a negative setup or hold WNS or TNS at WC or
BC, an unrouted net or a router DRC.
"""

import json
import sys
from pathlib import Path

COLUMNS = [
    ("unit", "{:<12}"),
    ("setup_wns_WC", "{:>12}"),
    ("setup_tns_WC", "{:>12}"),
    ("setup_wns_BC", "{:>12}"),
    ("setup_tns_BC", "{:>12}"),
    ("hold_wns_WC", "{:>11}"),
    ("hold_tns_WC", "{:>11}"),
    ("hold_wns_BC", "{:>11}"),
    ("hold_tns_BC", "{:>11}"),
    ("core_um2", "{:>9}"),
    ("util_pct", "{:>6}"),
    ("instances", "{:>9}"),
    ("macros", "{:>6}"),
    ("power_WC_mW", "{:>10}"),
    ("drc", "{:>5}"),
    ("unrouted", "{:>8}"),
    ("syn_s", "{:>6}"),
    ("layout_s", "{:>8}"),
    ("abstract_s", "{:>10}"),
]


# Slack figures of the finished layout, each judged against zero
SLACKS = [
    f"{check}_{kind}_{corner}"
    for check in ("setup", "hold")
    for corner in ("WC", "BC")
    for kind in ("wns", "tns")
]


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_pairs(path, keys):
    pairs = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: cannot parse line '{line}'")
        try:
            pairs[fields[0]] = float(fields[1])
        except ValueError:
            raise ReportError(f"{path}: cannot parse line '{line}'") from None
    for key in keys:
        if key not in pairs:
            raise ReportError(f"{path}: no {key}")
    return pairs


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return float(metrics[key])


def read_total_power(path):
    for line in read_text(path).splitlines():
        if line.startswith("Total"):
            fields = line.split()
            try:
                return float(fields[4])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: cannot parse line '{line}'") from None
    raise ReportError(f"{path}: no Total line")


def figures(run_dir, unit):
    reports = run_dir / "reports" / "asap7" / unit / "base"
    logs = run_dir / "logs" / "asap7" / unit / "base"
    corner = read_pairs(
        reports / "6_figures.rpt",
        SLACKS + ["instances", "macros", "unrouted_nets"],
    )
    times = read_pairs(
        run_dir / "run_time.rpt",
        ["synthesis_s", "layout_s", "flow_exit", "abstract_s", "abstract_exit"],
    )
    if times["flow_exit"] != 0:
        raise ReportError(f"{run_dir}: the flow exited with {int(times['flow_exit'])}")
    if times["abstract_exit"] != 0:
        raise ReportError(f"{run_dir}: the abstract step exited with {int(times['abstract_exit'])}")

    # The block layout of the top reads these views
    results = run_dir / "results" / "asap7" / unit / "base"
    for view in [f"{unit}.lef", f"{unit}_WC.lib", f"{unit}_BC.lib"]:
        if not (results / view).is_file() or (results / view).stat().st_size == 0:
            raise ReportError(f"missing abstract view {results / view}")
    row = {name: f"{corner[name]:.1f}" for name in SLACKS}
    row.update({
        "unit": unit,
        "core_um2": f"{read_metric(logs / '6_report.json', 'finish__design__core__area'):.0f}",
        "util_pct": f"{100 * read_metric(logs / '6_report.json', 'finish__design__instance__utilization'):.1f}",
        "instances": f"{corner['instances']:.0f}",
        "macros": f"{corner['macros']:.0f}",
        "power_WC_mW": f"{1000 * read_total_power(reports / '6_power_WC.rpt'):.3f}",
        "drc": f"{read_metric(logs / '5_2_route.json', 'detailedroute__route__drc_errors'):.0f}",
        "unrouted": f"{corner['unrouted_nets']:.0f}",
        "syn_s": f"{times['synthesis_s']:.0f}",
        "layout_s": f"{times['layout_s']:.0f}",
        "abstract_s": f"{times['abstract_s']:.0f}",
    })
    return row, corner


def main():
    args = sys.argv[1:]
    header = "--header" in args
    args = [arg for arg in args if arg != "--header"]
    if len(args) != 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    if header:
        print(" ".join(form.format(name) for name, form in COLUMNS))
    try:
        row, corner = figures(Path(args[0]), args[1])
    except ReportError as error:
        print(f"{args[1]:<12} no figures: {error}")
        return 1
    print(" ".join(form.format(row[name]) for name, form in COLUMNS))
    met = (
        all(corner[name] >= 0 for name in SLACKS)
        and corner["unrouted_nets"] == 0
        and row["drc"] == "0"
    )
    return 0 if met else 3


if __name__ == "__main__":
    sys.exit(main())
