#!/usr/bin/env python3
"""Line, branch and functional coverage of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

UNITS = [
    ("sl_port", r"sl_port.*"),
    ("sl_amap", r"sl_amap"),
    ("sl_qos", r"sl_qos.*"),
    ("sl_sched", r"sl_sched.*"),
    ("sl_bank", r"sl_bank.*"),
    ("sl_ecc", r"sl_ecc.*"),
    ("sl_phy", r"sl_phy"),
    ("sl_init", r"sl_init"),
    ("sl_csr", r"sl_csr"),
    ("sl_rtn_xbar", r"sl_rtn_xbar"),
    ("sl_ref", r"sl_ref"),
    ("sl_rh", r"sl_rh.*"),
    ("sl_ras", r"sl_ras.*"),
    ("sl_repair", r"sl_repair.*"),
    ("sl_ram_1r1w", r"sl_ram_1r1w"),
    ("sl_sync", r"sl_sync"),
    ("sl_lowest_one", r"sl_lowest_one"),
    ("sl_ddrc", r"sl_ddrc"),
]
LINE_TARGET = 95.0
BRANCH_TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case"}


RTL_FILE = re.compile(r"(?:^|/)rtl/([A-Za-z0-9_]+)\.v$")


def unit_of(path):
    match = RTL_FILE.search(path)
    if not match:
        return None
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, match.group(1)):
            return unit
    return None


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def line_set(spec, first):
    lines = set()
    for part in (spec or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unparsed coverage line")
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def read_waivers(path):
    waivers = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("line", "branch", "bin"):
                sys.exit(f"{path}:{number}: expected 'line|branch|bin WHERE REASON'")
            waivers[(parts[0], parts[1])] = [parts[2], number, False]
    return waivers


def read_part(path):
    units = set()
    bins = []
    known = {unit for unit, _ in UNITS}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split("#")[0].split()
            if not words:
                continue
            if words[0] == "units" and all(word in known for word in words[1:]):
                units.update(words[1:])
            elif words[0] == "bins":
                bins += [re.compile(word) for word in words[1:]]
            elif words[0] not in ("benches", "lists"):
                sys.exit(f"{path}:{number}: expected lists, benches, units or bins")
    if not units and not bins:
        sys.exit(f"{path}: judges nothing")
    return units, bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--rtl", required=True, help="file list of the RTL")
    parser.add_argument("--detail", action="store_true", help="list every line and branch not hit")
    parser.add_argument("--part", help="file naming the units and bins that a part of the run judges")
    args = parser.parse_args()
    part_units, part_bins = read_part(args.part) if args.part else (None, None)

    # Units whose files hold no procedural block and no conditional have no points to count
    procedural = collections.defaultdict(bool)
    unmapped = set()
    with open(args.rtl, encoding="utf-8") as handle:
        for text in handle:
            source = text.strip()
            unit = unit_of(source)
            if unit:
                with open(source, encoding="utf-8") as rtl:
                    body = rtl.read()
                procedural[unit] |= bool(re.search(r"\balways\b|\?", body))
            elif RTL_FILE.search(source):
                unmapped.add(source)

    points = read_points(args.coverage)
    waivers = read_waivers(args.waivers)
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_covergroup":
            bins[fields["h"]] += count
            continue
        if kind not in ("v_line", "v_branch"):
            continue
        source = re.sub(r"^.*?(rtl/)", r"\1", fields["f"])
        if unit_of(source) is None:
            if RTL_FILE.search(source):
                unmapped.add(source)
            continue
        first = int(fields["l"])
        # Statement lines are those of the blocks and of the if, else and case arms, which
        # Verilator gives as line points or as branch points; a conditional operator is a branch
        # point only.
        if kind == "v_line" or fields.get("o") in BRANCH_ARMS:
            for line in line_set(fields.get("S"), first):
                lines[(source, line)] = max(lines[(source, line)], count)
        if kind == "v_branch" or fields.get("o") in BRANCH_ARMS:
            where = f"{source}:{first}:{fields.get('o')}:{fields.get('n', '0')}"
            branches[where] += count

    # Every RTL file must count towards a unit of the table
    if unmapped:
        sys.exit("RTL files in no unit of the report: " + " ".join(sorted(unmapped)))

    failed = []
    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    misses = []
    for (source, line), count in sorted(lines.items()):
        unit = unit_of(source)
        waiver = waivers.get(("line", f"{source}:{line}"))
        total = totals[unit]
        if waiver:
            waiver[2] = True
            total[2] += 1
            if count:
                failed.append(f"stale waiver, line hit {count} times: line {source}:{line}")
            continue
        total[0] += 1
        total[1] += count > 0
        if not count:
            misses.append(f"line   {source}:{line}")
    for where, count in sorted(branches.items()):
        source = where.split(":")[0]
        unit = unit_of(source)
        waiver = waivers.get(("branch", where))
        total = totals[unit]
        if waiver:
            waiver[2] = True
            total[5] += 1
            if count:
                failed.append(f"stale waiver, branch hit {count} times: branch {where}")
            continue
        total[3] += 1
        total[4] += count > 0
        if not count:
            misses.append(f"branch {where}")

    def judged_unit(unit):
        return part_units is None or unit in part_units

    def judged_bin(name):
        return part_bins is None or any(pattern.fullmatch(name) for pattern in part_bins)

    print("Line and branch coverage of the RTL (waived points left out of the figures)")
    print(f"{'unit':14} {'lines':>13} {'%':>6} {'waived':>6}  {'branches':>13} {'%':>6} {'waived':>6}")
    for unit, _ in UNITS:
        total = totals.get(unit)
        note = "" if judged_unit(unit) else "  not judged in this part"
        if total is None or total[0] + total[2] == 0:
            if procedural[unit]:
                if judged_unit(unit):
                    failed.append(f"no coverage points for unit {unit}")
                print(f"{unit:14} no coverage points{note}")
            else:
                print(f"{unit:14} no procedural code, nothing to count")
            continue
        line_pct = 100.0 * total[1] / total[0] if total[0] else 100.0
        branch_pct = 100.0 * total[4] / total[3] if total[3] else 100.0
        print(f"{unit:14} {total[1]:>6}/{total[0]:<6} {line_pct:6.1f} {total[2]:>6}  "
              f"{total[4]:>6}/{total[3]:<6} {branch_pct:6.1f} {total[5]:>6}{note}")
        if not judged_unit(unit):
            continue
        if line_pct < LINE_TARGET:
            failed.append(f"{unit}: line coverage {line_pct:.1f}% below {LINE_TARGET}%")
        if branch_pct < BRANCH_TARGET:
            failed.append(f"{unit}: branch coverage {branch_pct:.1f}% below {BRANCH_TARGET}%")

    print()
    print("Functional coverage bins (count, waiver)")
    if not bins:
        failed.append("no functional coverage bins in the coverage file")
    bin_totals = [0, 0, 0]
    for name, count in sorted(bins.items()):
        waiver = waivers.get(("bin", name))
        note = "" if judged_bin(name) else "  (not judged in this part)"
        if waiver:
            waiver[2] = True
            note = f"  waived: {waiver[0]}"
            bin_totals[2] += 1
            if count:
                failed.append(f"stale waiver, bin hit {count} times: bin {name}")
        elif judged_bin(name):
            bin_totals[0] += 1
            bin_totals[1] += count > 0
            if not count:
                failed.append(f"bin not hit: {name}")
        print(f"{count:>10}  {name}{note}")
    print(f"bins: {bin_totals[1]} of {bin_totals[0]} judged bins hit, {bin_totals[2]} waived, "
          f"{len(bins)} in all")
    # A pattern that matches nothing would leave its group unjudged without a word
    if part_bins is not None:
        for pattern in part_bins:
            if not any(pattern.fullmatch(name) for name in bins):
                failed.append(f"no functional coverage bin matches the part's pattern {pattern.pattern}")

    # A waived point that was hit, or that no longer exists, fails in every run
    for (kind, where), (reason, number, used) in sorted(waivers.items(), key=lambda w: w[1][1]):
        if not used:
            failed.append(f"stale waiver, no such point: {kind} {where} (waiver line {number})")

    if args.detail and misses:
        print()
        print("Not hit and not waived")
        for miss in misses:
            unit = unit_of(miss.split()[1].split(":")[0])
            print(f"  {miss}{'' if judged_unit(unit) else '  (not judged in this part)'}")

    print()
    if failed:
        for message in failed:
            print(f"FAIL {message}")
        print(f"coverage: {len(failed)} failures")
        return 1
    if args.part:
        print(f"coverage: every unit of the part at target, every bin of the part hit or waived "
              f"({len(part_units)} units)")
    else:
        print("coverage: every unit at target, every bin hit or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
