#!/usr/bin/env python3
# Mutant draw

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]
SKIP_FILES = {"imf_pkg.sv", "imf_top.sv", "imf_ifm_pkg.sv", "imf_ifm_top.sv",
              "imf_cpc_pkg.sv", "imf_cpc_top.sv"}
# Each block draws its own rows: the interference block and the cascade
# engine from their files, the chirp controller from the rest
BLOCK_PREFIX = {"ifm": "imf_ifm_", "cpc": "imf_cpc_"}
SEED = "imphal-fmcw-mutants"
REMOVED = "removed"

CONTROL = re.compile(r"\b(if|case|unique|priority)\b|_state|state_|\w+_en\b|"
                     r"\ben\b|_valid|_req\b|_ack\b|_gnt\b|_stb\b|_busy|_pend|"
                     r"<?= 1'b[01];")
DATAPATH = re.compile(r"<?=.*([^<>=!]=?[-+*^~]|<<|>>| [&|] |\{|\[.*:)")
SKIP_LINE = re.compile(r"IMF_ASSERT|IMF_COVER|assert|cover|\$display|\$error|"
                       r"rst_ni|\bfor \(|"
                       r"\$fatal|^\s*(input|output|module|import|localparam|"
                       r"parameter|typedef|`|end|begin|default\s*:\s*;)")


def op_swap_add(text):
    match = re.search(r"(?<=[\w\)\]\}] )([+-])(?= [\w\(\{'])", text)
    if match and not re.search(r"\[[^\]]*$", text[:match.start()]):
        other = "-" if match.group(1) == "+" else "+"
        return text[:match.start()] + other + text[match.end():]
    return None


def op_invert_if(text):
    match = re.search(r"\bif \((.*)\)(\s*begin)?\s*$", text)
    if match:
        return text[:match.start(1)] + "!(" + match.group(1) + ")" + \
            text[match.end(1):]
    return None


def op_constant(text):
    match = re.search(r"(\d+)'([dh])([0-9a-fA-F_]+)\b", text)
    if match:
        base = 10 if match.group(2) == "d" else 16
        value = int(match.group(3).replace("_", ""), base)
        width = int(match.group(1))
        changed = (value + 1) % (1 << width)
        digits = f"{changed:d}" if base == 10 else f"{changed:X}"
        return text[:match.start(3)] + digits + text[match.end(3):]
    match = re.search(r"(?<![\w\[:'])(\d+)(?![\w:'\]])", text)
    if match and not re.search(r"\[[^\]]*$", text[:match.start()]):
        return text[:match.start()] + str(int(match.group(1)) + 1) + \
            text[match.end():]
    return None


def op_logic(text):
    match = re.search(r"&&|\|\|", text)
    if match:
        other = "||" if match.group(0) == "&&" else "&&"
        return text[:match.start()] + other + text[match.end():]
    return None


def op_compare(text):
    for old, new in ((r"(?<![<=!])<(?![<=])", "<="), (r"(?<=[\w\)] )>=", ">"),
                     (r"(?<![=!<>])==(?!=)", "!="), (r"!=(?!=)", "==")):
        match = re.search(old, text)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def op_bit(text):
    match = re.search(r"1'b([01])", text)
    if match:
        other = "0" if match.group(1) == "1" else "1"
        return text[:match.start(1)] + other + text[match.end(1):]
    return None


def op_drop_not(text):
    match = re.search(r"(?<![!=<>])!(?!=)(?=[\w\(])", text)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


def op_drop_term(text):
    match = re.search(r" (&&|\|\||\+|-|&|\||\^) [\w.]+(\[[^\]]*\])?(?=[;\),])",
                      text)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


def op_bitwise(text):
    match = re.search(r"(?<=\w |\) )([&|^])(?= [\w\(~{])", text)
    if match:
        other = {"&": "|", "|": "&", "^": "&"}[match.group(1)]
        return text[:match.start()] + other + text[match.end():]
    return None


# Fixed operator lists, tried in turn from a place set by the row
CONTROL_OPS = [op_invert_if, op_logic, op_compare, op_bit, op_drop_term,
               op_drop_not, op_constant]
DATA_OPS = [op_swap_add, op_constant, op_bitwise, op_drop_term, op_compare,
            op_logic, op_drop_not]


def block_of(file):
    """The block that a file of rtl/ belongs to."""
    name = os.path.basename(file)
    for block, prefix in BLOCK_PREFIX.items():
        if name.startswith(prefix):
            return block
    return "chirp"


def candidates(rtl, block):
    """Return (control, datapath) lines of one block as (file, number, text)."""
    control, data = [], []
    for path in sorted(glob.glob(os.path.join(rtl, "imf_*.sv"))):
        name = os.path.basename(path)
        if name in SKIP_FILES or block_of(name) != block:
            continue
        # Skip text that the simulated build leaves out or never builds
        skipping = []
        in_reset = False
        depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle.read().splitlines(), 1):
                code = text.split("//")[0].rstrip()
                directive = re.match(r"\s*`(ifdef|ifndef|else|endif)\s*(\w*)",
                                     code)
                if directive:
                    word, macro = directive.groups()
                    if word in ("ifdef", "ifndef"):
                        both = macro == "SYNTHESIS"
                        first = both or (word == "ifdef"
                                         and macro == "IMF_ASAP7_MACROS")
                        skipping.append([first, both or (
                            word == "ifndef" and macro == "IMF_ASAP7_MACROS")])
                    elif word == "else" and skipping:
                        skipping[-1][0] = skipping[-1][1]
                    elif word == "endif" and skipping:
                        skipping.pop()
                    continue
                # Skip reset values and assertion bodies
                if re.search(r"if \(!rst_ni\)", code):
                    in_reset = True
                elif in_reset and re.search(r"\belse\b", code):
                    in_reset = False
                # A line that closes an assertion is still part of it
                inside = depth > 0
                if re.search(r"`IMF_(ASSERT|COVER)|\bassert\b|\bcover\b",
                             code):
                    depth = 0
                depth += code.count("(") - code.count(")")
                if inside or depth > 0 or in_reset or \
                        any(f[0] for f in skipping) or \
                        not code.strip() or SKIP_LINE.search(code) or \
                        re.search(r"\|->|\|=>|##|\$past|\$stable", code):
                    depth = max(depth, 0)
                    continue
                depth = 0
                row = (f"rtl/{name}", number, text)
                if CONTROL.search(code):
                    if any(op(code) for op in CONTROL_OPS):
                        control.append(row)
                elif DATAPATH.search(code) and \
                        any(op(code) for op in DATA_OPS):
                    data.append(row)
    return control, data


def shuffled(rows, tag):
    """Order rows with shuf, fed by bytes derived from a fixed seed."""
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "bytes")
        with open(source, "wb") as handle:
            for block in range(4096):
                handle.write(hashlib.sha256(
                    f"{SEED}:{tag}:{block}".encode()).digest())
        listing = os.path.join(folder, "rows")
        with open(listing, "w") as handle:
            handle.write("".join(f"{i}\n" for i in range(len(rows))))
        order = subprocess.run(["shuf", f"--random-source={source}", listing],
                               capture_output=True, text=True, check=True)
    return [rows[int(i)] for i in order.stdout.split()]


def test_names(test_dir):
    """Top-level test names, unit bench tests as unit/NAME/TEST and the tests
    of each block's own bench as BLOCK/TEST."""
    names = []
    for path in sorted(glob.glob(os.path.join(test_dir, "*.list"))):
        with open(path) as handle:
            for raw in handle:
                words = raw.split("#")[0].split()
                if words and words[0] not in names:
                    names.append(words[0])
    for block in sorted(BLOCK_PREFIX):
        bench = os.path.join(os.path.dirname(test_dir), block)
        for path in sorted(glob.glob(os.path.join(bench, "*.list"))):
            with open(path) as handle:
                for raw in handle:
                    words = raw.split("#")[0].split()
                    if words and f"{block}/{words[0]}" not in names:
                        names.append(f"{block}/{words[0]}")
    unit_root = os.path.join(os.path.dirname(test_dir), "unit")
    for folder in sorted(glob.glob(os.path.join(unit_root, "*"))):
        unit = os.path.basename(folder)
        lists = sorted(glob.glob(os.path.join(folder, "*.list")))
        if not lists and glob.glob(os.path.join(folder, "*_tb.sv")):
            names.append(f"unit/{unit}/{unit}")
        for path in lists:
            with open(path) as handle:
                for raw in handle:
                    words = raw.split("#")[0].split()
                    if words and f"unit/{unit}/{words[0]}" not in names:
                        names.append(f"unit/{unit}/{words[0]}")
    return names


def pick_test(file, names):
    """Guess the test closest to a unit: a unit bench first, then a name."""
    unit = os.path.basename(file)[4:-3]
    unit_tests = [n for n in names if n.startswith(f"unit/{unit}/")]
    if unit_tests:
        return unit_tests[0]
    block = block_of(file)
    prefix = f"{block}/" if block != "chirp" else ""
    benches = tuple(f"{b}/" for b in BLOCK_PREFIX)
    top = [n for n in names if not n.startswith("unit/")
           and (n.startswith(prefix) if prefix else not n.startswith(benches))]
    named = [n for n in top if unit in n]
    if named:
        return named[0]
    return top[0] if top else ""


def kind_of(text):
    """Control or datapath, by the same rule as the draw."""
    code = text.split("//")[0].rstrip()
    return "control" if CONTROL.search(code) else "datapath"


def relocate(rows, root):
    """Point each active row at the line that now holds its old text.

    A row keeps its line while that line still holds the text. Otherwise it
    moves to the one line of the same file that holds exactly that text. No
    such line, or more than one, means the line is gone and the row leaves
    the active table with a status that says so.
    """
    for row in rows:
        if row["status"].startswith(REMOVED):
            continue
        path = os.path.join(root, row["file"])
        if not os.path.isfile(path):
            row["status"] = f"{REMOVED}: line gone, {row['file']} is missing"
            print(f"mutants: {row['id']} removed, {row['file']} is missing")
            continue
        with open(path) as handle:
            lines = [text.strip() for text in handle.read().splitlines()]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if len(matches) == 1:
            print(f"mutants: {row['id']} moved from {row['file']}:{number} "
                  f"to line {matches[0]}")
            row["line"] = str(matches[0])
        else:
            found = "is no longer there" if not matches else \
                f"stands on {len(matches)} lines"
            row["status"] = f"{REMOVED}: line gone, the old text {found}"
            print(f"mutants: {row['id']} removed, the old text of "
                  f"{row['file']}:{number} {found}")


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw the mutant table")
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--tests", required=True, help="folder of test lists")
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--block", default="chirp",
                        choices=["chirp"] + sorted(BLOCK_PREFIX),
                        help="the block whose lines are drawn; each block "
                        "keeps --count active rows of its own")
    parser.add_argument("--add", action="store_true",
                        help="relocate the rows, then append rows on lines "
                        "not drawn before until the active rows number "
                        "--count again")
    parser.add_argument("--relocate", action="store_true",
                        help="only move rows to the line that now holds their "
                        "old text, and mark rows whose line is gone")
    args = parser.parse_args()
    root = os.path.dirname(os.path.abspath(args.rtl))

    # Keep earlier draws
    rows = []
    if os.path.isfile(args.table):
        if not (args.add or args.relocate):
            print(f"mutants: {args.table} exists; later draws only add rows "
                  f"(--add)")
            return 1
        with open(args.table) as handle:
            lines = handle.read().splitlines()
        rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]
                if line.strip()]
    elif args.relocate:
        print(f"mutants: no table {args.table} to relocate")
        return 1

    # Follow moved lines and retire rows whose line is gone
    relocate(rows, root)
    active = [r for r in rows if not r["status"].startswith(REMOVED)]
    print(f"mutants: {len(active)} active rows, "
          f"{len(rows) - len(active)} removed")
    if args.relocate:
        write_table(args.table, rows)
        print(f"mutants: wrote {len(rows)} rows to {args.table}")
        return 0
    taken = {(r["file"], int(r["line"])) for r in active}
    block_rows = [r for r in rows if block_of(r["file"]) == args.block]
    active = [r for r in active if block_of(r["file"]) == args.block]
    draw = len(block_rows) // args.count
    tag = "" if args.block == "chirp" else f"{args.block}:"

    # Draw half control and half datapath lines
    names = test_names(args.tests)
    if not names:
        print(f"mutants: no test list in {args.tests}")
        return 1
    control, data = candidates(args.rtl, args.block)
    print(f"mutants: {len(control)} control and {len(data)} datapath lines")
    half = args.count // 2
    have = {"control": 0, "datapath": 0}
    for row in active:
        have[kind_of(row["old"])] += 1
    chosen = []
    for kind, pool, ops, want in (("control", control, CONTROL_OPS, half),
                                  ("datapath", data, DATA_OPS,
                                   args.count - half)):
        want = max(want - have[kind], 0)
        pool = [r for r in pool if (r[0], r[1]) not in taken]
        picked = shuffled(pool, f"{tag}{kind}:{draw}")[:want]
        if len(picked) < want:
            print(f"mutants: only {len(picked)} {kind} lines left")
            return 1
        print(f"mutants: drawing {want} {kind} lines")
        chosen += [(kind, ops, row) for row in picked]

    # Apply one operator to each line, numbering on after every earlier row
    for kind, ops, (file, number, text) in chosen:
        index = len(rows)
        new = None
        for step in range(len(ops)):
            new = ops[(index + step) % len(ops)](text)
            if new and new != text:
                break
        test = pick_test(file, names)
        if not new or not test:
            print(f"mutants: no fault or test for {file}:{number}")
            return 1
        rows.append({"id": f"M{index + 1:02d}", "file": file,
                     "line": str(number), "old": text.strip(),
                     "new": new.strip(), "test": test,
                     "status": "not run"})
        print(f"mutants: M{index + 1:02d} {kind:8s} {file}:{number}")

    write_table(args.table, rows)
    print(f"mutants: wrote {len(rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
