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
CROSSINGS = (("clk", "line_clk"), ("line_clk", "clk"))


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


def parse_slacks(name, lines, warnings):
    slacks = {}
    for line in lines:
        text = line.strip()
        if not text or text.startswith("Group") or set(text) == {"-"}:
            continue
        if text.startswith("Warning "):
            warnings.append(f"{name}: {text}")
            continue
        match = re.match(r"^(\S+(?: \S+)*)\s+(-?[0-9.]+)$", text)
        if not match:
            raise ValueError(f"unparsed line in {name}: {line!r}")
        slacks[match.group(1)] = float(match.group(2))
    return slacks


def parse_crossings(name, lines):
    """Read the paths between the clocks in each direction."""
    crossings = {}
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = re.match(r"^(\S+) (\S+) paths (\d+) endpoints (\d+) unbounded (\d+) bound ([0-9.]+)"
                         r"(?: worst_slack (-?[0-9.]+) worst_arrival (-?[0-9.]+))?$", text)
        if match:
            launch, capture, paths, endpoints, unbounded, bound, slack, arrival = match.groups()
            crossings[(launch, capture)] = {
                "paths": int(paths),
                "endpoints": int(endpoints),
                "unbounded": int(unbounded),
                "unbounded_pins": [],
                "bound": float(bound),
                "slack": None if slack is None else float(slack),
                "arrival": None if arrival is None else float(arrival),
            }
            continue
        match = re.match(r"^unbounded (\S+)$", text)
        if match and crossings:
            list(crossings.values())[-1]["unbounded_pins"].append(match.group(1))
            continue
        raise ValueError(f"unparsed line in {name}: {line!r}")
    return crossings


def parse_unconstrained(lines):
    """Take the unconstrained endpoints that the timer listed."""
    count = 0
    pins = []
    checked = False
    for line in lines:
        text = line.strip()
        if not text:
            continue
        if checked:
            raise ValueError(f"unparsed line in unconstrained: {line!r}")
        match = re.match(r"^Warning: There (?:is|are) (\d+) unconstrained endpoints?\.$", text)
        if match:
            count += int(match.group(1))
        elif text == "checked":
            checked = True
        elif count and line.startswith(" "):
            pins.append(text)
        else:
            raise ValueError(f"unparsed line in unconstrained: {line!r}")
    if not checked:
        raise ValueError("the unconstrained endpoint check did not finish")
    return count, pins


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
    crossings = None
    unconstrained = None
    timer_warnings = []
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
                    slacks[name] = parse_slacks(name, sections[name], timer_warnings)
                    for clock in CLOCKS:
                        if clock not in slacks[name]:
                            raise ValueError(f"no {clock} slack in section {name}")
            crossings = {}
            for corner in CORNERS:
                name = f"crossings {corner}"
                if name not in sections:
                    raise ValueError(f"no section {name} in {signoff_path}")
                crossings[corner] = parse_crossings(name, sections[name])
                for pair in CROSSINGS:
                    if pair not in crossings[corner]:
                        raise ValueError(f"no {pair[0]} to {pair[1]} line in section {name}")
            if "unconstrained" not in sections:
                raise ValueError(f"no unconstrained section in {signoff_path}")
            unconstrained = parse_unconstrained(sections["unconstrained"])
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
        for name, by_group in slacks.items():
            for group, slack in by_group.items():
                lines.append(f"{name:8} {group:10} {slack:8.1f} ps")
                if slack < 0:
                    problems.append(f"negative {name} slack on {group}")

    # A warning of the timer in a slack report, such as clocks without a
    # common period, means that some path was timed in a way that the
    # constraints did not intend
    for warning in timer_warnings:
        lines.append(f"timer warning    {warning}")
        problems.append("timer warnings in the slack reports")

    # Check that every path between the clocks meets its crossing bound
    if crossings is not None:
        for corner, by_pair in crossings.items():
            for (launch, capture), crossing in by_pair.items():
                label = f"{launch} to {capture} at {corner}"
                if crossing["paths"] == 0:
                    lines.append(f"crossing {label:24} no paths")
                    problems.append(f"no crossing paths from {label}")
                    continue
                lines.append(f"crossing {label:24} {crossing['endpoints']:4} endpoints, "
                             f"{crossing['unbounded']} unbounded, worst slack {crossing['slack']:.1f} ps "
                             f"of a {crossing['bound']:.1f} ps bound")
                for pin in crossing["unbounded_pins"]:
                    lines.append(f"  unbounded {pin}")
                if crossing["unbounded"] != 0:
                    problems.append(f"crossing paths from {label} without a bound")
                if crossing["slack"] < 0:
                    problems.append(f"crossing bound missed from {label}")
    if unconstrained is not None:
        count, pins = unconstrained
        lines.append(f"unconstrained    {count} endpoints")
        for pin in pins:
            lines.append(f"  unconstrained {pin}")
        if count != 0:
            problems.append("unconstrained endpoints")

    lines.append("result           " + ("PASS" if not problems else "FAIL: " + ", ".join(problems)))
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
