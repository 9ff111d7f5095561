#!/usr/bin/env python3
"""Coverage summary of the RTL from a merged Verilator coverage file"""

import argparse
import os
import re
import sys
from collections import defaultdict

BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
ARMS = BRANCH_ARMS | {"block"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def repo_path(name):
    return os.path.relpath(os.path.normpath(os.path.abspath(name)))


def read_points(path):
    # Sum each point over its instances, keyed by file, line, column and arm
    points = defaultdict(int)
    pages = {}
    with open(path, encoding="latin-1") as stream:
        for number, text in enumerate(stream, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01"))
            key = (repo_path(fields["f"]), int(fields["l"]), int(fields["n"]),
                   fields["t"], fields.get("o", ""))
            points[key] += int(match.group(2))
            pages[key] = fields.get("page", "")
    return points, pages


def read_exclusions(path):
    exclusions = []
    with open(path) as stream:
        for number, text in enumerate(stream, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r'(\S+):(\d+)(?:-(\d+))?(?::(\w+))?\s+"([^"]+)"\s+(\S.*)', text)
            if not match or (match.group(4) and match.group(4) not in ARMS):
                fail(f'{path}:{number}: expected FILE:FIRST[-LAST][:ARM] "TEXT" and a reason')
            first = int(match.group(2))
            last = int(match.group(3) or first)

            # Hold the exclusion to its source line, so that moved code makes it stale
            try:
                with open(match.group(1)) as source:
                    source_lines = source.read().splitlines()
            except OSError as error:
                fail(f"{path}:{number}: cannot read {match.group(1)}: {error.strerror}")
            if not 1 <= first <= last <= len(source_lines) or match.group(5) not in source_lines[first - 1]:
                fail(f"{path}:{number}: line {first} of {match.group(1)} no longer holds "
                     f"{match.group(5)!r}")
            exclusions.append([f"{path}:{number}", match.group(1), first, last, match.group(4), 0])
    return exclusions


def read_macros(path):
    base = os.path.dirname(path)
    with open(path) as stream:
        return {repo_path(os.path.join(base, line.strip())) for line in stream
                if line.strip() and not line.startswith(("+", "-", "/"))}


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--macros", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    points, pages = read_points(args.merged)
    exclusions = read_exclusions(args.exclusions)
    macros = read_macros(args.macros)

    # Split code points of the RTL from user points, dropping excluded ones
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    excluded = set()
    user = defaultdict(lambda: [0, 0])
    user_missed = []
    for key, count in sorted(points.items()):
        name, line, column, kind, arm = key
        if kind not in ("line", "branch", "user"):
            fail(f"{name}:{line}: unknown point type {kind!r}")
        if kind == "user":
            user[name][0] += count > 0
            user[name][1] += 1
            if not count:
                user_missed.append(f"{name}:{line} {pages[key]} {arm}")
            continue
        if not name.startswith("rtl/") or name in macros:
            continue
        if arm not in ARMS:
            fail(f"{name}:{line}: unknown point kind {arm!r}")
        matched = False
        for exclusion in exclusions:
            _, path, first, last, only, _ = exclusion
            if path == name and first <= line <= last and only in (None, arm):
                exclusion[5] += 1
                matched = True
        if matched:
            excluded.add(name)
            continue
        measures = ["line"] + (["branch"] if arm in BRANCH_ARMS else [])
        for measure in measures:
            files[name][measure][0] += count > 0
            files[name][measure][1] += 1
        if not count:
            missed.append(f"{name}:{line} {arm}")

    stale = [item[0] for item in exclusions if not item[5]]
    if stale:
        fail("exclusions that match no point: " + ", ".join(stale))
    if not files:
        fail(f"no RTL points in {args.merged}")

    # List every RTL source, including those without points
    sources = set()
    for root, _, names in os.walk("rtl"):
        sources.update(repo_path(os.path.join(root, name)) for name in names
                       if name.endswith((".v", ".vh", ".sv")))
    sources -= macros

    lines = [f"{'File':<40} {'Lines':>16} {'Branches':>16}"]
    total = {"line": [0, 0], "branch": [0, 0]}
    for name in sorted(sources | set(files)):
        if name not in files:
            note = "all excluded" if name in excluded else "no points"
            lines.append(f"{name:<40} {note:>16}")
            continue
        row = f"{name:<40}"
        for measure in ("line", "branch"):
            hit, count = files[name][measure]
            total[measure][0] += hit
            total[measure][1] += count
            row += f" {hit:>4}/{count:<4} {percent(hit, count)}"
        lines.append(row)
    row = f"{'Total':<40}"
    for measure in ("line", "branch"):
        row += f" {total[measure][0]:>4}/{total[measure][1]:<4} {percent(*total[measure])}"
    lines += [row, ""]

    lines.append(f"Exclusions applied: {len(exclusions)}")
    if user:
        lines.append("User cover points (cover properties and covergroup bins), hit/total:")
        for name, (hit, count) in sorted(user.items()):
            lines.append(f"  {name:<38} {hit:>4}/{count:<4}")
    else:
        lines.append("User cover points: none in the runs")
    lines.append("")

    passed = True
    for measure in ("line", "branch"):
        hit, count = total[measure]
        if 100.0 * hit < args.minimum * count:
            lines.append(f"FAIL: {measure} coverage {100.0 * hit / count:.1f}% is below {args.minimum:g}%")
            passed = False
    if passed:
        lines.append(f"Line and branch coverage are at least {args.minimum:g}%")
    print("\n".join(lines))

    # Keep the points that were never hit in the summary file only
    with open(args.out, "w") as stream:
        stream.write("\n".join(lines) + "\n\nRTL points never hit:\n")
        stream.writelines(f"  {item}\n" for item in missed)
        stream.write("\nUser points never hit:\n")
        stream.writelines(f"  {item}\n" for item in user_missed)
    print(f"Summary and the points never hit: {args.out}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
