#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from collections import Counter
from pathlib import Path

TABLE_COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]

CDC_FILES = [
    "elw_sync_2ff.sv",
    "elw_reset_sync.sv",
    "elw_sync_3ff.sv",
    "elw_reset_handshake.sv",
    "elw_crossing_reset.sv",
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

# Binding strength of the binary operators, tightest highest
PRECEDENCE = {
    "*": 11, "/": 11, "%": 11,
    "+": 10, "-": 10,
    "<<": 9, ">>": 9, "<<<": 9, ">>>": 9,
    "<": 8, "<=": 8, ">": 8, ">=": 8,
    "==": 7, "!=": 7,
    "&": 6,
    "^": 5,
    "|": 4,
    "&&": 3,
    "||": 2,
}

CONTROL_NAME = re.compile(
    r"state|valid|ready|busy|count|ptr|pointer|addr|index|level|round|phase|age|cycle|toggle|seen|"
    r"sweep|ack|active|enable|pend|flag|done|full|empty|lock|clear|wait|stall")
DECLARATION = re.compile(r"^\s*(?:input|output|inout)?\s*(?:(logic|wire|bit|reg)\s*(?:signed\s*)?(\[[^;]*?\])?|"
                         r"(?:\w+::)?(\w+)\s*(?:\[[^;]*?\])?)\s+([^;(=]*)[;,]?$")
TYPEDEF = re.compile(r"\btypedef\s+(enum|struct\s+packed|union\s+packed)\b[^{;]*\{([^{}]*)\}\s*(\w+)\s*;")
FIELD = re.compile(r"^\s*(?:(?:\w+::)?(\w+))(?:\s+(?:signed|unsigned))?\s*(?:\[[^\]]*\]\s*)*([\w\s,\[\]:\-+*]+)$")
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


# Collect the enum types and the field types of packed structs
class Types:
    def __init__(self, paths):
        self.enums = set()
        self.fields = {}
        for path in paths:
            self.add(path.read_text())

    def add(self, text):
        code = "\n".join(strip_comment(raw) for raw in re.sub(r"/\*.*?\*/", "", text, flags=re.S).splitlines())
        for kind, body, name in TYPEDEF.findall(code):
            if kind == "enum":
                self.enums.add(name)
                continue
            fields = {}
            for member in body.split(";"):
                match = FIELD.match(member)
                if match:
                    for item in match.group(2).split(","):
                        field = re.match(r"\s*(\w+)", item)
                        if field:
                            fields[field.group(1)] = match.group(1)
            self.fields[name] = fields

    def extended(self, text):
        wider = Types([])
        wider.enums = set(self.enums)
        wider.fields = dict(self.fields)
        wider.add(text)
        return wider

    def known(self, name):
        return name in self.enums or name in self.fields or re.fullmatch(r"\w+_[et]", name)


# Map each declared name to bit, vector or the name of its type
def declarations(text, types):
    kinds = {}
    for raw in text.splitlines():
        match = DECLARATION.match(strip_comment(raw))
        if not match:
            continue
        _, packed, typed, names = match.groups()
        if typed and not types.known(typed):
            continue
        items = [item.strip() for item in names.rstrip(";, ").split(",")]
        if not all(re.fullmatch(r"\w+(\s*\[[^\]]*\])*", item) for item in items):
            continue
        kind = typed or ("vector" if packed else "bit")
        for item in items:
            kinds.setdefault(re.match(r"\w+", item).group(), kind)
    return kinds


# Follow a target through its struct fields to the type it assigns
def target_type(lhs, declared, types):
    path = [part.strip() for part in re.sub(r"\[.*?\]", "", lhs).strip("{} ").split(".")]
    kind = declared.get(path[0])
    for field in path[1:]:
        kind = types.fields.get(kind, {}).get(field)
    return kind


# Call state, flags, handshakes, counters and pointers control, and values datapath
def classify(lhs, declared, types):
    lhs = re.sub(r"\[.*?\]", "", lhs).strip("{} ")
    base = lhs.split(".")[0].strip()
    field = lhs.split(".")[-1].strip()
    if CONTROL_NAME.search(field) or base == field and (declared.get(base) == "bit" or declared.get(base) in types.enums):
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
def scan(path, declared, types):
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
                kind = classify(port, {}, types)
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
        kind = classify(lhs, declared, types)
        flags = {"assignment"}
        if target_type(lhs, declared, types) in types.enums:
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


# Find the end of the right operand of an operator, taking in every operator that binds tighter
def term_end(text, j, precedence):
    j = operand_end(text, j)
    while j > 0:
        following = re.match(r"\s*(<<<|>>>|<<|>>|==|!=|<=|>=|&&|\|\||[*/%+\-<>&|^])(?![=&|])", text[j:])
        if not following or PRECEDENCE[following.group(1)] <= precedence:
            break
        j = operand_end(text, j + following.end())
    return j


def binary_at(text, j):
    before = text[:j].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


# Tell whether a column lies inside a range or indexed part select
def in_part_select(text, column):
    depth = 0
    for j in range(column - 1, -1, -1):
        if text[j] in ")]}":
            depth += 1
        elif text[j] in "([{":
            if depth:
                depth -= 1
            elif text[j] == "[":
                close = matching(text, j)
                inner = text[j + 1:close if close > 0 else len(text)]
                return ":" in re.sub(r"\[[^\]]*\]|\([^)]*\)", "", inner)
    return False


# List every fault each operator can make on one line
def sites(text, start, stop, flags, names):
    found = {name: [] for name in OPERATORS}
    region = text[start:stop]
    if "\"" in region:
        return found
    lead = len(region) - len(region.lstrip())

    # Leave the bounds of a part select alone, because a moved bound changes the width or leaves the vector
    def add(name, column, old, new):
        if not in_part_select(region, column):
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
            right = term_end(region, column + len(token), PRECEDENCE[token])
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
        elif not ({"reset", "enum"} & flags or region.strip().startswith("'{") or
                  re.fullmatch(r"\s*(\d*'[sS]?[dDbBhH]?[0-9a-fA-F_]+|\d+)\s*", region)):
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


# List the RTL files a unit bench compiles, following nested file lists
def bench_sources(unit, listing=None):
    listing = listing or Path("dv/unit") / unit / "tb.f"
    found = []
    for entry in listing.read_text().split():
        if entry.startswith("rtl/") and entry.endswith(".sv"):
            found.append(entry)
        elif entry.endswith(".f") and entry != "-f":
            found += bench_sources(unit, Path(entry))
    return found


# Name the unit whose bench tests a file
def file_unit(path):
    name = f"rtl/{path.name}"
    for bench in sorted(Path("dv/unit").glob("*/tb.f")):
        unit = bench.parent.name
        if path.name in [member.name for member in unit_files(path.parent, unit)] and name in bench_sources(unit):
            return unit
    sys.exit(f"draw: no unit bench compiles {name}")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    scope = parser.add_mutually_exclusive_group(required=True)
    scope.add_argument("--units", help="comma separated units whose unit tests pass")
    scope.add_argument("--files", help="comma separated RTL files, each tested by its own unit bench")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--rtl", default="rtl")
    args = parser.parse_args()

    rtl = Path(args.rtl)
    table = Path(args.table)

    # Group the lines by unit, or by file when files are named
    if args.units:
        groups = {unit: (unit, unit_files(rtl, unit)) for unit in args.units.split(",")}
        scope = f"--units {args.units}"
    else:
        paths = [rtl / Path(name).name for name in args.files.split(",")]
        for path in paths:
            if not path.exists():
                sys.exit(f"draw: {path} does not exist")
        groups = {f"rtl/{path.name}": (file_unit(path), [path]) for path in paths}
        scope = f"--files {args.files}"
    types = Types(sorted(rtl.glob("*_pkg.sv")))

    # Read the rows already drawn
    rows = []
    header = []
    if table.exists():
        for raw in table.read_text().splitlines():
            if raw.startswith("#") or raw.startswith("id\t"):
                header.append(raw)
            elif raw.strip():
                rows.append(dict(zip(TABLE_COLUMNS, raw.split("\t"))))
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    # Know a used line by its text, as the runner finds it, since line numbers move
    taken = {(row["file"], row["old"]) for row in rows}

    # Split the count over the groups by size, and each share over control and datapath
    share = shares({group: logic_size(files) for group, (_, files) in groups.items()}, args.count)
    quota = {group: [share[group] // 2, share[group] // 2] for group in groups}
    odd = [group for group in sorted(groups, key=lambda g: -share[g]) if share[group] % 2]
    for position, group in enumerate(odd):
        quota[group][position % 2] += 1
    print(f"draw: seed {args.seed}, {args.count} faults over {len(groups)} {'units' if args.units else 'files'}")

    drawn = []
    for group, (unit, files) in groups.items():
        pool = {}
        for path in files:
            text = path.read_text()
            names = set(re.findall(r"\b\w+\b", text))
            lines = text.splitlines()
            local = types.extended(text)
            name = f"rtl/{path.name}"

            # Skip a line whose text repeats in its file, because the runner could not find it once it moves
            repeats = {line for line, times in Counter(line.strip() for line in lines).items() if times > 1}
            for number, raw, start, stop, kind, flags in scan(path, declarations(text, local), local):
                if (name, raw.strip()) in taken or raw.strip() in repeats:
                    continue
                options = sites(raw, start, stop, flags, names)
                if any(options.values()):
                    pool[f"{name}:{number}"] = (name, number, lines[number - 1], kind, options)

        # Shuffle the group's lines with shuf on a stream seeded from the command line
        stream = seeded_stream(args.seed, group)
        order = subprocess.run(["shuf", f"--random-source={stream}"], input="\n".join(sorted(pool)) + "\n",
                               capture_output=True, text=True, check=True).stdout.split()
        Path(stream).unlink()
        wanted = {"control": quota[group][0], "datapath": quota[group][1]}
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
        print(f"draw: {group} {quota[group][0]} control and {quota[group][1]} datapath from {len(pool)} lines")
        if any(wanted.values()):
            sys.exit(f"draw: {group} ran out of lines")

    # Append the new rows, keeping every row already in the table
    if not header:
        header = [
            "# Every row below is a deliberate test bug, planted in a copy of rtl/ to show that the unit tests catch it.",
            f"# Drawn with dv/mutants/draw.py --seed {args.seed} --count {args.count} {scope}",
            "# Status is new until the first run, then killed, survived or timeout. A survivor may become equivalent, which make mutants "
            "proves again with eqy on every run, or waived with its reason.",
            "\t".join(TABLE_COLUMNS),
        ]
    else:
        header.insert(-1, f"# Added with dv/mutants/draw.py --seed {args.seed} --count {args.count} {scope}")
    with table.open("w") as out:
        out.write("\n".join(header) + "\n")
        for row in rows + drawn:
            out.write("\t".join(row[column] for column in TABLE_COLUMNS) + "\n")
    print(f"draw: {len(drawn)} rows added to {table}")


if __name__ == "__main__":
    main()
