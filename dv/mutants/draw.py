#!/usr/bin/env python3
# Draws the one-line RTL faults of dv/mutants/mutants.tsv from the unit files.
import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = "suir-gt mutants draw 1"
PER_CLASS = 15

# Packages, the behavioural SRAM and the pin-only top carry no unit logic.
SKIPPED_FILES = {"sgt_pkg.sv", "sgt_record_pkg.sv", "sgt_sram_model.sv", "sgt_central.sv"}

# FILE TO UNIT AND BENCH
UNIT_OF_FILE = {
    "sgt_crc32": "sgt_link_rx",
    "sgt_skew_fifo_gaps": "sgt_skew_fifo",
    "sgt_merge_window": "sgt_merge",
    "sgt_merge_pins": "sgt_merge",
    "sgt_coinc_compare": "sgt_coinc",
    "sgt_stats_sources": "sgt_stats",
    "sgt_stats_conditions": "sgt_stats",
    "sgt_stats_specials": "sgt_stats",
    "sgt_sched_pending": "sgt_sched",
    "sgt_rst_sync": "sgt_core",
    "sgt_sync": "sgt_core",
}
BENCH_OF_UNIT = {
    "sgt_link_rx": "frontend",
    "sgt_skew_fifo": "frontend",
    "sgt_horizon": "decision",
    "sgt_merge": "decision",
    "sgt_coinc": "decision",
    "sgt_cond": "decision",
}
DEFAULT_TEST = {
    "frontend": "clean_random",
    "decision": "random",
    "top": "-",
}

# OPERATORS
# Tried in this order, and the first one found is applied at its leftmost place on the line.
OPERATORS = [
    ("==", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("!=", re.compile(r"!=(?!=)"), "=="),
    ("<", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("<=", None, "<"),
    (">", re.compile(r"(?<![-=<>])>(?![>=])"), ">="),
    (">=", re.compile(r"(?<![>])>="), ">"),
    ("&&", re.compile(r"&&"), "||"),
    ("||", re.compile(r"\|\|"), "&&"),
    ("+ 1", re.compile(r"\+\s*1'b1(?![\w'])|\+\s*1(?![\w')\]])"), None),
    ("~/!", re.compile(r"(?<!\^)~(?!\^)|!(?!=)"), ""),
    ("1'b1", re.compile(r"(?<![\w'])1'b1(?!\w)"), "1'b0"),
    ("1'b0", re.compile(r"(?<![\w'])1'b0(?!\w)"), "1'b1"),
]

COMPARE_LE = re.compile(r"(?<![<])<=")
CASE_LABEL = re.compile(r"^(default|[\w']+(\s*,\s*[\w']+)*)\s*:(?!:)")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|input|output|inout"
    r"|import|struct|enum|function|endfunction|task|endtask|module|endmodule|package|endpackage"
    r"|generate|endgenerate|for|bind)\b"
    r"|^[A-Za-z_]\w*_[te]\b\s*(\[[^\]]*\]\s*)*[A-Za-z_]"
)
INSTANCE_PORT = re.compile(r"^\.\w+\s*\(")
GENERATE_LABEL = re.compile(r"\bbegin\s*:\s*g_\w+\s*$")
CHECK_TEXT = re.compile(r"\$(error|fatal|warning|info|display)|\b(assert|assume|cover)\b")

# Control words, matched against the parts of every identifier split at underscores and dots.
CONTROL_WORDS = {
    "valid", "ready", "enable", "state", "ptr", "pointer", "count", "full", "empty", "pop",
    "push", "commit", "abort", "late", "load", "write", "fail", "fire", "hold", "grant", "req",
    "seq", "level", "head", "tail", "read",
}
CONDITION = re.compile(r"\b(if|case)\b")
LOGICAL = re.compile(r"&&|\|\||!(?!=)")
FLAG_SET = re.compile(r"=\s*1'b[01]\s*;")


def unit_of(stem):
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    for parent in ("sgt_record", "sgt_skew_fifo", "sgt_merge", "sgt_sched"):
        if stem.startswith(parent + "_"):
            return parent
    return stem


def line_class(code):
    # Conditions, logical terms, flag sets and clears and named control signals are control.
    if CONDITION.search(code) or LOGICAL.search(code) or FLAG_SET.search(code):
        return "control"
    for name in re.findall(r"[A-Za-z_][\w.]*", code):
        parts = re.split(r"[_.]", name.lower())
        if CONTROL_WORDS.intersection(parts):
            return "control"
    return "data"


def is_lvalue(text):
    # The first <= of a statement is the assignment when everything before it is a target.
    text = CASE_LABEL.sub("", text.strip()).strip()
    while True:
        inner = re.sub(r"\[[^\[\]]*\]", "", text)
        if inner == text:
            break
        text = inner
    return bool(re.fullmatch(r"[A-Za-z_][\w.]*|\{[^{}]*\}", text.strip()))


def mutate(code):
    for name, pattern, replacement in OPERATORS:
        if name == "<=":
            matches = list(COMPARE_LE.finditer(code))
            if matches and is_lvalue(code[: matches[0].start()]):
                matches = matches[1:]
            if not matches:
                continue
            return name, matches[0].start(), matches[0].end(), "<"
        match = pattern.search(code)
        if not match:
            continue
        if name == "+ 1":
            replacement = match.group(0).replace("+", "-", 1)
        return name, match.start(), match.end(), replacement
    return None, 0, 0, None


def candidates(path):
    stem = os.path.basename(path)[:-3]
    result = []
    in_block_comment = False
    in_header = False
    conditional_depth = 0
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, start=1):
        code = raw
        if in_block_comment:
            end = code.find("*/")
            if end < 0:
                continue
            code = code[end + 2:]
            in_block_comment = False
        while "/*" in code:
            start = code.find("/*")
            end = code.find("*/", start + 2)
            if end < 0:
                code = code[:start]
                in_block_comment = True
                break
            code = code[:start] + code[end + 2:]
        comment = code.find("//")
        if comment >= 0:
            code = code[:comment]
        text = code.strip()

        # Code under a preprocessor condition is not in the simulated build.
        if re.match(r"`(ifdef|ifndef)\b", text):
            conditional_depth += 1
            continue
        if re.match(r"`endif\b", text):
            conditional_depth -= 1
            continue
        if conditional_depth > 0 or text.startswith("`"):
            continue

        if re.match(r"module\b", text):
            in_header = True
        if in_header:
            if re.match(r"\);", text):
                in_header = False
            continue
        if not text or DECLARATION.match(text) or INSTANCE_PORT.match(text):
            continue
        if GENERATE_LABEL.search(text):
            continue
        if "rst_n" in text or CHECK_TEXT.search(text):
            continue
        if "\t" in raw:
            sys.exit(f"{path}:{number}: tab in line, the table cannot hold it")

        # A line whose code does not start it (a block comment in front) is left out.
        operator, start, end, replacement = mutate(code)
        if operator is None or not raw.startswith(code):
            continue
        old = raw.strip()
        new = (raw[:start] + replacement + raw[end:]).strip()
        result.append({
            "unit": unit_of(stem),
            "file": "rtl/" + os.path.basename(path),
            "line": number,
            "class": line_class(code),
            "operator": operator,
            "old": old,
            "new": new,
        })
    return result


def random_source(path, seed, size=1 << 16):
    # SHA-256 in counter mode, so that shuf draws the same lines on any host.
    with open(path, "wb") as handle:
        block = 0
        while block * 32 < size:
            handle.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
            block += 1


def shuffle_pick(keys, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--out", default=TABLE)
    parser.add_argument("--add", nargs=2, metavar=("CLASS", "COUNT"),
                        help="append COUNT new rows of CLASS to the existing table")
    parser.add_argument("--files", nargs="+", metavar="NAME",
                        help="with --add, draw only from these rtl/ files (a new unit's share)")
    args = parser.parse_args()

    rtl = os.path.join(ROOT, "rtl")
    pool = []
    for name in sorted(os.listdir(rtl)):
        if name.startswith("sgt_") and name.endswith(".sv") and name not in SKIPPED_FILES:
            pool.extend(candidates(os.path.join(rtl, name)))

    if args.list:
        for row in pool:
            print(f"{row['class']}\t{row['file']}:{row['line']}\t{row['operator']}\t{row['old']}"
                  f"\t{row['new']}")
        return

    build = os.path.join(ROOT, "build", "mutants")
    os.makedirs(build, exist_ok=True)
    source = os.path.join(build, "random_source.bin")
    by_key = {f"{row['file']}:{row['line']}": row for row in pool}

    # The table is drawn once. Later draws add rows and never replace it.
    if args.add:
        if not os.path.exists(args.out):
            sys.exit(f"{args.out} does not exist")
        with open(args.out) as handle:
            rows = [line.split("\t") for line in handle.read().split("\n")[2:] if line]
        taken = {row[5] for row in rows}
        # Rows leave when their line is gone, so new ids follow the largest id, never the row count.
        first = max(int(row[0][1:]) for row in rows) + 1
        random_source(source, f"{SEED}/add {first}" + (f" {' '.join(sorted(args.files))}" if args.files else ""))
        kind, count = args.add[0], int(args.add[1])
        keys = [key for key, row in by_key.items() if row["class"] == kind and row["old"] not in taken and
                (not args.files or os.path.basename(row["file"]) in args.files)]
        drawn = [by_key[key] for key in shuffle_pick(keys, count, source)]
        mode = "a"
    else:
        if os.path.exists(args.out):
            sys.exit(f"{args.out} exists, the draw is not repeated")
        random_source(source, SEED)
        drawn = []
        for kind in ("control", "data"):
            keys = [key for key, row in by_key.items() if row["class"] == kind]
            print(f"{kind}: {len(keys)} candidate lines")
            if len(keys) < PER_CLASS:
                sys.exit(f"only {len(keys)} {kind} lines")
            drawn.extend(by_key[key] for key in shuffle_pick(keys, PER_CLASS, source))
        first = 1
        mode = "w"

    with open(args.out, mode) as handle:
        if mode == "w":
            handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of the "
                         "RTL, never in the product, to show that the named test catches it.\n")
            handle.write("id\tunit\tfile\tline\tclass\told\tnew\tbench\ttest\tstatus\n")
        for index, row in enumerate(drawn, start=first):
            bench = BENCH_OF_UNIT.get(row["unit"], "top")
            handle.write(f"m{index:02d}\t{row['unit']}\t{row['file']}\t{row['line']}\t{row['class']}"
                         f"\t{row['old']}\t{row['new']}\t{bench}\t{DEFAULT_TEST[bench]}\tpending\n")
    print(f"wrote {len(drawn)} rows to {args.out}")


if __name__ == "__main__":
    main()
