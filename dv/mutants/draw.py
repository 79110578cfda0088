#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE_COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]

CDC_FILES = [
    "elw_sync_2ff.sv",
    "elw_reset_sync.sv",
    "elw_sync_toggle.sv",
    "elw_sync_bundle.sv",
    "elw_fifo_async.sv",
    "elw_clock_gate.sv",
]

# Fixed operator list, in the order the pick draws from
OPERATORS = [
    "invert_condition",
    "swap_equality",
    "swap_less",
    "swap_greater",
    "swap_add_subtract",
    "swap_bitwise_and_or",
    "swap_logical_and_or",
    "drop_term",
    "constant_off_by_one",
    "stuck_at",
    "swap_ready_valid",
    "remove_reset",
]

CONTROL_NAME = re.compile(
    r"state|valid|ready|busy|count|ptr|pointer|addr|index|level|round|phase|age|cycle|toggle|seen|"
    r"sweep|ack|active|enable|pend|flag|done|full|empty|lock|clear|wait|stall")
DECLARATION = re.compile(r"^\s*(?:input|output|inout)?\s*(?:(logic|wire|bit|reg)\s*(?:signed\s*)?(\[[^;]*?\])?|"
                         r"(\w+_e)|(\w+_t))\s+([^;(=]*)[;,]?$")
RESET_IF = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst\w*\s*\)\s*begin")
CASE_ITEM = r"(?:default|[A-Z][A-Z0-9_]*|\d+'[sS]?[dDbBhH][0-9a-fA-F_]+)"
LABEL = re.compile(rf"^(\s*{CASE_ITEM}(?:\s*,\s*{CASE_ITEM})*\s*:\s*)(?!:)")
LITERAL = re.compile(r"(?<![\w'$])(\d+)'([sS]?)([dDbBhH])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])")


def stable_seed(*parts):
    return int.from_bytes(hashlib.sha256(":".join(map(str, parts)).encode()).digest()[:8], "big")


def unit_files(rtl, unit):
    if unit == "cdc":
        return [rtl / name for name in CDC_FILES]
    return sorted([rtl / f"elw_{unit}.sv"] + list(rtl.glob(f"elw_{unit}_*.sv")))


def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//")[0].rstrip()


def depth_change(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def matching(text, start):
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for j in range(start, len(text)):
        if text[j] in pairs:
            depth += 1
        elif text[j] in pairs.values():
            depth -= 1
            if depth == 0:
                return j
    return -1


# Map each declared name to bit, vector, enum or typed
def declarations(text):
    kinds = {}
    for raw in text.splitlines():
        match = DECLARATION.match(strip_comment(raw))
        if not match:
            continue
        _, packed, enum, typed, names = match.groups()
        items = [item.strip() for item in names.rstrip(";, ").split(",")]
        if not all(re.fullmatch(r"\w+(\s*\[[^\]]*\])*", item) for item in items):
            continue
        kind = "enum" if enum else "typed" if typed else "vector" if packed else "bit"
        for item in items:
            kinds.setdefault(re.match(r"\w+", item).group(), kind)
    return kinds


# Call state, flags, handshakes, counters and pointers control, and values datapath
def classify(lhs, declared):
    lhs = re.sub(r"\[.*?\]", "", lhs).strip("{} ")
    base = lhs.split(".")[0].strip()
    field = lhs.split(".")[-1].strip()
    if CONTROL_NAME.search(field) or declared.get(base) in ("bit", "enum") and base == field:
        return "control"
    return "datapath"


# Split an assignment into its target and the column where its value starts
def statement_split(code):
    depth = 0
    for j, c in enumerate(code):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and c == "=" and code[j - 1:j] not in ("=", "!", ">") and code[j + 1:j + 2] != "=":
            lhs = code[:j - 1] if code[j - 1:j] == "<" else code[:j]
            if re.fullmatch(r"\s*(assign\s+)?[\w.\[\]:+\-\s'{},]+", lhs):
                return re.sub(r"^\s*assign\s+", "", lhs), j + 1
            return None
    return None


# Yield each line that can carry a fault, with the columns of its expression
def scan(path, declared):
    lines = path.read_text().splitlines()
    in_body = False
    skip_depth = 0
    synthesis_skip = 0
    in_typedef = False
    pending = None
    reset_depth = None
    block_depth = 0
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw)
        stripped = code.strip()
        indent = len(code) - len(code.lstrip())

        # Skip the header, typedefs, macros and simulation-only code
        if not in_body:
            in_body = stripped == ");"
            continue
        if synthesis_skip:
            synthesis_skip += stripped.startswith("`if") - stripped.startswith("`endif")
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            synthesis_skip = 1
            continue
        if skip_depth or stripped.startswith("`"):
            skip_depth = max(0, skip_depth + depth_change(code))
            continue
        if in_typedef or stripped.startswith("typedef"):
            in_typedef = not stripped.endswith(";")
            continue
        if not stripped or "/*" in raw:
            continue

        # Track begin and end nesting for the reset branch
        block_depth -= len(re.findall(r"\bend\b", stripped))
        if reset_depth is not None and block_depth <= reset_depth:
            reset_depth = None
        if RESET_IF.match(code):
            reset_depth = block_depth
        block_depth += len(re.findall(r"\bbegin\b", stripped))
        in_reset = reset_depth is not None and block_depth > reset_depth
        if RESET_IF.match(code):
            continue

        # Continue a condition or statement split over lines
        if pending:
            kind, role, depth = pending
            depth += depth_change(code)
            done = depth <= 0 if role == "if" else (depth <= 0 and stripped.endswith(";"))
            pending = None if done else (kind, role, depth)
            stop = code.rfind(";") if role != "if" and stripped.endswith(";") else len(code)
            yield number, raw, indent, stop, kind, {"continued"}
            continue

        # Drop declarations and block keywords
        if re.match(r"(logic|wire|reg|bit|int|integer|localparam|parameter|genvar|input|output|for|"
                    r"function|endfunction|always|module|endmodule|case|unique|priority|endcase|"
                    r"else\s+begin|end|begin)\b", stripped):
            if not re.match(r"end\s+else\s+if\b", stripped):
                continue
        if re.fullmatch(r"[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+)*\s*;", stripped):
            continue

        # Take the expression inside an instance connection
        connection = re.match(r"\s*\.(\w+)\s*\(", code)
        if connection:
            close = matching(code, connection.end() - 1)
            port = connection.group(1)
            if close > 0 and not re.search(r"clk|rst", port) and port.endswith("_i"):
                kind = classify(port, {})
                yield number, raw, connection.end(), close, kind, {"connection"}
            continue

        label = LABEL.match(code)
        offset = len(label.group(1)) if label else 0
        body = code[offset:]

        # Take an if condition
        condition = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", body)
        if condition:
            open_at = offset + condition.end() - 1
            close = matching(code, open_at)
            if close < 0:
                pending = ("control", "if", depth_change(code[open_at:]))
                yield number, raw, open_at + 1, len(code), "control", {"condition"}
            else:
                yield number, raw, open_at + 1, close, "control", {"condition", "whole"}
            continue

        # Take a function result
        returned = re.match(r"\s*return\s+", body)
        if returned:
            if not stripped.endswith(";"):
                pending = ("datapath", "statement", depth_change(code))
            stop = code.rfind(";") if stripped.endswith(";") else len(code)
            yield number, raw, offset + returned.end(), stop, "datapath", {"return"}
            continue

        # Take the right-hand side of an assignment
        split = statement_split(body)
        if split is None:
            continue
        lhs, start = split
        kind = classify(lhs, declared)
        flags = {"assignment"}
        if declared.get(re.split(r"[\[.]", lhs.strip())[0]) == "enum":
            flags.add("enum")
        if in_reset:
            flags.add("reset")
        if stripped.endswith(";"):
            flags.add("whole")
            stop = code.rfind(";")
        else:
            pending = (kind, "statement", depth_change(code))
            stop = len(code)
        yield number, raw, offset + start, stop, kind, flags


# Find the end of the operand that starts at column j
def operand_end(text, j):
    while j < len(text) and text[j] == " ":
        j += 1
    while j < len(text) and text[j] in "!~":
        j += 1
    if j >= len(text):
        return -1
    if text[j] in "({":
        end = matching(text, j)
        return end + 1 if end >= 0 else -1
    word = re.match(r"[\w'$]+", text[j:])
    if not word:
        return -1
    j += word.end()
    while j < len(text):
        if text[j] in "([":
            end = matching(text, j)
            if end < 0:
                return -1
            j = end + 1
        elif text[j] == "." and re.match(r"\.\w", text[j:]):
            j += re.match(r"\.\w+", text[j:]).end()
        else:
            break
    return j


def binary_at(text, j):
    before = text[:j].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


# List every fault each operator can make on one line
def sites(text, start, stop, flags, names):
    found = {name: [] for name in OPERATORS}
    region = text[start:stop]
    if "\"" in region:
        return found
    lead = len(region) - len(region.lstrip())

    def add(name, column, old, new):
        found[name].append((start + column, old, new))

    # Swap or drop binary operators
    for match in re.finditer(r"==|!=|<<<?|>>>?|<=|>=|->|=>|<|>|\+\+|--|\+:|-:|\+|-|&&|\|\||&|\||\^", region):
        token, column = match.group(), match.start()
        binary = binary_at(region, column)
        if token in ("==", "!="):
            add("swap_equality", column, token, "!=" if token == "==" else "==")
        elif token in ("<", "<="):
            add("swap_less", column, token, "<=" if token == "<" else "<")
        elif token in (">", ">="):
            add("swap_greater", column, token, ">=" if token == ">" else ">")
        elif token in ("+", "-") and binary:
            add("swap_add_subtract", column, token, "-" if token == "+" else "+")
        elif token in ("&", "|") and binary:
            add("swap_bitwise_and_or", column, token, "|" if token == "&" else "&")
        elif token in ("&&", "||"):
            add("swap_logical_and_or", column, token, "||" if token == "&&" else "&&")
        if token in ("&&", "||", "&", "|", "+", "-", "^") and binary:
            right = operand_end(region, column + len(token))
            if right > 0:
                left = len(region[:column].rstrip())
                add("drop_term", left, region[left:right], "")

    # Move a constant by one
    for match in LITERAL.finditer(region):
        if match.group(1):
            width, signed, base, digits = match.group(1, 2, 3, 4)
            radix = {"d": 10, "b": 2, "h": 16}[base.lower()]
            value = int(digits.replace("_", ""), radix)
            value = value - 1 if value > 0 else value + 1
            spelled = {10: str(value), 2: format(value, "b"), 16: format(value, "x")}[radix]
            add("constant_off_by_one", match.start(), match.group(), f"{width}'{signed}{base}{spelled}")
        elif not region[match.end():].startswith("'"):
            value = int(match.group(5))
            add("constant_off_by_one", match.start(), match.group(), str(value - 1 if value > 0 else 1))

    # Invert a condition, tie the lowest bit or drop a reset value
    if "condition" in flags and "whole" in flags:
        add("invert_condition", 0, region, f"!({region})")
    if "assignment" in flags and "whole" in flags:
        lhs = text[:start].rstrip()
        if "reset" in flags and lhs.endswith("<="):
            add("remove_reset", lead, region.strip(), lhs[:-2].strip())
        elif not ({"reset", "enum"} & flags or re.fullmatch(r"\s*(\d*'[sS]?[dDbBhH]?[0-9a-fA-F_]+|\d+)\s*", region)):
            value = region.strip()
            value = value if re.fullmatch(r"[\w.\[\]:'$]+", value) else f"({value})"
            add("stuck_at", lead, region.strip(), f"{value} & ~1'b1")
            add("stuck_at", lead, region.strip(), f"{value} | 1'b1")

    # Use the valid of a handshake where its ready belongs, or the reverse
    for match in re.finditer(r"\b\w*(ready|valid)\w*\b", region):
        name = match.group()
        partner = name.replace("ready", "valid") if "ready" in name else name.replace("valid", "ready")
        for guess in (partner, re.sub(r"_i$", "_o", partner), re.sub(r"_o$", "_i", partner)):
            if guess in names:
                add("swap_ready_valid", match.start(), name, guess)
                break
    return found


def apply(text, column, old, new):
    if text[column:column + len(old)] != old:
        raise ValueError(f"site mismatch at column {column}: {old!r}")
    return text[:column] + new + text[column + len(old):]


def logic_size(files):
    return sum(1 for path in files for raw in path.read_text().splitlines() if strip_comment(raw).strip())


def seeded_stream(seed, unit):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for block in range(1 << 14):
        handle.write(hashlib.sha256(f"{seed}:{unit}:{block}".encode()).digest())
    handle.close()
    return handle.name


def shares(sizes, count):
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda u: exact[u] - result[u], reverse=True)[:count - sum(result.values())]:
        result[unit] += 1
    return result


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", required=True, help="comma separated units whose unit tests pass")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--rtl", default="rtl")
    args = parser.parse_args()

    rtl = Path(args.rtl)
    table = Path(args.table)
    units = args.units.split(",")

    # Read the rows already drawn
    rows = []
    header = []
    if table.exists():
        for raw in table.read_text().splitlines():
            if raw.startswith("#") or raw.startswith("id\t"):
                header.append(raw)
            elif raw.strip():
                rows.append(dict(zip(TABLE_COLUMNS, raw.split("\t"))))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    # Split the count over units by size, and each share over control and datapath
    files = {unit: unit_files(rtl, unit) for unit in units}
    share = shares({unit: logic_size(files[unit]) for unit in units}, args.count)
    quota = {unit: [share[unit] // 2, share[unit] // 2] for unit in units}
    odd = [unit for unit in sorted(units, key=lambda u: -share[u]) if share[unit] % 2]
    for position, unit in enumerate(odd):
        quota[unit][position % 2] += 1
    print(f"draw: seed {args.seed}, {args.count} faults over {len(units)} units")

    drawn = []
    for unit in units:
        pool = {}
        for path in files[unit]:
            text = path.read_text()
            names = set(re.findall(r"\b\w+\b", text))
            lines = text.splitlines()
            for number, raw, start, stop, kind, flags in scan(path, declarations(text)):
                name = f"rtl/{path.name}"
                if (name, str(number)) in taken:
                    continue
                options = sites(raw, start, stop, flags, names)
                if any(options.values()):
                    pool[f"{name}:{number}"] = (name, number, lines[number - 1], kind, options)

        # Shuffle the unit's lines with shuf on a stream seeded from the command line
        stream = seeded_stream(args.seed, unit)
        order = subprocess.run(["shuf", f"--random-source={stream}"], input="\n".join(sorted(pool)) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
        Path(stream).unlink()
        wanted = {"control": quota[unit][0], "datapath": quota[unit][1]}
        for key in order:
            name, number, raw, kind, options = pool[key]
            if wanted[kind] == 0:
                continue
            wanted[kind] -= 1

            # Pick the operator, then the site on the line
            pick = random.Random(stable_seed(args.seed, key))
            operator = pick.choice([candidate for candidate in OPERATORS if options[candidate]])
            column, old, new = pick.choice(options[operator])
            mutated = apply(raw, column, old, new)
            drawn.append({
                "id": f"m{next_id:02d}",
                "unit": unit,
                "file": name,
                "line": str(number),
                "kind": kind,
                "operator": operator,
                "old": raw.strip(),
                "new": mutated.strip(),
                "test": f"unit-{unit}",
                "status": "new",
            })
            next_id += 1
        print(f"draw: {unit} {quota[unit][0]} control and {quota[unit][1]} datapath from {len(pool)} lines")
        if any(wanted.values()):
            sys.exit(f"draw: {unit} ran out of lines")

    # Append the new rows, keeping every row already in the table
    if not header:
        header = [
            "# Every row below is a deliberate test bug, planted in a copy of rtl/ to show that the unit tests catch it.",
            f"# Drawn with dv/mutants/draw.py --seed {args.seed} --count {args.count} --units {args.units}",
            "# Status is new until the first run, then killed, survived or timeout. A survivor may become equivalent, which make mutants "
            "proves again with eqy on every run, or waived with its reason.",
            "\t".join(TABLE_COLUMNS),
        ]
    else:
        header.insert(-1, f"# Added with dv/mutants/draw.py --seed {args.seed} --count {args.count} --units {args.units}")
    with table.open("w") as out:
        out.write("\n".join(header) + "\n")
        for row in rows + drawn:
            out.write("\t".join(row[column] for column in TABLE_COLUMNS) + "\n")
    print(f"draw: {len(drawn)} rows added to {table}")


if __name__ == "__main__":
    main()
