#!/usr/bin/env python3
"""Layout sign-off check"""

import argparse
import glob
import json
import os
import re
import sys

CLOCKS = ("clk", "line_clk")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_signoff(path):
    """Split the sign-off report into its sections."""
    sections = {}
    current = None
    with open(path) as report:
        for line in report:
            line = line.rstrip("\n")
            match = re.match(r"^section (.+)$", line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif current is not None:
                sections[current].append(line)
    return sections


def parse_counts(lines):
    counts = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(r"^(\w+) (\d+)$", line)
        if not match:
            raise ValueError(f"unparsed line in routed_nets: {line!r}")
        counts[match.group(1)] = int(match.group(2))
    return counts


def parse_slacks(name, lines):
    slacks = {}
    for line in lines:
        text = line.strip()
        if not text or text.startswith("Group") or set(text) == {"-"}:
            continue
        match = re.match(r"^(\S+)\s+(-?[0-9.]+)$", text)
        if not match:
            raise ValueError(f"unparsed line in {name}: {line!r}")
        slacks[match.group(1)] = float(match.group(2))
    return slacks


def route_drc_count(logs):
    """Take the router's violation count from its metrics."""
    for path in sorted(glob.glob(os.path.join(logs, "5_*route*.json"))):
        with open(path) as metrics_file:
            metrics = json.load(metrics_file)
        for key, value in metrics.items():
            if key.startswith("detailedroute__route__drc_errors") and key.count("__") == 2:
                return int(value), path
    return None, None


def route_drc_from_report(reports):
    """Count the router's own list of violations when no metric was written."""
    path = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.exists(path):
        return None
    with open(path) as report:
        return sum(1 for line in report if line.startswith("violation type:"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    problems = []
    lines = []

    # Read the sign-off sections of the final report, if the flow got there
    signoff_path = os.path.join(args.reports, "6_signoff.rpt")
    route_nets_path = os.path.join(args.reports, "5_route_nets.rpt")
    counts = None
    slacks = None
    try:
        if os.path.exists(signoff_path):
            sections = read_signoff(signoff_path)
            if "end" not in sections:
                raise ValueError(f"{signoff_path} ends early, no end section")
            if "routed_nets" not in sections:
                raise ValueError(f"no routed_nets section in {signoff_path}")
            counts = parse_counts(sections["routed_nets"])
            slacks = {}
            for corner in CORNERS:
                for check in CHECKS:
                    name = f"{check} {corner}"
                    if name not in sections:
                        raise ValueError(f"no section {name} in {signoff_path}")
                    slacks[name] = parse_slacks(name, sections[name])
                    for clock in CLOCKS:
                        if clock not in slacks[name]:
                            raise ValueError(f"no {clock} slack in section {name}")
        elif os.path.exists(route_nets_path):
            with open(route_nets_path) as report:
                counts = parse_counts(report.read().splitlines())
        else:
            raise ValueError(f"neither {signoff_path} nor {route_nets_path} exists")
        for key in ("nets_with_pins", "nets_routed"):
            if key not in counts:
                raise ValueError(f"no {key} in the routed net counts")
    except ValueError as error:
        print(f"pnr_check: {error}")
        return 1

    # Check routing
    lines.append(f"nets routed      {counts['nets_routed']} of {counts['nets_with_pins']}")
    if counts["nets_routed"] != counts["nets_with_pins"]:
        problems.append("some nets are not routed")
    if "wiring_faults" in counts:
        lines.append(f"wiring faults    {counts['wiring_faults']}")
        if counts["wiring_faults"] != 0:
            problems.append("wiring faults")

    drc, drc_source = route_drc_count(args.logs)
    if drc is None:
        drc = route_drc_from_report(args.reports)
        drc_source = "5_route_drc.rpt"
    if drc is None:
        print(f"pnr_check: no router violation count in {args.logs} or {args.reports}")
        return 1
    lines.append(f"router DRC       {drc} ({os.path.basename(drc_source)})")
    if drc != 0:
        problems.append("router DRC violations")

    # Check timing at each corner
    if slacks is None:
        lines.append("timing           not reported, the flow stopped before its final report")
        problems.append("no final timing")
    else:
        for name, by_clock in slacks.items():
            for clock in CLOCKS:
                slack = by_clock[clock]
                lines.append(f"{name:8} {clock:9} {slack:8.1f} ps")
                if slack < 0:
                    problems.append(f"negative {name} slack on {clock}")

    lines.append("result           " + ("PASS" if not problems else "FAIL: " + ", ".join(problems)))
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
