#!/usr/bin/env python3
"""Applies the exclusion list to Verilator's lcov trace and checks the listed cover points."""
import argparse
import collections
import os
import re
import sys


# EXCLUSIONS
# A row is: file, line or first-last, what (lines, branch=<arm> or all), source text of the first
# line, reason. A row whose text moved is found again when the text is unique in the file.
def read_exclusions(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 5 or not fields[4].strip():
                rows.append((number, None, "needs five tab-separated fields with a reason"))
                continue
            rows.append((number, fields, None))
    return rows


def place(fields, root):
    file, span, what, anchor, _ = fields
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
    if not match:
        return None, "line field is not N or N-M"
    first = int(match.group(1))
    last = int(match.group(2) or first)
    try:
        with open(os.path.join(root, file)) as handle:
            lines = handle.read().split("\n")
    except OSError:
        return None, "no such file"
    if first > len(lines) or lines[first - 1].strip() != anchor.strip():
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == anchor.strip()]
        if len(found) != 1:
            return None, "source text not at line %d and not unique in the file" % first
        last += found[0] - first
        first = found[0]
    if what not in ("lines", "all") and not what.startswith("branch="):
        return None, "what is not lines, all or branch=<arm>"
    return (file, first, last, what), None


def excluded(entry, file, line, arm):
    where, first, last, what = entry
    if where != file or not first <= line <= last:
        return False
    if arm is None:
        return what in ("lines", "all")
    return what == "all" or what == "branch=" + arm


def exclude(args):
    status = 0
    entries = []
    for number, fields, error in read_exclusions(args.exclusions):
        if error is None:
            entry, error = place(fields, args.root)
        if error is not None:
            print("  bad exclusion at %s:%d: %s" % (args.exclusions, number, error))
            status = 1
            continue
        entries.append((entry, fields[4]))
    used = collections.Counter()
    keep = False
    output = []
    file = None
    with open(args.info) as handle:
        for text in handle:
            if text.startswith("SF:"):
                file = os.path.relpath(os.path.join(args.root, text[3:].strip()), args.root)
                keep = re.fullmatch(args.keep, file) is not None
                if keep:
                    output.append("SF:%s\n" % file)
                continue
            if not keep:
                continue
            # Totals are left out so that lcov counts the remaining records itself.
            if text.startswith(("LF:", "LH:", "BRF:", "BRH:")):
                continue
            drop = False
            if text.startswith("DA:"):
                line = int(text[3:].split(",")[0])
                for index, (entry, _) in enumerate(entries):
                    if excluded(entry, file, line, None):
                        used[index] += 1
                        drop = True
            elif text.startswith("BRDA:"):
                parts = text[5:].strip().split(",")
                for index, (entry, _) in enumerate(entries):
                    if excluded(entry, file, int(parts[0]), parts[2]):
                        used[index] += 1
                        drop = True
            if not drop:
                output.append(text)
    with open(args.output, "w") as handle:
        handle.writelines(output)
    for index, (entry, reason) in enumerate(entries):
        where, first, last, what = entry
        span = str(first) if first == last else "%d-%d" % (first, last)
        if used[index] == 0:
            print("  bad exclusion %s:%s %s: matches no coverage point" % (where, span, what))
            status = 1
        else:
            print("  excluded %s:%s %s, %d points: %s" % (where, span, what, used[index], reason))
    return status


# SOURCE POINTS
# Verilator keeps one point per instance and per specialized module copy. The hierarchy and the copy
# suffix are dropped, so that verilator_coverage sums the instances of one source point.
def source(args):
    with open(args.data) as handle, open(args.output, "w") as output:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.strip())
            if not match:
                output.write(text)
                continue
            items = []
            for item in match.group(1).split("\x01"):
                if item.startswith("h\x02"):
                    continue
                if item.startswith("page\x02"):
                    item = re.sub(r"__[A-Za-z]+\d+$", "", item)
                items.append(item)
            output.write("C '%s' %s\n" % ("\x01".join(items), match.group(2)))
    return 0


# UNCOVERED BLOCKS
# Runs of unexecuted lines per file, longest first, and if arms never taken.
def uncovered(args):
    runs = []
    arms = []
    file = None
    previous = None
    with open(args.info) as handle:
        for text in handle:
            if text.startswith("SF:"):
                file = text[3:].strip()
                previous = None
            elif text.startswith("DA:"):
                line, count = (int(value) for value in text[3:].split(",")[:2])
                if count == 0:
                    if previous is not None and runs and runs[-1][0] == file and runs[-1][2] == previous:
                        runs[-1][2] = line
                        runs[-1][3] += 1
                    else:
                        runs.append([file, line, line, 1])
                    previous = line
                else:
                    previous = None
            elif text.startswith("BRDA:"):
                parts = text[5:].strip().split(",")
                if parts[3] in ("0", "-"):
                    arms.append((file, int(parts[0]), parts[2]))
    runs.sort(key=lambda run: (-run[3], run[0], run[1]))
    with open(args.output, "w") as handle:
        handle.write("unexecuted lines, longest runs first\n")
        for file, first, last, count in runs:
            handle.write("  %s:%d-%d (%d lines)\n" % (file, first, last, count))
        handle.write("branch arms never taken\n")
        for file, line, arm in arms:
            handle.write("  %s:%d %s\n" % (file, line, arm))
    print("largest unexecuted blocks:")
    for file, first, last, count in runs[: args.top]:
        print("  %s:%d-%d (%d lines)" % (file, first, last, count))
    return 0


# COVER POINTS
# Each point of the list must be hit in at least one instance of its checker, and every cover property
# in the data must be on the list, so that a new one cannot go unchecked.
def points(args):
    counts = collections.Counter()
    with open(args.data) as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.strip())
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") != "user":
                continue
            counts[(os.path.basename(fields.get("f", "")), fields.get("o", ""))] += int(match.group(2))
    listed = []
    bad = []
    with open(args.points) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 2 or (fields[0], fields[1]) in listed:
                bad.append("%s:%d" % (args.points, number))
                continue
            listed.append((fields[0], fields[1]))
    missed = []
    for checker, name in listed:
        count = counts.get((checker + ".sv", name))
        print("  %-28s %-38s %s" % (checker, name, "not built" if count is None else count))
        if not count:
            missed.append(name)
    known = set((checker + ".sv", name) for checker, name in listed)
    unlisted = sorted(key for key in counts if key not in known)
    for file, name in unlisted:
        print("  %-28s %-38s %d, not listed" % (os.path.splitext(file)[0], name, counts[(file, name)]))
    if missed or unlisted or bad:
        problems = []
        if missed:
            problems.append("never hit: " + " ".join(missed))
        if unlisted:
            problems.append("not listed: " + " ".join("%s.%s" % (os.path.splitext(file)[0], name)
                                                      for file, name in unlisted))
        if bad:
            problems.append("bad lines: " + " ".join(bad))
        print("FAIL coverage cover points: %d of %d hit, %s"
              % (len(listed) - len(missed), len(listed), ", ".join(problems)))
        return 1
    print("PASS coverage cover points: %d of %d hit" % (len(listed), len(listed)))
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("exclude")
    command.add_argument("--info", required=True)
    command.add_argument("--exclusions", required=True)
    command.add_argument("--output", required=True)
    command.add_argument("--keep", default=r"rtl/[^/]+\.sv")
    command.add_argument("--root", default=".")
    command = commands.add_parser("source")
    command.add_argument("--data", required=True)
    command.add_argument("--output", required=True)
    command = commands.add_parser("uncovered")
    command.add_argument("--info", required=True)
    command.add_argument("--output", required=True)
    command.add_argument("--top", type=int, default=15)
    command = commands.add_parser("points")
    command.add_argument("--data", required=True)
    command.add_argument("--points", required=True)
    args = parser.parse_args()
    return {"exclude": exclude, "source": source, "uncovered": uncovered, "points": points}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
