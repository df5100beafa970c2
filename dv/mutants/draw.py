#!/usr/bin/env python3
# Draws mutant lines across the RTL units and prints them as rows of table.rst
import argparse
import hashlib
import itertools
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.rst"
TESTS = ROOT / "dv/tests.list"

CONTROL_WORDS = set("""
    abort aborted accept ack active alloc budget busy clear cnt complete copying count covered
    credit credits cycle discard done drain drop dropping empty en enable end final fire first
    flush found free full go grant handshake have hold idle issue last level live load loaded mark
    mode need offered ok pending phase pick pop ptr push read ready release remaining req reserved
    room rr run running sel settle skip stage stall start started state step stop take taken valid
    visited wait want we write""".split())
DATA_WORDS = set("addr cost data mv rdata sad sum tag wdata".split())
SKIP_WORDS = set("""
    assert assume cover property sequence initial final for case unique priority $error $fatal
    $warning $display $stable $past $isunknown $onehot $onehot0 disable inside""".split())
DECLARATIONS = set("""
    logic wire reg bit byte int integer genvar localparam parameter typedef input output inout
    import module endmodule function task automatic struct enum always_ff always_comb always_latch
    always""".split())
STATEMENT_STARTS = {"assign", "if", "else", "end", "begin", "return", "default"}
SWAPS = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}

# Binding strength of binary operators, loosest first
PRECEDENCE = {
    "?": 1, ":": 1, "||": 2, "&&": 3, "|": 4, "~|": 4, "^": 5, "~^": 5, "^~": 5, "&": 6, "~&": 6,
    "==": 7, "!=": 7, "===": 7, "!==": 7, "<": 8, "<=": 8, ">": 8, ">=": 8, "<<": 9, ">>": 9,
    "<<<": 9, ">>>": 9, "+": 10, "-": 10, "*": 11, "/": 11, "%": 11,
}
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>(\d+\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*)
  | (?P<name>[A-Za-z_$][\w$]*)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<=|>=|==|!=|&&|\|\||<<|>>|~&|~\||~\^|\^~
         |\+:|-:|\+\+|--|::|\*\*|->|.)
""", re.VERBOSE)


def tokenize(code):
    return [(match.lastgroup, match.group(), match.start(), match.end())
            for match in TOKEN.finditer(code) if match.lastgroup != "space"]


def depth_step(text):
    return (text in ("(", "[", "{")) - (text in (")", "]", "}"))


def random_order(items, seed):
    """Shuffles items with shuf, driven by a byte stream made from the seed"""
    if not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(seed.encode()).digest(1 << 16))
        source.flush()
        numbers = "\n".join(str(index) for index in range(len(items))) + "\n"
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input=numbers,
                                capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def logic_lines(lines):
    """Yields (number, code) for lines outside reset branches and assertion blocks"""
    skip_depth = 0
    reset_depth = 0
    reset_next = False
    elaboration = False
    for number, text in enumerate(lines, 1):
        code = text.split("//", 1)[0].strip()
        words = re.findall(r"[\w$`]+", code)
        if re.search(r"//\s*verilator coverage_(off|on)", text):
            elaboration = "coverage_off" in text
            continue
        if elaboration:
            continue
        if code.startswith("`ifndef SYNTHESIS") or (skip_depth and code.startswith("`if")):
            skip_depth += 1
            continue
        if skip_depth:
            if code.startswith("`endif"):
                skip_depth -= 1
            continue
        # A line that closes the reset branch may open the next condition
        if reset_depth:
            for word in words:
                reset_depth += (word == "begin") - (word == "end")
                if reset_depth == 0:
                    break
            if reset_depth:
                continue
        if reset_next:
            reset_next = False
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)", code):
            if code.endswith("begin"):
                reset_depth = 1
            elif code.endswith(")"):
                reset_next = True
            continue
        if code:
            yield number, code


def parse_line(code):
    """Finds the zones a fault may touch: the condition, the right-hand side or a port's input"""
    tokens = tokenize(code)
    if not tokens or any(token[1] in SKIP_WORDS for token in tokens):
        return None
    texts = [token[1] for token in tokens]
    if any(op in texts for op in ("|->", "|=>", "#")):
        return None
    depths = list(itertools.accumulate(map(depth_step, texts)))
    if min(depths) < 0 or depths[-1]:
        return None

    # Port connection of an input
    if texts[0] == "." and len(texts) > 3 and texts[2] == "(" and texts[1].endswith("_i"):
        close = matching(texts, 2)
        if close is None or texts[close + 1:] not in ([], [","]) or close == 3:
            return None
        return {"tokens": tokens, "zones": [(3, close)], "condition": None,
                "target": texts[1], "rhs": (3, close)}

    if texts[0] in DECLARATIONS:
        return None
    if texts[0] not in STATEMENT_STARTS and len(texts) > 1 and tokens[1][0] == "name":
        return None
    index = 0
    while index < len(texts) and texts[index] in ("end", "else"):
        index += 1
    if index + 1 < len(texts) and texts[index + 1] == ":" and texts[index] != "default":
        if tokens[index][0] in ("name", "number"):
            index += 2
    elif texts[index:index + 2] == ["default", ":"]:
        index += 2
    zones = []
    condition = None
    if index < len(texts) and texts[index] == "if":
        if index + 1 >= len(texts) or texts[index + 1] != "(":
            return None
        close = matching(texts, index + 1)
        condition = (index + 2, close)
        names = [token[1] for token in tokens[index + 2:close] if token[0] == "name"]
        if all(name[0].isupper() or name == "Cfg" for name in names):
            return None
        zones.append(condition)
        index = close + 1
        if texts[index:] in ([], ["begin"]):
            return {"tokens": tokens, "zones": zones, "condition": condition, "target": "",
                    "rhs": None}
    if index < len(texts) and texts[index] == "assign":
        index += 1
    if texts[-1] != ";" or index >= len(texts):
        return None
    if texts[index] == "return":
        rhs = (index + 1, len(texts) - 1)
        target = ""
    else:
        # Everything ahead of index is balanced, so the depth counts from the line's start
        split = next((position for position in range(index, len(texts) - 1)
                      if depths[position] == 0 and texts[position] in ("<=", "=")), None)
        if split is None or split == index:
            return None
        if any(text in (";", "if", "else", "begin") for text in texts[split + 1:-1]):
            return None
        target = code[tokens[index][2]:tokens[split - 1][3]]
        rhs = (split + 1, len(texts) - 1)
    if rhs[0] >= rhs[1]:
        return None
    zones.append(rhs)
    return {"tokens": tokens, "zones": zones, "condition": condition, "target": target,
            "rhs": rhs}


def matching(texts, index, step=1):
    """Position of the bracket that closes the one at index, or with step -1 opens it"""
    depth = 0
    for position in range(index, len(texts) if step > 0 else -1, step):
        depth += step * depth_step(texts[position])
        if depth == 0:
            return position
    return None


def is_binary(tokens, index):
    return index > 0 and (tokens[index - 1][0] in ("name", "number")
                          or tokens[index - 1][1] in (")", "]", "}"))


def replace(code, tokens, first, last, text):
    """Replaces tokens first..last inclusive with text"""
    return code[:tokens[first][2]] + text + code[tokens[last][3]:]


def faults(code, parsed):
    """Every fault of the fixed operator list that applies to the line, as (operator, new code)"""
    tokens = parsed["tokens"]
    texts = [token[1] for token in tokens]
    result = []

    # Indices and cast widths stay as they are under the arithmetic faults
    protected = [False] * len(tokens)
    bracket = 0
    for index, text in enumerate(texts):
        bracket += text == "["
        protected[index] = bracket > 0
        bracket -= text == "]"
    for index, text in enumerate(texts):
        if text == ")" and texts[index + 1:index + 2] in (["'"], ["{"]):
            for position in range(matching(texts, index, -1), index + 1):
                protected[position] = True

    in_zone = [any(first <= position < last for first, last in parsed["zones"])
               for position in range(len(tokens))]

    # Invert a condition
    if parsed["condition"]:
        first, last = parsed["condition"]
        inner = code[tokens[first][2]:tokens[last - 1][3]]
        if texts[first] == "!" and last - first == 2:
            inverted = texts[first + 1]
        elif last - first == 1:
            inverted = "!" + inner
        else:
            inverted = f"!({inner})"
        result.append(("invert", replace(code, tokens, first, last - 1, inverted)))
    if parsed["rhs"]:
        first, last = parsed["rhs"]
        questions = [p for p in range(first, last)
                     if texts[p] == "?" and sum(map(depth_step, texts[first:p])) == 0]
        if len(questions) == 1:
            inner = code[tokens[first][2]:tokens[questions[0] - 1][3]].strip()
            if texts[first] != "(" or matching(texts, first) != questions[0] - 1:
                inner = f"({inner})"
            result.append(("invert", replace(code, tokens, first, questions[0] - 1, "!" + inner)))

    for index, text in enumerate(texts):
        if not in_zone[index]:
            continue

        # Swap == and !=, < and <=, > and >=
        if text in SWAPS and not (text in ("<", ">") and not is_binary(tokens, index)):
            result.append(("compare", replace(code, tokens, index, index, SWAPS[text])))

        # Swap + and -
        if text in ("+", "-") and not protected[index] and is_binary(tokens, index):
            result.append(("arith", replace(code, tokens, index, index, "-+"[text == "-"])))

        # Off by one on a constant, other than a cast width
        if tokens[index][0] == "number" and not protected[index] \
                and texts[index + 1:index + 2] != ["'"]:
            changed = off_by_one(text)
            if changed:
                result.append(("constant", replace(code, tokens, index, index, changed)))

        # Swap the two low bits of a constant slice
        if texts[index:index + 5:2] == ["[", ":", "]"] and texts[index + 1].isdigit() \
                and texts[index + 3].isdigit():
            high, low = int(texts[index + 1]), int(texts[index + 3])
            start = primary_start(texts, index)
            if high > low and start is not None and in_zone[start]:
                base = code[tokens[start][2]:tokens[index - 1][3]]
                if high - low == 1:
                    swapped = f"{{{base}[{low}], {base}[{high}]}}"
                else:
                    swapped = f"{{{base}[{high}:{low + 2}], {base}[{low}], {base}[{low + 1}]}}"
                result.append(("bits", replace(code, tokens, start, index + 4, swapped)))

    # Drop a term of an AND or OR
    for first, last in parsed["zones"]:
        groups = [(first, last)]
        groups += [(p + 1, matching(texts, p)) for p in range(first, last) if texts[p] == "("]
        for low, high in groups:
            result += drop_terms(code, tokens, low, high)

    # Stuck valid or ready
    words = set(re.split(r"[^a-z]+", parsed["target"].lower()))
    if parsed["rhs"] and words & {"valid", "ready"}:
        first, last = parsed["rhs"]
        value = code[tokens[first][2]:tokens[last - 1][3]].strip()
        stuck = "'0" if value in ("1'b1", "'1") else "'1"
        result.append(("stuck", replace(code, tokens, first, last - 1, stuck)))
    return result


def primary_start(texts, index):
    """Start of the name, member and index chain in front of a slice"""
    position = index - 1
    while position >= 0:
        if texts[position] == "]":
            position = matching(texts, position, -1) - 1
        elif re.fullmatch(r"[A-Za-z_]\w*", texts[position]):
            if position > 0 and texts[position - 1] == ".":
                position -= 2
            else:
                return position
        else:
            return None
    return None


def off_by_one(text):
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        formats = {"b": f"{value:0{len(digits)}b}", "h": f"{value:0{len(digits)}x}",
                   "d": str(value)}
        return f"{width}'{base}{formats[base]}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def drop_terms(code, tokens, low, high):
    texts = [token[1] for token in tokens]
    operators = []
    depth = 0
    for position in range(low, high):
        text = texts[position]
        if depth_step(text):
            depth += depth_step(text)
        elif depth == 0 and (text in (",", "inside", "?", ":")
                             or text in PRECEDENCE and is_binary(tokens, position)):
            operators.append((position, text))
    if any(text in (",", "inside", "?", ":") for _, text in operators):
        return []
    result = []
    for kind in ("&&", "||", "&", "|"):
        splits = [position for position, text in operators if text == kind]
        if not splits or any(PRECEDENCE[text] < PRECEDENCE[kind] for _, text in operators):
            continue
        for term in range(len(splits) + 1):
            if term == 0:
                start, end = tokens[low][2], tokens[splits[0] + 1][2]
            else:
                last = splits[term] - 1 if term < len(splits) else high - 1
                start, end = tokens[splits[term - 1] - 1][3], tokens[last][3]
            result.append(("drop", code[:start] + code[end:]))
    return result


def is_control(code, parsed):
    """Handshakes, enables, flags and counters, judged by the name they drive"""
    words = set(re.split(r"[^a-z]+", parsed["target"].lower()))
    if words & DATA_WORDS:
        return False
    for word in words:
        if word in CONTROL_WORDS or word.endswith(("valid", "ready")) \
                or any(len(stem) > 3 and word.startswith(stem) for stem in CONTROL_WORDS):
            return True

    # A register that steps itself by a constant is a counter
    name = re.match(r"\s*(\w+)", parsed["target"])
    if name and parsed["rhs"]:
        rhs = code[parsed["tokens"][parsed["rhs"][0]][2]:]
        step = rf"{name.group(1)}\s*[-+]\s*\d*'?[bdh]?\d+"
        return bool(re.fullmatch(rf"\s*(\w+'\(\s*{step}\s*\)|{step})\s*;\s*", rhs))
    return False


def unit_of(path):
    return "common" if path.parent.name == "common" else path.stem.split("_")[1]


def candidates():
    files = sorted((ROOT / "rtl").glob("tme_*.sv")) + sorted((ROOT / "rtl/common").glob("*.sv"))
    files = [f for f in files if f.name != "tme_pkg.sv" and not f.name.startswith("tme_top")]
    for path in files:
        for number, code in logic_lines(path.read_text().splitlines()):
            parsed = parse_line(code)
            if not parsed:
                continue
            options = faults(code, parsed)
            if not options:
                continue
            control = parsed["condition"] is not None or is_control(code, parsed)
            yield {"unit": unit_of(path), "file": str(path.relative_to(ROOT)), "line": number,
                   "old": code, "options": options,
                   "class": "control" if control else "datapath"}


def added_lines(revision):
    """Lines of rtl/ that the diff from revision to the work tree adds, by file"""
    diff = subprocess.run(["git", "diff", "--unified=0", revision, "--", "rtl/"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    added = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            added.setdefault(path, set()).update(range(first, first + count))
    return added


def default_test(unit):
    names = [line.split()[0] for line in TESTS.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    own = [name for name in names if name.startswith(unit)]
    small = [name for name in own if "small" in name]
    return (small or own or ["-"])[0]


def table_rows():
    """Rows already in the table, as lists of cells"""
    rows = []
    if not TABLE.exists():
        return rows
    for line in TABLE.read_text().splitlines():
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:])
    return [[cell.strip("`") for cell in row] for row in rows[1:]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="tealby-me")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--unit", action="append", help="draw only from these units")
    parser.add_argument("--class", dest="kind", choices=("control", "datapath"),
                        help="draw every row of this class")
    parser.add_argument("--file", action="append", help="draw only from these files")
    parser.add_argument("--changed", metavar="REVISION",
                        help="draw only lines that the RTL gained since this revision")
    args = parser.parse_args()
    added = added_lines(args.changed) if args.changed else None

    taken = {(row[2], row[5]) for row in table_rows()}
    # Ids of rows that left are named in the text and never used again
    used = [int(number) for number in re.findall(r"\bM(\d+)\b", TABLE.read_text())] \
        if TABLE.exists() else []
    next_id = 1 + max(used, default=0)

    pools = {}
    for candidate in candidates():
        if args.unit and candidate["unit"] not in args.unit:
            continue
        if args.file and candidate["file"] not in args.file:
            continue
        if added is not None and candidate["line"] not in added.get(candidate["file"], ()):
            continue
        if (candidate["file"], candidate["old"]) not in taken:
            pools.setdefault((candidate["unit"], candidate["class"]), []).append(candidate)
    units = random_order(sorted({unit for unit, _ in pools}), f"{args.seed}/units")
    for key in pools:
        pools[key] = random_order(pools[key], f"{args.seed}/{key[0]}/{key[1]}")

    # Round robin over the units, the datapath half starting where the control half ended
    drawn = []
    start = 0
    shares = [(args.kind, args.count)] if args.kind else \
        [("control", args.count - args.count // 2), ("datapath", args.count // 2)]
    for kind, count in shares:
        position = start
        while count and any(pools.get((unit, kind)) for unit in units):
            pool = pools.get((units[position % len(units)], kind))
            position += 1
            if pool:
                drawn.append(pool.pop(0))
                count -= 1
        start = position

    for offset, row in enumerate(drawn):
        seed = f"{args.seed}/{row['file']}/{row['line']}"
        _, new_code = random_order(row["options"], seed)[0]
        cells = [f"M{next_id + offset:02d}", row["unit"], f"``{row['file']}``", str(row["line"]),
                 row["class"], f"``{row['old']}``", f"``{new_code.strip()}``",
                 f"``{default_test(row['unit'])}``", "not run"]
        print("   * - " + "\n     - ".join(cells))


if __name__ == "__main__":
    main()
