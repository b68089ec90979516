#!/usr/bin/env python3
"""Prints the figures of the top's layout and the worst path into each block.

Usage: syn/top/report.py RUN_DIR
Exits non-zero when a report is missing or unreadable, and 3 when a criterion
(every net routed, no router DRC, no negative setup slack at WC or hold slack
at BC) is not met.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from pnr_report import ReportError, figures, read_pairs, read_text  # noqa: E402

DESIGN = "sl_ddrc"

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
                through.update((pin, related))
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
        if len(fields) != 3:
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


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    run_dir = Path(sys.argv[1])
    reports = run_dir / "reports" / "asap7" / DESIGN / "base"
    try:
        row, corner = figures(run_dir, DESIGN)
        die = read_pairs(reports / "6_figures.rpt", ["die_um2"])["die_um2"]
        units = read_text(reports / "6_units.rpt")
        unconstrained = read_text(reports / "6_unconstrained.rpt")
        counts, examples = untimed(run_dir, reports)
    except ReportError as error:
        print(f"no figures: {error}")
        return 1

    names = {
        "setup_wns_WC": "setup WNS at WC (ps)",
        "setup_tns_WC": "setup TNS at WC (ps)",
        "hold_wns_BC": "hold WNS at BC (ps)",
        "core_um2": "core area (um2)",
        "util_pct": "utilization (%)",
        "instances": "instances",
        "macros": "blocks",
        "power_WC_mW": "power at WC (mW)",
        "drc": "router DRC",
        "unrouted": "unrouted nets",
        "syn_s": "synthesis (s)",
        "layout_s": "layout (s)",
    }
    print("top layout figures")
    print(f"{'die area (um2)':<24} {die:.0f}")
    for key, label in names.items():
        print(f"{label:<24} {row[key]}")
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

    met = (
        corner["setup_wns_WC"] >= 0
        and corner["hold_wns_BC"] >= 0
        and corner["unrouted_nets"] == 0
        and row["drc"] == "0"
    )
    return 0 if met else 3


if __name__ == "__main__":
    sys.exit(main())
