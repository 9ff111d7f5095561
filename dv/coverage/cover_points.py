#!/usr/bin/env python3
"""Cover points of the top-level runs"""

import argparse
import re
import sys
from collections import defaultdict

SEVERITIES = ("CE", "DE", "UE", "CI")

# Codes the test plan names besides every burst class and every report code
PLANNED_PORT = ("FEC_CORRECTED", "POISONED", "MAP_WITHHELD", "ROGUE", "INJECTED", "RNG_NONE", "RNG_ONU",
                "RNG_CRC", "RNG_LOST")
PLANNED_TABLE = ("SINGLE_BIT", "DOUBLE_BIT")

# Counters the test plan expects to be nonzero: both rates, 25G words across beats, and
# every outcome of a hint
PLANNED_COUNTERS = ("bursts at 10G", "bursts at 25G", "25G words across beats", "hints admitted",
                    "hints late", "hints out of range", "hints waited", "hints replaced",
                    "hints ignored", "hints suppressed", "hints passed by a raised lead")

# Points the test plan does not expect, with the reason
NOT_EXPECTED = {
    "RPT_DROPPED": "the specification says a report is never dropped in operation",
}


def fail(message):
    print(f"cover points: {message}", file=sys.stderr)
    sys.exit(1)


def section(text, title, path):
    # Return the text of a section from its title to the next title of any level
    lines = text.splitlines()
    for index in range(len(lines) - 1):
        underline = lines[index + 1]
        if lines[index] == title and underline and set(underline) <= set("=-~^") \
                and len(underline) >= len(title):
            body = []
            for number in range(index + 2, len(lines)):
                following = lines[number + 1] if number + 1 < len(lines) else ""
                if lines[number] and following and set(following) <= set("=-~^") \
                        and len(following) >= len(lines[number]):
                    break
                body.append(lines[number])
            return body
    fail(f"{path}: no section {title!r}")


def list_table(body, title, path):
    # Split the first list-table of a section into rows of cells, header row dropped
    rows = []
    inside = False
    for line in body:
        if line.startswith(".. list-table::"):
            inside = True
            continue
        if not inside or not line.strip() or line.strip().startswith(":"):
            continue
        if not line.startswith("   "):
            break
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped == "-" and rows:
            rows[-1].append("")
        elif rows:
            rows[-1][-1] += " " + stripped
        else:
            fail(f"{path}: unparsed line in the table of {title!r}: {line!r}")
    if len(rows) < 2:
        fail(f"{path}: no list-table in {title!r}")
    return rows[1:]


def read_specification(path):
    with open(path) as stream:
        text = stream.read()

    # Take the burst classes from the classification table
    classes = []
    for row in list_table(section(text, "Classification", path), "Classification", path):
        if len(row) != 3:
            fail(f"{path}: classification row {row!r} does not have three cells")
        classes.append(row[0])

    # Take the injected kinds of a port record from the fault injection rules
    match = re.search(r"synthetic error of the selected kind \(([^)]*)\)", " ".join(text.split()))
    if not match:
        fail(f"{path}: no PFGCTL kinds of a port record")
    kinds = {}
    for item in match.group(1).split(","):
        kind = re.fullmatch(r"\s*(\d+) (\w+)\s*", item)
        if not kind or kind.group(2) not in SEVERITIES:
            fail(f"{path}: unparsed PFGCTL kind {item!r}")
        kinds[int(kind.group(1))] = kind.group(2)

    # Take the table records from the record numbering
    paragraph = " ".join(text.split())
    match = re.search(r"There are \d+ records: (.*?)\. ", paragraph)
    if not match:
        fail(f"{path}: no record numbering")
    tables = {int(number): name for number, name in
              re.findall(r"(\d+) for the ([\w ]+?) table", match.group(1))}
    if not tables:
        fail(f"{path}: no table records in {match.group(1)!r}")

    # Take every code with its record kind and severity from the code table
    codes = []
    for row in list_table(section(text, "Error codes", path), "Error codes", path):
        if len(row) != 3:
            fail(f"{path}: error code row {row!r} does not have three cells")
        span = re.fullmatch(r"0x([0-9A-Fa-f]+)(?: to 0x([0-9A-Fa-f]+))?", row[0])
        names = re.findall(r"``(\w+)``", row[1])
        if not span or not names:
            fail(f"{path}: unparsed error code row {row!r}")
        first = int(span.group(1), 16)
        last = int(span.group(2) or span.group(1), 16)
        if span.group(2):
            # A range lists one name per code, all with the same record and severity
            if len(names) != last - first + 1:
                fail(f"{path}: {row[0]} does not list one name per code")
            places = [row[2]] * len(names)
            numbers = list(range(first, last + 1))
        else:
            places = [item.strip() for item in row[2].split(" / ")]
            numbers = [first] * len(names)
            if len(places) != len(names):
                fail(f"{path}: {row[0]} does not give one record per name")
        for name, number, place in zip(names, numbers, places):
            record = re.match(r"(port|table)\b", place)
            severity = re.search(r"\b(CE|DE|UE|CI)\b", place)
            if record and severity:
                severities = [severity.group(1)]
            elif record and "injected kind" in place:
                severities = [kinds[kind] for kind in sorted(kinds)]
            else:
                fail(f"{path}: unparsed record and severity {place!r} of {name}")
            codes.append((name, number, record.group(1), severities))
    return classes, kinds, tables, codes


def describe(key):
    if key[0] != "record":
        return " ".join(key)
    where = {"port": "a port record", "table": "a table record"}.get(key[3], f"record {key[3]}")
    return f"{key[1]} code 0x{key[2]:02x} on {where}"


def read_logs(paths):
    # Sum the COVER lines of every log, keyed by class, record point or counter
    counts = defaultdict(int)
    for path in paths:
        try:
            with open(path, errors="replace") as stream:
                lines = [line.rstrip("\n") for line in stream if line.startswith("COVER")]
        except OSError as error:
            fail(f"cannot read {path}: {error.strerror}")
        if not lines:
            fail(f"{path}: no COVER lines")
        for line in lines:
            match = re.fullmatch(r"COVER (.+): (\d+)", line)
            if not match:
                fail(f"{path}: unparsed line {line!r}")
            point, count = match.group(1), int(match.group(2))
            record = re.fullmatch(r"record (\S+) code 0x([0-9a-fA-F]+)( table(?: (\d+))?)?", point)
            if point.startswith("class "):
                key = ("class", point[6:])
            elif record:
                if record.group(1) not in SEVERITIES:
                    fail(f"{path}: unknown severity in {line!r}")
                where = "port" if not record.group(3) else \
                    int(record.group(4)) if record.group(4) else "table"
                key = ("record", record.group(1), int(record.group(2), 16), where)
            elif point in ("packets closed", "maps withheld", "reports written") + PLANNED_COUNTERS:
                key = ("counter", point)
            else:
                fail(f"{path}: unknown point in {line!r}")
            counts[key] += count
        print(f"  {path}: {len(lines)} COVER lines")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("logs", nargs="*")
    parser.add_argument("--specification", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not args.logs:
        fail("no logs of top-level runs")

    classes, kinds, tables, codes = read_specification(args.specification)
    print(f"Cover points of {len(args.logs)} top-level runs:")
    counts = read_logs(args.logs)
    seen = set()

    # Pair each point with its count, expected ones first
    rows = []

    def add(label, key, expected, reason=""):
        seen.add(key)
        count = counts.get(key)
        if not expected:
            status = f"not expected, {reason}" if reason else "not expected by the plan"
        elif key[-1] != "port" and key[0] == "record" and not count \
                and counts.get(key[:3] + ("table",)):
            status = "MISSING, the logs count every table together"
        elif count is None:
            status = "MISSING"
        elif not count:
            status = "ZERO"
        else:
            status = "ok"
        rows.append((expected, label, "-" if count is None else str(count), status))

    for name in classes:
        add(f"class {name}", ("class", name), True)
    for name, number, record, severities in codes:
        expected = (record == "port" and (name.startswith("RPT_") or name in PLANNED_PORT)
                    and name not in NOT_EXPECTED)
        for severity in severities:
            if record == "port":
                label = f"{name} (port {severity} 0x{number:02x})"
                add(label, ("record", severity, number, "port"), expected, NOT_EXPECTED.get(name, ""))
                continue
            table_expected = name in PLANNED_TABLE
            for table, table_name in sorted(tables.items()):
                label = f"{name} ({table_name} table {severity} 0x{number:02x})"
                add(label, ("record", severity, number, table), table_expected)
            together = ("record", severity, number, "table")
            if together in counts:
                seen.add(together)
                rows.append((False, f"{name} (tables together {severity} 0x{number:02x})",
                             str(counts[together]), "the logs do not say which table"))
    for name in PLANNED_COUNTERS:
        add(name, ("counter", name), True)
    absent = set(PLANNED_PORT + PLANNED_TABLE) - {code[0] for code in codes}
    if absent or not any(code[0].startswith("RPT_") for code in codes):
        fail(f"codes of the test plan not in the specification: {sorted(absent) or 'RPT_'}")

    # Show what the runs counted beyond the specification's codes
    unknown = []
    for key in sorted(counts, key=str):
        if key in seen:
            continue
        if key[0] == "counter":
            rows.append((False, key[1], str(counts[key]), "not expected by the plan"))
        else:
            unknown.append(key)

    rows.sort(key=lambda row: not row[0])
    width = max(len(row[1]) for row in rows)
    lines = [f"{'Point':<{width}} {'Count':>10}  Status"]
    lines += [f"{label:<{width}} {count:>10}  {status}" for expected, label, count, status in rows]
    lines.append("")
    missed = [row for row in rows if row[0] and row[3] != "ok"]
    for key in unknown:
        lines.append(f"FAIL: the runs counted {describe(key)}, which the specification does not define")
    for expected, label, count, status in missed:
        lines.append(f"FAIL: {label} is {status.split(',')[0].lower()}")
    expected_count = sum(1 for row in rows if row[0])
    if missed or unknown:
        lines.append(f"Cover points: {expected_count - len(missed)} of {expected_count} expected points hit")
    else:
        lines.append(f"Cover points: all {expected_count} expected points hit")
    print("\n".join(lines))
    with open(args.out, "w") as stream:
        stream.write("\n".join(lines) + "\n")
    print(f"Cover point table: {args.out}")
    sys.exit(1 if missed or unknown else 0)


if __name__ == "__main__":
    main()
