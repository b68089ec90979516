#!/usr/bin/env python3
"""Floorplan of the top: unit blocks from their abstracts, packed by the plan below.

Usage: syn/top/floorplan.py OUT_DIR LEF...
Writes OUT_DIR/floorplan.mk (DIE_AREA, CORE_AREA) and OUT_DIR/place_units.tcl.
"""

import re
import sys
from pathlib import Path

# Channel between blocks and between blocks and the die edge (um), unless a
# group of the plan gives its own as a third field. The units
# have their pins on every edge, so every block needs a channel on each side.
# Channels of 20 um left the global router over 2 million tracks short,
# because the nets between the units run round the blocks to pins placed
# without regard to the top.
CHANNEL = 40.0
EDGE = 30.0
CORE_MARGIN = 2.16

# Unit origins sit on a multiple of every routing pitch of M4 to M7, so that
# the block pins land on the top's tracks.
GRID_X = 0.576
GRID_Y = 0.192

# Subchannel stack: the row-hammer unit and bank timers, the scheduler, then
# the ECC codec, PHY port and refresh timer, so that the scheduler sits
# between the two units it shares most nets with
def subchannel(index):
    sc = f"g_sc[{index}]"
    return ("V", [
        ("H", [f"{sc}.u_rh", f"{sc}.u_bank"]),
        f"{sc}.u_sched",
        ("H", [f"{sc}.u_ecc", f"{sc}.u_phy", f"{sc}.u_ref"]),
    ])


# The channel-wide units sit in a row through the middle of the ports, with
# the arbiter, the register file and the return crossbar at its centre, so
# that the nets from the six ports and maps to these hubs come in from above
# and below. With the hubs in a row under all six ports, global routing ended
# with overflow round the register file and the crossbar. Each map sits
# between its port and the arbiter. The channels between these rows and
# between the hubs are wider, because the nets to the hubs run along them:
# at 40 um global routing was most crowded between the maps and the hubs,
# and then between the register file and the arbiter, which have over 5,000
# pins each.
HUBS = ("H", ["u_init", "u_repair", "u_csr", "u_qos", "u_rtn_xbar", "u_ras"], 80.0)
PORTS = ("V", [
    ("H", ["u_port0", "u_port1", "u_port2"]),
    ("H", ["u_amap0", "u_amap1", "u_amap2"], 60.0),
    HUBS,
    ("H", ["u_amap3", "u_amap4", "u_amap5"], 60.0),
    ("H", ["u_port3", "u_port4", "u_port5"]),
], 60.0)

# The two subchannels on either side of the ports, which both feed
PLAN = ("H", [
    subchannel(0),
    PORTS,
    subchannel(1),
])

MODULE_OF = [
    (r"u_port\d", "sl_port"),
    (r"u_amap\d", "sl_amap"),
    (r"g_sc\[\d\]\.u_(\w+)", None),
    (r"u_(\w+)", None),
]


def module_of(instance):
    for pattern, module in MODULE_OF:
        match = re.fullmatch(pattern, instance)
        if match:
            return module if module else "sl_" + match.group(1)
    raise ValueError(f"no module for {instance}")


def read_sizes(lefs):
    sizes = {}
    for lef in lefs:
        macro = None
        for line in Path(lef).read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and fields[0] == "MACRO":
                macro = fields[1]
            elif macro and len(fields) >= 4 and fields[0] == "SIZE" and fields[2] == "BY":
                sizes[macro] = (float(fields[1]), float(fields[3].rstrip(";")))
                macro = None
    return sizes


def channel_of(node):
    return node[2] if len(node) > 2 else CHANNEL


def measure(node, sizes):
    if isinstance(node, str):
        return sizes[module_of(node)]
    kind, children = node[:2]
    dims = [measure(child, sizes) for child in children]
    gaps = channel_of(node) * (len(children) - 1)
    if kind == "H":
        return (sum(w for w, _ in dims) + gaps, max(h for _, h in dims))
    return (max(w for w, _ in dims), sum(h for _, h in dims) + gaps)


def place(node, x, y, sizes, placed):
    """Places node with its lower left corner at (x, y), children centred across."""
    if isinstance(node, str):
        placed.append((node, x, y))
        return
    kind, children = node[:2]
    width, height = measure(node, sizes)
    for child in children:
        child_w, child_h = measure(child, sizes)
        if kind == "H":
            place(child, x, y + (height - child_h) / 2, sizes, placed)
            x += child_w + channel_of(node)
        else:
            place(child, x + (width - child_w) / 2, y, sizes, placed)
            y += child_h + channel_of(node)


def snap(value, grid):
    return round(round(value / grid) * grid, 3)


def snap_up(value, grid):
    steps = int(value / grid)
    if steps * grid < value - 1e-9:
        steps += 1
    return round(steps * grid, 3)


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    out = Path(sys.argv[1])
    sizes = read_sizes(sys.argv[2:])
    placed = []
    try:
        width, height = measure(PLAN, sizes)
        place(PLAN, EDGE, EDGE, sizes, placed)
    except KeyError as error:
        print(f"no abstract for {error.args[0]}", file=sys.stderr)
        return 1

    # The die is rounded up to a multiple of both the row height and the site width
    die_w = snap_up(width + 2 * EDGE, 2.16)
    die_h = snap_up(height + 2 * EDGE, 2.16)
    out.mkdir(parents=True, exist_ok=True)
    (out / "floorplan.mk").write_text(
        "# Generated by syn/top/floorplan.py from the unit abstracts\n"
        f"export DIE_AREA  = 0 0 {die_w} {die_h}\n"
        f"export CORE_AREA = {CORE_MARGIN} {CORE_MARGIN} "
        f"{round(die_w - CORE_MARGIN, 3)} {round(die_h - CORE_MARGIN, 3)}\n"
    )
    lines = ["# Generated by syn/top/floorplan.py from the unit abstracts"]
    for instance, x, y in placed:
        lines.append(
            f"place_macro -macro_name {{{instance}}} "
            f"-location {{{snap(x, GRID_X)} {snap(y, GRID_Y)}}} -orientation R0"
        )
    (out / "place_units.tcl").write_text("\n".join(lines) + "\n")
    print(f"die {die_w} x {die_h} um, {len(placed)} blocks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
