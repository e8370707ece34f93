#!/usr/bin/env python3
"""Draw RTL lines of one unit with shuf and append one mutant row per line."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.csv"
SEED = ROOT / "dv/mutants/seed.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]

# Rows per unit (total, control) of the 30-row plan; half are control logic
SHARES = {
    "parser": (5, 3), "buffer": (4, 2), "dispatch": (3, 1), "release": (4, 2),
    "engine": (6, 3), "verdict": (3, 2), "table": (3, 1), "regs": (2, 1),
}

DECLARATION = re.compile(
    r"^\s*(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|"
    r"int|integer|genvar|parameter|localparam|typedef|struct|enum|function|endfunction|task|"
    r"endtask|endcase|endgenerate|generate)\b")
ENABLE_NAME = re.compile(r"(^|_)(en|enable|valid|ready|we|load|push|pop|fire|take|grant|req|start|"
                         r"done|hit|stall|hold)(_[a-z]\w*)?$")
ASSIGNMENT = re.compile(
    r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.]*(?:\[[^\]]*\])*)(\s*(?:<=|=)\s*)(.+?)(;\s*)$")


def depth_map(text):
    """Bracket depth (all kinds) before each character."""
    depths, depth = [], 0
    for char in text:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths


def square_depth(text):
    depths, depth = [], 0
    for char in text:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def replace_at(text, start, end, new):
    return text[:start] + new + text[end:]


# Operators: each returns the mutated line or None when it does not apply

def invert_condition(code):
    match = re.search(r"\b(if|while)\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    depths = depth_map(code)
    for index in range(start + 1, len(code)):
        if code[index] == ")" and depths[index] == depths[start]:
            return replace_at(code, start, index + 1, "(!" + code[start:index + 1] + ")")
    return None


def swap_and_or(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.end(), "||" if match.group() == "&&" else "&&")


def swap_equal(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.end(), "!=" if match.group() == "==" else "==")


def swap_less(code):
    # Relational operators only: '<=' counts only inside an if condition
    condition = re.search(r"\bif\s*\(", code)
    for match in re.finditer(r" (<|>|>=|<=) ", code):
        if match.group(1) == "<=" and not (condition and match.start() > condition.end()):
            continue
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return replace_at(code, match.start(), match.end(), f" {swapped} ")
    return None


def drop_not(code):
    match = re.search(r"!(?!=)", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.end(), "")


def stuck_enable(code, bit):
    match = ASSIGNMENT.match(code)
    if not match or not ENABLE_NAME.search(re.sub(r"\[.*", "", match.group(2)).split(".")[-1]):
        return None
    value = f"1'b{bit}"
    if match.group(4).strip() == value:
        value = f"1'b{1 - bit}"
    return match.group(1) + match.group(2) + match.group(3) + value + match.group(5)


def swap_ternary(code):
    if code.count("?") != 1:
        return None
    question = code.index("?")
    depths = depth_map(code)
    level = depths[question]
    colon = end = None
    for index in range(question + 1, len(code)):
        char = code[index]
        if depths[index] < level or (depths[index] == level and char in ";,"):
            end = index
            break
        if char == ":" and depths[index] == level and colon is None:
            colon = index
    if colon is None:
        return None
    end = len(code) if end is None else end
    first = code[question + 1:colon].strip()
    second = code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return code[:question + 1] + f" {second} : {first}" + code[end:]


def swap_plus_minus(code):
    squares = square_depth(code)
    for match in re.finditer(r" ([+-]) ", code):
        if squares[match.start()] == 0:
            return replace_at(code, match.start(), match.end(),
                              " - " if match.group(1) == "+" else " + ")
    return None


def off_by_one(code):
    squares = square_depth(code)
    for match in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])", code):
        if squares[match.start()] != 0:
            continue
        if match.group(4):
            return replace_at(code, match.start(), match.end(), str(int(match.group(4)) + 1))
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(digits, radix) + 1) % (1 << width)
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, f"0{width}b")}[base]
        return replace_at(code, match.start(), match.end(), f"{width}'{base}{text}")
    return None


def drop_bitnot(code):
    match = re.search(r"~(?!\^)", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.end(), "")


def swap_bitwise(code):
    match = re.search(r" ([&|^]) ", code)
    if not match:
        return None
    swapped = {"&": "|", "|": "&", "^": "&"}[match.group(1)]
    return replace_at(code, match.start(), match.end(), f" {swapped} ")


CONTROL_OPERATORS = ["invert_condition", "swap_and_or", "swap_equal", "swap_less", "drop_not",
                     "stuck_enable", "swap_ternary"]
DATA_OPERATORS = ["swap_plus_minus", "off_by_one", "drop_bitnot", "swap_bitwise"]


def apply(name, code, digest):
    if name == "stuck_enable":
        return stuck_enable(code, digest[1] & 1)
    return globals()[name](code)


KEYWORDS = {"if", "else", "begin", "end", "assign", "case", "unique", "priority", "while", "for"}


def constant_only(code):
    """True for lines such as generate conditions that read parameters alone."""
    code = re.sub(r"\bbegin\s*:\s*\w+", "begin", code)
    names = [name for name in re.findall(r"(?<!')\b[A-Za-z_]\w*", code) if name not in KEYWORDS]
    return all(name.isupper() for name in names)


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def candidates(unit, files=(), match=None):
    """Lines of the unit's RTL as (file, number, text, kind, digest), of the
    named files only if any are given, and only lines matching match."""
    found = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if files and path.name not in files and str(path.relative_to(ROOT)) not in files:
            continue
        in_block = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code, _ = split_comment(text)
            stripped = code.strip()
            if in_block:
                in_block = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_block = "*/" not in stripped
                continue
            if (not stripped or DECLARATION.match(code) or "rst_n" in code or "$" in code
                    or constant_only(code) or (match and not match.search(code))):
                continue
            digest = hashlib.sha256(f"{path.name}:{number}:{text}".encode()).digest()
            control = [op for op in CONTROL_OPERATORS if apply(op, code, digest)]
            data = [op for op in DATA_OPERATORS if apply(op, code, digest)]
            file = str(path.relative_to(ROOT))
            if control:
                found.append((file, number, text, "control", digest))
            elif data:
                found.append((file, number, text, "data", digest))
    return found


def mutate(text, kind, digest):
    code, comment = split_comment(text)
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    usable = [op for op in operators if apply(op, code, digest)]
    name = usable[digest[0] % len(usable)]
    new = apply(name, code, digest)
    return name, new + (" " + comment if comment else "")


def shuf(records, count):
    if count == 0:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={SEED}"],
                            input="\n".join(records) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def read_rows(table):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_seed():
    lines = ["Random source for shuf in draw.py, written by: python3 dv/mutants/draw.py --write-seed"]
    block = b"mangalia-dpi mutants"
    for _ in range(1024):
        block = hashlib.sha256(block).digest()
        lines.append(block.hex())
    SEED.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", nargs="?")
    parser.add_argument("--test", action="append", default=[],
                        help="the test that should catch these mutants, or FILE.sv:TEST "
                        "for the lines of one file (may repeat)")
    parser.add_argument("--count", type=int, help="rows to draw (default: the unit's share)")
    parser.add_argument("--control", type=int,
                        help="rows of control logic among them (default: the unit's share, or "
                             "half of --count)")
    parser.add_argument("--file", action="append", default=[],
                        help="draw from this file of the unit only, as rtl/<unit>/name.sv or "
                             "name.sv (may repeat)")
    parser.add_argument("--match", help="draw only lines whose code matches this regular expression")
    parser.add_argument("--dry-run", action="store_true", help="print the rows and leave the table")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--write-seed", action="store_true", help="write seed.txt and exit")
    args = parser.parse_args()

    if args.write_seed:
        write_seed()
        return 0
    if not args.unit or not args.test:
        parser.error("a unit and --test are needed")
    count, control = SHARES.get(args.unit, (None, None))
    if args.count is not None:
        count, control = args.count, args.count // 2
    control = args.control if args.control is not None else control
    if count is None:
        parser.error(f"{args.unit} has no share in the plan: give --count")
    if control > count:
        parser.error("--control exceeds --count")
    unit_files = {path.name for path in (ROOT / "rtl" / args.unit).glob("*.sv")}
    for file in args.file:
        if Path(file).name not in unit_files or (Path(file).parent.name not in ("", args.unit)):
            parser.error(f"{file} is not a file of rtl/{args.unit}/")
    match = re.compile(args.match) if args.match else None

    tests = {}
    for entry in args.test:
        file, _, test = entry.rpartition(":")
        tests[file or None] = test
    rows = read_rows(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = {}
    for file, number, text, kind, digest in candidates(args.unit, args.file, match):
        if (file, number) not in taken:
            pool[f"{file}:{number}"] = (file, number, text, kind, digest)
    records = {kind: [key for key, entry in pool.items() if entry[3] == kind]
               for kind in ("control", "data")}
    if len(pool) < count:
        print(f"error: {args.unit} has {len(pool)} lines left to draw from, {count} wanted")
        return 1
    # A narrow choice of lines may hold too few of one kind, and the other
    # kind then makes up the count
    wanted = {"control": min(control, len(records["control"]))}
    wanted["data"] = min(count - wanted["control"], len(records["data"]))
    wanted["control"] = count - wanted["data"]
    if wanted["control"] != control:
        print(f"note: {wanted['control']} control and {wanted['data']} data lines drawn, "
              f"since only {len(records['control'])} control and {len(records['data'])} data "
              "lines are left", file=sys.stderr)
    picks = []
    for kind in ("control", "data"):
        picks += [pool[key] for key in shuf(records[kind], wanted[kind])]

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    drawn = []
    for offset, (file, number, text, kind, digest) in enumerate(picks):
        operator, new = mutate(text, kind, digest)
        test = tests.get(Path(file).name, tests.get(None))
        if test is None:
            print(f"error: no --test given for {file}")
            return 1
        drawn.append([f"M{next_id + offset:03d}", args.unit, file, number, text, new, test,
                      f"drawn, {kind}, {operator}"])
    if args.dry_run:
        writer = csv.writer(sys.stdout, lineterminator="\n")
        writer.writerows(drawn)
        return 0
    with open(args.table, "a", newline="") as out:
        writer = csv.writer(out, lineterminator="\n")
        for row in drawn:
            writer.writerow(row)
            print(",".join(str(value) for value in row[:4]) + f" {row[7].split(', ')[-1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
