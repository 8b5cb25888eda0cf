#!/usr/bin/env python3
"""Sign-off summary of a layout run"""

import argparse
import glob
import math
import os
import re
import sys

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr_summary: {message}")
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, help="work folder of the layout flow")
    parser.add_argument("--out", help="file that gets the summary too")
    parser.add_argument("--label", default="", help="name of the unit in the printed lines")
    parser.add_argument("--row", help="file that gets the figures on one line")
    args = parser.parse_args()

    # Find the report and log folders of the one design
    reports = glob.glob(os.path.join(args.flow, "reports", "*", "*", "*"))
    logs = glob.glob(os.path.join(args.flow, "logs", "*", "*", "*"))
    if len(reports) != 1 or len(logs) != 1:
        fail(f"expected one report and one log folder below {args.flow}")
    reports, logs = reports[0], logs[0]

    # Read the figures written after the final report, and the slacks of each corner timed alone,
    # each from its own file and once
    figures = {}
    sources = [(os.path.join(reports, "6_signoff.rpt"), None)]
    sources += [(os.path.join(reports, f"6_signoff_{corner}.rpt"), corner) for corner in CORNERS]
    for source, corner in sources:
        for line in read(source).splitlines():
            words = line.split()
            if not words:
                continue
            if corner and words[0] in ("setup_slack", "hold_slack") and len(words) == 3 and words[1] == corner:
                key = (words[0], words[1])
                value = float(words[2])
                # A slack that is not finite, or as large as a period, means that no path was timed
                if not math.isfinite(value) or abs(value) >= 1.0e6:
                    fail(f"{os.path.basename(source)}: no timed path behind {line}")
                # Keep the sign of a slack that rounds to -0.000
                figures[("negative",) + key] = words[2].startswith("-")
            elif not corner and len(words) == 2 and words[0] in ("cells", "macros", "utilization",
                                                                    "core_area_um2", "unrouted_nets"):
                key = words[0]
                value = float(words[1])
            else:
                fail(f"unparsed line in {os.path.basename(source)}: {line}")
            if key in figures:
                fail(f"{os.path.basename(source)} gives {key} twice")
            figures[key] = value
    needed = ["cells", "macros", "utilization", "unrouted_nets"]
    needed += [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    for key in needed:
        if key not in figures:
            fail(f"the sign-off reports have no figure for {key}")

    # Count the router's violations and check them against its last iteration
    drc_report = read(os.path.join(reports, "5_route_drc.rpt"))
    drc_count = len(re.findall(r"^\s*violation type:", drc_report, re.MULTILINE))
    iterations = re.findall(r"Number of violations = (\d+)", read(os.path.join(logs, "5_2_route.log")))
    if not iterations:
        fail("5_2_route.log reports no violation count")
    if int(iterations[-1]) != drc_count:
        fail(f"the router's log ends with {iterations[-1]} violations, its report lists {drc_count}")

    # Print the figures and the targets
    rows = [
        ("cells (without macros, fill and taps)", f"{figures['cells']:.0f}", True),
        ("macros", f"{figures['macros']:.0f}", True),
        ("utilization", f"{figures['utilization']:.1f} %", True),
    ]
    for corner in CORNERS:
        setup = figures[("setup_slack", corner)]
        hold = figures[("hold_slack", corner)]
        setup_met = not figures[("negative", "setup_slack", corner)]
        hold_met = not figures[("negative", "hold_slack", corner)]
        rows.append((f"worst setup slack, {corner}", f"{setup:+.3f} ps", setup_met))
        rows.append((f"worst hold slack, {corner}", f"{hold:+.3f} ps", hold_met))
    rows.append(("router DRC violations", str(drc_count), drc_count == 0))
    rows.append(("unrouted nets", f"{figures['unrouted_nets']:.0f}", figures["unrouted_nets"] == 0))

    prefix = f"{args.label}: " if args.label else ""
    lines = [f"{prefix}{name:40s} {value:>14s}{'' if met else '   missed'}" for name, value, met in rows]
    missed = [name for name, _, met in rows if not met]
    lines.append(f"pnr: {prefix}every sign-off target met" if not missed else f"pnr: {prefix}{len(missed)} targets missed")
    if args.row:
        slacks = " ".join(
            f"{kind} {corner} {figures[(kind + '_slack', corner)]:+.3f}" for corner in CORNERS for kind in ("setup", "hold")
        )
        with open(args.row, "w", encoding="utf-8") as handle:
            handle.write(
                f"cells {figures['cells']:.0f} macros {figures['macros']:.0f} {slacks} drc {drc_count} "
                f"unrouted {figures['unrouted_nets']:.0f}\n"
            )
    text = "\n".join(lines)
    print(text)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text + "\n")
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
