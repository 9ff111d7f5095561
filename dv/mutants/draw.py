#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table."""

import argparse
import csv
import fnmatch
import hashlib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
SHARES = os.path.join(ROOT, "dv", "mutants", "shares.csv")
WORK = os.path.join(ROOT, "build", "mutants", "draw")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
TOTAL = 30
SEED = "erlian-dba mutants"

# Macro models and the top-level wiring are not drawn from
SKIP_FILES = ["common/fake*.v", "top/*.v"]

DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|"
    r"endmodule|function|endfunction|task|endtask|generate|endgenerate|begin|end|else|"
    r"endcase|default\s*:\s*;|always|initial|assign\s+\w+\s*=\s*\w+\s*;|case|casez|for\s*\(|"
    r"\.|\)|`|/[/*]|\*)")
NET_WITH_VALUE = re.compile(r"^(wire|reg|logic)\b[^=;]*\w\s*=[^=]")
ASSIGN_TARGET = re.compile(r"^(?:assign\s+|(?:wire|reg|logic)\b[^=]*?)?([A-Za-z_]\w*)\s*(?:\[[^\]]*\])?\s*(<=|=)(?!=)")
CONTROL_WORDS = {
    "state", "valid", "ready", "full", "empty", "busy", "pending", "last", "done", "start",
    "fire", "armed", "accept", "take", "go", "skip", "ignored", "hit", "withhold", "keep",
    "fits", "limit", "seen", "ok", "en", "enable", "req", "ack", "rst",
    "reset", "stall", "wait", "flag", "match", "stop", "drop", "clear", "push", "pop",
    "free", "emit", "any", "irq"}


def control_name(name):
    return any(word in CONTROL_WORDS for word in name.lower().split("_"))


def log(message):
    print(message, flush=True)


def split_code(text):
    """Return the code part of a line without its trailing comment."""
    position = text.find("//")
    return text if position < 0 else text[:position]


def bracket_depths(code):
    """Depth of [] and {} at each character, to keep operators out of ranges."""
    depths = []
    depth = 0
    for char in code:
        if char in "[{":
            depth += 1
        depths.append(depth)
        if char in "]}":
            depth -= 1
    return depths


def assignment_end(code):
    """Index just past the assignment operator, or 0."""
    match = ASSIGN_TARGET.match(code.strip())
    if not match:
        return 0
    offset = len(code) - len(code.lstrip())
    return offset + match.end(2)


def in_reset_branch(lines, index):
    """True when the line sits directly in an 'if (rst' branch."""
    indent = len(lines[index]) - len(lines[index].lstrip())
    for back in range(index - 1, max(index - 60, -1), -1):
        text = lines[back].strip()
        if not text:
            continue
        back_indent = len(lines[back]) - len(lines[back].lstrip())
        if back_indent < indent:
            return bool(re.match(r"(end\s+else\s+)?if\s*\(\s*!?\s*rst\w*\s*(\|\||\))", text))
    return False


# Operators, each returning the new code or None

def condition_span(code):
    """Start and end of the condition of an if, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), position
    return None


def op_invert_condition(code, context):
    span = condition_span(code)
    if not span:
        return None
    return code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]


def replace_outside(code, pattern, replacement, start=0):
    depths = bracket_depths(code)
    for match in re.finditer(pattern, code):
        if match.start() >= start and depths[match.start()] == 0:
            text = replacement(match) if callable(replacement) else replacement
            return code[:match.start()] + text + code[match.end():]
    return None


def op_swap_equality(code, context):
    return replace_outside(code, r"==|!=", lambda m: "!=" if m.group() == "==" else "==",
                           assignment_end(code))


def op_shift_bound(code, context):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    pattern = r"(?<![<>=!])(<=|>=|<|>)(?![<>=])"
    span = condition_span(code)
    if span:
        inner = replace_outside(code[:span[1]], pattern, lambda m: swap[m.group()], span[0])
        return None if inner is None else inner + code[span[1]:]
    return replace_outside(code, pattern, lambda m: swap[m.group()], assignment_end(code))


def op_swap_add_sub(code, context):
    return replace_outside(code, r"(?<=[\w\)\]\}] )[+-](?= )",
                           lambda m: "-" if m.group() == "+" else "+", assignment_end(code))


def op_swap_and_or(code, context):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return replace_outside(code, r"(?<=[\w\)\]\}] )(&&|\|\||&|\|)(?= )",
                           lambda m: swap[m.group()], assignment_end(code))


def op_constant_by_one(code, context):
    def bump(match):
        width, base, digits = match.group(1), match.group(2).lower(), match.group(3)
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) - 1 if width else None
        value = value - 1 if limit is not None and value >= limit else value + 1
        text = {"d": str(value), "h": format(value, "X"), "b": format(value, "b")}[base]
        return (width or "") + "'" + base + text
    return replace_outside(code, r"(\d+)?'([dhbDHB])([0-9a-fA-F_]+)", bump, assignment_end(code))


def op_reset_value(code, context):
    if not context["reset"]:
        return None
    match = re.match(r"^(\s*[A-Za-z_]\w*(?:\[[^\]]*\])?\s*<=\s*)(.+?)(\s*;.*)$", code)
    if not match:
        return None
    value = match.group(2)
    flips = [(r"^1'b0$", "1'b1"), (r"^1'b1$", "1'b0"), (r"^'0$", "'1"), (r"^'1$", "'0"),
             (r"^\{(.+)\{1'b0\}\}$", r"{\1{1'b1}}"), (r"^\{(.+)\{1'b1\}\}$", r"{\1{1'b0}}"),
             (r"^(\d+)'[dbh]0+$", r"\1'd1")]
    for pattern, replacement in flips:
        if re.match(pattern, value):
            return match.group(1) + re.sub(pattern, replacement, value) + match.group(3)
    if re.match(r"^[`A-Za-z_][\w`]*$", value):
        return match.group(1) + "~" + value + match.group(3)
    return None


def op_drop_term(code, context):
    start = assignment_end(code)
    depths = bracket_depths(code)
    term = r" \+ (?:\{[^{}]*\}|[\w`']+(?:\[[^\]]*\])?)(?=[ ;)]|$)"
    matches = [m for m in re.finditer(term, code) if m.start() >= start and depths[m.start()] == 0]
    if not matches:
        return None
    last = matches[-1]
    return code[:last.start()] + code[last.end():]


def op_remove_negation(code, context):
    return replace_outside(code, r"[!~](?=[\w(`])", "", assignment_end(code))


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-equality", op_swap_equality),
    ("shift-bound", op_shift_bound),
    ("swap-add-sub", op_swap_add_sub),
    ("swap-and-or", op_swap_and_or),
    ("constant-by-one", op_constant_by_one),
    ("reset-value", op_reset_value),
    ("drop-term", op_drop_term),
    ("remove-negation", op_remove_negation),
]


def candidate_lines(path):
    """Yield (line number, text, kind, [(operator, new text)]) for drawable lines."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    counts = {}
    for text in lines:
        counts[text.strip()] = counts.get(text.strip(), 0) + 1
    in_block_comment = False
    in_parameter = False
    for index, text in enumerate(lines):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        # Skip parameter declarations over several lines
        if in_parameter or re.match(r"(localparam|parameter)\b", stripped):
            in_parameter = not split_code(stripped).rstrip().endswith(";")
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        # Skip repeated lines, which the run could not find again after an edit
        if not stripped or counts[stripped] > 1:
            continue
        if (DECLARATION.match(stripped) and not NET_WITH_VALUE.match(stripped)
                and not re.search(r"\bif\s*\(", stripped)):
            continue
        code = split_code(text).rstrip()
        if not code.strip():
            continue
        context = {"reset": in_reset_branch(lines, index)}
        mutations = []
        for name, operator in OPERATORS:
            new_code = operator(code, context)
            if new_code is not None and new_code != code:
                mutations.append((name, new_code + text[len(split_code(text).rstrip()):]))
        if not mutations:
            continue
        yield index + 1, text, classify(code, context), mutations


def classify(code, context):
    """Control for conditions, comparisons and handshake or state targets, else data."""
    stripped = code.strip()
    if re.match(r"(end\s+else\s+)?(else\s+)?if\b|case\b", stripped):
        return "control"
    if context["reset"]:
        match = ASSIGN_TARGET.match(stripped)
        flag = re.search(r"<=\s*1'b[01]\s*;", stripped)
        return "control" if match and (control_name(match.group(1)) or flag) else "data"
    match = ASSIGN_TARGET.match(stripped)
    if match and control_name(match.group(1)):
        return "control"
    body = stripped[assignment_end(stripped):] if match else stripped
    if re.match(r"\s*1'b[01]\s*;", body):
        return "control"
    if re.search(r"==|!=|&&|\|\||(?<![<>])[<>]=?(?![<>])", body):
        return "control"
    return "data"


def unit_files(unit):
    folder = os.path.join(ROOT, "rtl", unit)
    files = []
    for name in sorted(os.listdir(folder)):
        relative = unit + "/" + name
        if name.endswith(".v") and not any(fnmatch.fnmatch(relative, p) for p in SKIP_FILES):
            files.append(relative)
    return files


def all_units():
    folder = os.path.join(ROOT, "rtl")
    return sorted(u for u in os.listdir(folder)
                  if os.path.isdir(os.path.join(folder, u)) and unit_files(u))


def instantiated(path):
    with open(path) as handle:
        text = handle.read()
    return set(re.findall(r"^\s*(eld_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.MULTILINE))


def test_for_file(relative, tests):
    """The unit test that targets a file: the smallest design under test that holds it."""
    modules = {}
    for unit in all_units():
        for name in unit_files(unit):
            modules[os.path.basename(name)[:-2]] = instantiated(os.path.join(ROOT, "rtl", name))
    wanted = os.path.basename(relative)[:-2]
    unit = relative.split("/")[0]
    choices = []
    for test in tests:
        bench = os.path.join(ROOT, "dv", "unit", test, "tb_" + test + ".sv")
        if not os.path.exists(bench):
            continue
        reached = set()
        frontier = list(instantiated(bench) & set(modules))
        while frontier:
            module = frontier.pop()
            if module not in reached:
                reached.add(module)
                frontier.extend(modules.get(module, set()) & set(modules))
        if wanted in reached:
            same_unit = test.split("_")[0] == unit
            choices.append((not same_unit, len(reached), test))
    return min(choices)[2] if choices else None


def seeded_source(name):
    """Write a fixed byte stream for shuf's --random-source."""
    path = os.path.join(WORK, "random-" + name + ".bin")
    with open(path, "wb") as handle:
        for counter in range(8192):
            handle.write(hashlib.sha256(f"{SEED}:{name}:{counter}".encode()).digest())
    return path


def shuffled(items, name):
    text = "".join(item + "\n" for item in items)
    result = subprocess.run(["shuf", "--random-source=" + seeded_source(name)], input=text,
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def pick(name, choices):
    digest = hashlib.sha256(f"{SEED}:{name}".encode()).digest()
    return choices[int.from_bytes(digest[:4], "big") % len(choices)]


def builds(relative, line, new_text, test):
    """Lint the test's sources with one line changed, on a copy of the tree."""
    copy = os.path.join(WORK, "tree")
    if not os.path.isdir(copy):
        for folder in ("rtl", "dv"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    target = os.path.join(copy, "rtl", relative)
    original = os.path.join(ROOT, "rtl", relative)
    with open(original) as handle:
        lines = handle.read().split("\n")
    lines[line - 1] = new_text
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    try:
        result = subprocess.run(["verilator", "--lint-only", "--timing", "-Wno-fatal",
                                 "-F", os.path.join(copy, "dv", "unit", test, "tb.f"),
                                 "--top-module", "tb_" + test],
                                capture_output=True, text=True, timeout=300)
    finally:
        shutil.copyfile(original, target)
    return result.returncode == 0


def read_csv(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_csv(path, fields, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def make_shares():
    """Split the 30 rows over every unit in proportion to its drawable lines."""
    counts = {}
    for unit in all_units():
        counts[unit] = sum(1 for name in unit_files(unit)
                           for _ in candidate_lines(os.path.join(ROOT, "rtl", name)))
    total = sum(counts.values())
    exact = {unit: TOTAL * count / total for unit, count in counts.items()}
    rows = {unit: max(1, int(value)) for unit, value in exact.items()}
    order = sorted(counts, key=lambda unit: exact[unit] - rows[unit], reverse=True)
    while sum(rows.values()) < TOTAL:
        rows[order.pop(0)] += 1
    while sum(rows.values()) > TOTAL:
        largest = max(rows, key=lambda unit: rows[unit])
        rows[largest] -= 1
    shares = []
    round_up = True
    for unit in sorted(rows):
        control = rows[unit] // 2
        if rows[unit] % 2:
            control += 1 if round_up else 0
            round_up = not round_up
        shares.append({"unit": unit, "lines": str(counts[unit]), "rows": str(rows[unit]),
                       "control": str(control)})
    return shares


def draw_row(entry, kind, tests):
    """The row of one drawn FILE:LINE, checked to build, or None when no unit test reaches it."""
    relative, line = entry.rsplit(":", 1)
    line = int(line)
    found = [c for c in candidate_lines(os.path.join(ROOT, "rtl", relative)) if c[0] == line]
    _, text, _, mutations = found[0]
    operator, new_text = pick(f"{relative}:{text.strip()}", mutations)
    test = test_for_file(relative, tests)
    if test is None:
        return None
    row = {"unit": relative.split("/")[0], "file": "rtl/" + relative, "line": str(line), "kind": kind,
           "operator": operator, "old": text.strip(), "new": new_text.strip(),
           "test": test, "status": "active"}
    if builds(relative, line, new_text, test):
        log(f"  drew {kind:7} {relative}:{line} {operator} for {test}")
    else:
        row["status"] = "removed: does not build"
        log(f"  drew {kind:7} {relative}:{line} {operator}, which does not build")
    return row


def draw_unit(unit, share, tests, rows):
    used = {(row["file"], row["old"].strip()) for row in rows}
    pools = {"control": [], "data": []}
    for relative in unit_files(unit):
        for line, text, kind, mutations in candidate_lines(os.path.join(ROOT, "rtl", relative)):
            if ("rtl/" + relative, text.strip()) not in used:
                pools[kind].append(f"{relative}:{line}")
    wanted = {"control": int(share["control"]), "data": int(share["rows"]) - int(share["control"])}
    drawn = []
    for kind in ("control", "data"):
        taken = sum(1 for row in rows if row["unit"] == unit and row["kind"] == kind
                    and not row["status"].startswith("removed"))
        for entry in shuffled(pools[kind], f"{unit}-{kind}"):
            if taken >= wanted[kind]:
                break
            row = draw_row(entry, kind, tests)
            if row is None:
                sys.exit(f"no passing unit test reaches rtl/{entry.rsplit(':', 1)[0]}")
            taken += row["status"] == "active"
            drawn.append(row)
        if taken < wanted[kind]:
            sys.exit(f"{unit}: only {taken} {kind} lines could be drawn of {wanted[kind]}")
    return drawn


def changed_lines(base):
    """Lines of rtl/ that differ from the base revision, by file."""
    result = subprocess.run(["git", "diff", "-U0", base, "--", "rtl"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    changed = {}
    current = None
    for text in result.stdout.split("\n"):
        if text.startswith("+++ "):
            name = text[4:]
            current = name[len("b/rtl/"):] if name.startswith("b/rtl/") else None
        elif text.startswith("@@") and current:
            match = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(match.group(1)), int(match.group(2) or "1")
            changed.setdefault(current, set()).update(range(first, first + count))
    return changed


def draw_changed(base, count, tests, rows):
    """Draw count rows, half of them control, from the lines changed since base."""
    used = {(row["file"], row["old"].strip()) for row in rows}
    pools = {"control": [], "data": []}
    for relative, lines in sorted(changed_lines(base).items()):
        if any(fnmatch.fnmatch(relative, p) for p in SKIP_FILES) or not relative.endswith(".v"):
            continue
        if not os.path.exists(os.path.join(ROOT, "rtl", relative)):
            continue
        for line, text, kind, mutations in candidate_lines(os.path.join(ROOT, "rtl", relative)):
            if line in lines and ("rtl/" + relative, text.strip()) not in used:
                pools[kind].append(f"{relative}:{line}")
    wanted = {"control": (count + 1) // 2, "data": count // 2}
    drawn = []
    for kind in ("control", "data"):
        taken = 0
        for entry in shuffled(pools[kind], f"changed-{base}-{kind}"):
            if taken >= wanted[kind]:
                break
            row = draw_row(entry, kind, tests)
            if row is None:
                log(f"  skipped {entry}: no passing unit test reaches it")
                continue
            taken += row["status"] == "active"
            drawn.append(row)
        if taken < wanted[kind]:
            sys.exit(f"only {taken} {kind} lines could be drawn of {wanted[kind]}")
    return drawn


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", default=[], help="units whose tests pass")
    parser.add_argument("--tests", nargs="+", required=True, help="unit tests that pass")
    parser.add_argument("--refill", action="store_true",
                        help="draw a new row for every removed row of the units")
    parser.add_argument("--changed", metavar="BASE",
                        help="draw new rows from the RTL lines changed since revision BASE")
    parser.add_argument("--count", type=int, default=10,
                        help="rows to draw with --changed")
    args = parser.parse_args()

    os.makedirs(WORK, exist_ok=True)
    shutil.rmtree(os.path.join(WORK, "tree"), ignore_errors=True)
    shares = read_csv(SHARES)
    if not shares:
        log("Splitting 30 mutants over the units")
        shares = make_shares()
        write_csv(SHARES, ["unit", "lines", "rows", "control"], shares)
    shares = {share["unit"]: share for share in shares}

    rows = read_csv(TABLE)
    if args.changed:
        log(f"Drawing {args.count} mutants from the lines changed since {args.changed}")
        rows.extend(draw_changed(args.changed, args.count, args.tests, rows))
    for unit in args.units:
        if unit not in shares:
            sys.exit(f"unit {unit} has no share in {SHARES}")
        if any(row["unit"] == unit for row in rows):
            if args.refill:
                log(f"Refilling the removed rows of unit {unit}")
                rows.extend(draw_unit(unit, shares[unit], args.tests, rows))
            else:
                log(f"Unit {unit} already has its rows")
            continue
        log(f"Drawing {shares[unit]['rows']} mutants of unit {unit}")
        rows.extend(draw_unit(unit, shares[unit], args.tests, rows))

    for number, row in enumerate(rows, start=1):
        row["id"] = row.get("id") or f"M{number:02d}"
    write_csv(TABLE, FIELDS, rows)
    log(f"Wrote {len(rows)} rows to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
