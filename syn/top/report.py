#!/usr/bin/env python3
"""Prints the figures of the top's layout and the worst path into each block.

Usage: syn/top/report.py RUN_DIR
Exits non-zero when a report is missing or unreadable, and 3 when a criterion
(every net routed, no router DRC, no negative setup or hold WNS or TNS at WC
or BC) is not met. A run with no timed path between two blocks at some corner
is missing a report.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from pnr_report import (  # noqa: E402
    SLACKS,
    ReportError,
    read_metric,
    read_pairs,
    read_text,
    read_total_power,
)

DESIGN = "sl_ddrc"
CHECKS = [("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC")]

PIN_START = re.compile(r'^\s*pin\("?([^")]+)"?\)\s*\{')
RELATED = re.compile(r'^\s*related_pin\s*:\s*"?([^";]+)"?\s*;')
TYPE = re.compile(r'^\s*timing_type\s*:\s*"?([^";]+)"?\s*;')


def timing_classes(lib):
    """Sorts each pin of a timing model by its arcs: clocked, through or none."""
    checked, launched, through = set(), set(), set()
    pins = []
    pin = None
    related = None
    for line in read_text(lib).splitlines():
        match = PIN_START.match(line)
        if match:
            pin = match.group(1)
            pins.append(pin)
            continue
        match = RELATED.match(line)
        if match and pin:
            related = match.group(1)
            continue
        match = TYPE.match(line)
        if match and pin and related:
            kind = match.group(1)
            if kind.startswith(("setup", "hold", "recovery", "removal")):
                checked.add(pin)
            elif kind in ("rising_edge", "falling_edge"):
                launched.add(pin)
            elif kind.startswith("combinational"):
                through.add(pin)
                through.update(related.split())
            related = None
    if not pins:
        raise ReportError(f"{lib}: no pins")
    classes = {}
    for name in pins:
        if name in checked or name in launched:
            classes[name] = "clocked"
        elif name in through:
            classes[name] = "through"
        else:
            classes[name] = "none"
    return classes


def untimed(run_dir, reports):
    """Block pins whose model has no arc, by unit, split by what they reach."""
    views = {}
    for line in read_text(run_dir / "views.txt").splitlines():
        fields = line.split()
        if len(fields) != 4:
            raise ReportError(f"views.txt: cannot parse line '{line}'")
        views[fields[0]] = Path(fields[1]) / f"{fields[0]}_WC.lib"
    classes = {unit: timing_classes(lib) for unit, lib in views.items()}
    counts = defaultdict(lambda: defaultdict(int))
    examples = defaultdict(list)
    for line in read_text(reports / "6_block_pins.rpt").splitlines():
        fields = line.split()
        if len(fields) != 7:
            raise ReportError(f"6_block_pins.rpt: cannot parse line '{line}'")
        instance, master, pin, _, blocks, cells, ports = fields
        if master not in classes:
            raise ReportError(f"6_block_pins.rpt: no timing model read for {master}")
        if pin == "clk":
            continue
        kind = classes[master].get(pin)
        if kind is None:
            raise ReportError(f"{master} has no pin {pin} in its timing model")
        reach = "open"
        if int(blocks) > 0:
            reach = "block"
        elif int(cells) > 0:
            reach = "cell"
        elif int(ports) > 0:
            reach = "port"
        counts[master][(kind, reach)] += 1
        if kind == "none" and reach != "open" and len(examples[master]) < 3:
            examples[master].append(f"{instance}/{pin}")
    return counts, examples


def between(reports):
    """Worst setup and hold paths at both corners from one block to another."""
    paths = {}
    for line in read_text(reports / "6_between.rpt").splitlines():
        fields = line.split()
        if len(fields) != 4:
            raise ReportError(f"6_between.rpt: cannot parse line '{line}'")
        try:
            paths[fields[0]] = (float(fields[1]), fields[2], fields[3])
        except ValueError:
            raise ReportError(f"6_between.rpt: cannot parse line '{line}'") from None
    for check in (f"{kind}_{corner}" for kind, corner in CHECKS):
        if check not in paths:
            raise ReportError(f"6_between.rpt: no {check} path between blocks")
    return paths


def figures(run_dir):
    reports = run_dir / "reports" / "asap7" / DESIGN / "base"
    logs = run_dir / "logs" / "asap7" / DESIGN / "base"
    corner = read_pairs(
        reports / "6_figures.rpt",
        SLACKS + ["instances", "macros", "unrouted_nets", "die_um2", "unpowered_blocks",
                  "signal_nets", "routed_nets"],
    )
    times = read_pairs(run_dir / "run_time.rpt", ["synthesis_s", "layout_s", "flow_exit"])
    if times["flow_exit"] != 0:
        raise ReportError(f"{run_dir}: the flow exited with {int(times['flow_exit'])}")
    report = logs / "6_report.json"
    rows = [
        (f"{kind} {figure.upper()} at {where} (ps)", f"{corner[f'{kind}_{figure}_{where}']:.1f}")
        for kind, where in CHECKS
        for figure in ("wns", "tns")
    ]
    rows += [
        ("die area (um2)", f"{corner['die_um2']:.0f}"),
        ("core area (um2)", f"{read_metric(report, 'finish__design__core__area'):.0f}"),
        ("utilization (%)",
         f"{100 * read_metric(report, 'finish__design__instance__utilization'):.1f}"),
        ("instances", f"{corner['instances']:.0f}"),
        ("blocks", f"{corner['macros']:.0f}"),
        ("blocks off the grid", f"{corner['unpowered_blocks']:.0f}"),
        ("power at WC (mW)", f"{1000 * read_total_power(reports / '6_power_WC.rpt'):.3f}"),
        ("router DRC", f"{read_metric(logs / '5_2_route.json', 'detailedroute__route__drc_errors'):.0f}"),
        ("signal nets", f"{corner['signal_nets']:.0f}"),
        ("routed nets", f"{corner['routed_nets']:.0f}"),
        ("unrouted nets", f"{corner['unrouted_nets']:.0f}"),
        ("synthesis and plan (s)", f"{times['synthesis_s']:.0f}"),
        ("layout (s)", f"{times['layout_s']:.0f}"),
    ]
    met = (
        all(corner[name] >= 0 for name in SLACKS)
        and corner["unrouted_nets"] == 0
        and corner["routed_nets"] == corner["signal_nets"]
        and dict(rows)["router DRC"] == "0"
    )
    return rows, met


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    run_dir = Path(sys.argv[1])
    reports = run_dir / "reports" / "asap7" / DESIGN / "base"
    try:
        rows, met = figures(run_dir)
        units = read_text(reports / "6_units.rpt")
        unconstrained = read_text(reports / "6_unconstrained.rpt")
        counts, examples = untimed(run_dir, reports)
        paths = between(reports)
    except ReportError as error:
        print(f"no figures: {error}")
        return 1

    print("top layout figures")
    for label, value in rows:
        print(f"{label:<24} {value}")
    print()
    print("worst path between blocks (ps, leaves, captured at)")
    for kind, where in CHECKS:
        slack, start, end = paths[f"{kind}_{where}"]
        print(f"{kind + ' at ' + where:<12} {slack:>8.1f} {start} {end}")
    print()
    print("worst path into each block")
    print(units.rstrip())
    print()
    print("block pins by timing-model arc (clocked, through, none) and what the net reaches")
    reaches = ["block", "cell", "port", "open"]
    header = " ".join(f"{kind}-{reach:<5}" for kind in ("clocked", "none") for reach in reaches)
    print(f"{'unit':<12} {header} through")
    for unit in sorted(counts):
        unit_counts = counts[unit]
        cells = " ".join(
            f"{unit_counts[(kind, reach)]:>{len(kind) + 6}}"
            for kind in ("clocked", "none")
            for reach in reaches
        )
        through = sum(value for (kind, _), value in unit_counts.items() if kind == "through")
        print(f"{unit:<12} {cells} {through:>7}")
    for unit in sorted(examples):
        print(f"untimed but connected, {unit}: {', '.join(examples[unit])}")
    print()
    print("unconstrained endpoints")
    print(unconstrained.rstrip() or "none")
    return 0 if met else 3


if __name__ == "__main__":
    sys.exit(main())
