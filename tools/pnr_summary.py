#!/usr/bin/env python3
"""Sign-off summary of a layout run"""

import argparse
import glob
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
    args = parser.parse_args()

    # Find the report and log folders of the one design
    reports = glob.glob(os.path.join(args.flow, "reports", "*", "*", "*"))
    logs = glob.glob(os.path.join(args.flow, "logs", "*", "*", "*"))
    if len(reports) != 1 or len(logs) != 1:
        fail(f"expected one report and one log folder below {args.flow}")
    reports, logs = reports[0], logs[0]

    # Read the figures written after the final report
    figures = {}
    for line in read(os.path.join(reports, "6_signoff.rpt")).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
            # Keep the sign of a slack that rounds to -0.000
            figures[(words[0], words[1])] = float(words[2])
            figures[("negative", words[0], words[1])] = words[2].startswith("-")
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            fail(f"unparsed line in 6_signoff.rpt: {line}")
    needed = ["cells", "macros", "utilization", "unrouted_nets"]
    needed += [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    for key in needed:
        if key not in figures:
            fail(f"6_signoff.rpt has no figure for {key}")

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

    lines = [f"{name:40s} {value:>14s}{'' if met else '   missed'}" for name, value, met in rows]
    missed = [name for name, _, met in rows if not met]
    lines.append("pnr: every sign-off target met" if not missed else f"pnr: {len(missed)} targets missed")
    text = "\n".join(lines)
    print(text)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text + "\n")
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
