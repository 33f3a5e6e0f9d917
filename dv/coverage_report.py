#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

# units of rtl/ by file name; every design file must fall in exactly one
UNITS = [
    ("port", r"bk_port\w*"),
    ("tag", r"bk_tag\w*"),
    ("data", r"bk_data\w*"),
    ("mshr", r"bk_mshr\w*"),
    ("host", r"bk_host\w*"),
    ("mem", r"bk_mem\w*"),
    ("evict", r"bk_evict\w*"),
    ("maint and regs", r"bk_(maint|regs)\w*"),
    ("primitives", r"bk_(fifo|rr_arb|ram_sp|ram_2p|rst_sync)"),
    ("top and package", r"bk_(cache|pkg)"),
    ("macro models", r"fake(ram|regfile)\w*"),
    ("home", r"bk_home\w*"),
]
GOAL = 90.0
# simulation models of the library's memories, reported but not held to the goal
NO_GOAL = {"macro models"}
# wiring and package functions, which may carry no line or branch points at all
MAY_BE_EMPTY = {"top and package", "macro models"}

DATA_RECORD = re.compile(r"^C '(.*)' (\d+)$")
# keys and values of a point are separated by the control characters 0x01 and 0x02
DATA_FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
INFO_RECORD = re.compile(r"^(TN|SF|DA|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):(.*)$|^end_of_record$")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    matches = [unit for unit, pattern in UNITS if re.fullmatch(pattern, name)]
    return matches[0] if len(matches) == 1 else None


def in_design(path, design_root):
    return os.path.realpath(path).startswith(design_root + os.sep)


def outside(path):
    # the benches, the wrapper Verilator writes around a hierarchical block (V<name>/<name>.sv), and
    # Verilator's own std package, which the benches' classes pull in
    return ("/dv/" in os.path.realpath(path) or re.search(r"(^|/)V(\w+)/\2\.sv$", path) is not None
            or re.search(r"/include/verilated_std\.sv$", path) is not None)


def read_lines(path, design_root, problems):
    # source lines as verilator_coverage counts them: a line is hit when any point on it is
    lines = collections.Counter()
    source = None
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            match = INFO_RECORD.match(text)
            if not match:
                problems.append("%s:%d: unparsed line: %s" % (path, number, text[:120]))
                continue
            tag, value = match.group(1), match.group(2)
            if tag == "SF":
                source = value
            elif tag == "DA":
                fields = value.split(",")
                if source is None or len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                    problems.append("%s:%d: unparsed line: %s" % (path, number, text[:120]))
                    continue
                if in_design(source, design_root):
                    key = (os.path.realpath(source), int(fields[0]))
                    lines[key] = max(lines[key], int(fields[1]))
                elif not outside(source):
                    problems.append("%s:%d: line outside the design and the benches: %s" %
                                    (path, number, source))
            elif tag is None:
                source = None
    return lines


def read_branches(path, design_root, problems):
    # one key per source branch, summed over instances and parameter sets
    branches = collections.Counter()
    functional = collections.Counter()
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = DATA_RECORD.match(text)
            if not match:
                problems.append("%s:%d: unparsed line: %s" % (path, number, text[:120]))
                continue
            fields = dict(DATA_FIELD.findall(match.group(1)))
            count = int(match.group(2))
            page = fields.get("page", "")
            if page.startswith(("v_user", "v_covergroup")):
                functional[(page, fields.get("o", ""), fields.get("h", ""))] += count
                continue
            kind = page.split("/")[0]
            if kind not in ("v_line", "v_branch") or "f" not in fields or "l" not in fields:
                problems.append("%s:%d: point of unknown kind: %s" % (path, number, page or text[:120]))
                continue
            if not in_design(fields["f"], design_root):
                if not outside(fields["f"]):
                    problems.append("%s:%d: point outside the design and the benches: %s" %
                                    (path, number, fields["f"]))
                continue
            # if and else arms, both arms of a conditional operator, and the items of a case
            if kind == "v_branch" or fields.get("o") == "case":
                key = (os.path.realpath(fields["f"]), int(fields["l"]), fields.get("n", ""),
                       fields.get("o", ""), fields.get("S", ""))
                branches[key] += count
    return branches, functional


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl", help="design folder")
    parser.add_argument("--holes", help="file for the uncovered lines and branches")
    parser.add_argument("info", help="line coverage written by verilator_coverage --write-info")
    parser.add_argument("data", help="coverage data merged by verilator_coverage --write")
    args = parser.parse_args()
    design_root = os.path.realpath(args.rtl)

    for path in (args.info, args.data):
        if not os.path.exists(path):
            print("coverage: %s is missing" % path, file=sys.stderr)
            return 1
    problems = []
    lines = read_lines(args.info, design_root, problems)
    branches, functional = read_branches(args.data, design_root, problems)
    for problem in problems:
        print("coverage: " + problem, file=sys.stderr)
    if problems:
        return 1

    # hit and total lines, hit and total branches
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(list)
    for offset, points in ((0, lines), (2, branches)):
        for key, count in sorted(points.items()):
            source, line = key[0], key[1]
            unit = unit_of(source)
            if unit is None:
                print("coverage: %s belongs to no unit" % source, file=sys.stderr)
                return 1
            totals[unit][offset + 1] += 1
            if count > 0:
                totals[unit][offset] += 1
            elif offset == 0:
                holes[unit].append("%s:%d line" % (os.path.relpath(source), line))
            else:
                holes[unit].append("%s:%d:%s branch %s" % (os.path.relpath(source), line, key[2], key[3]))

    print("%-16s %20s %20s" % ("unit", "line", "branch"))
    under = []
    for unit, _ in UNITS:
        line_hit, line_all, branch_hit, branch_all = totals[unit]
        if line_all == 0:
            print("%-16s %20s %20s" % (unit, "no points", "no points"))
            if unit not in MAY_BE_EMPTY:
                under.append(unit)
            continue
        line_pct = 100.0 * line_hit / line_all
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        print("%-16s %6.1f %% %5d/%-5d %6.1f %% %5d/%-5d" % (unit, line_pct, line_hit, line_all,
                                                          branch_pct, branch_hit, branch_all))
        if unit not in NO_GOAL and (line_pct < GOAL or branch_pct < GOAL):
            under.append(unit)
    if functional:
        hit = sum(1 for count in functional.values() if count > 0)
        print("functional points: %d of %d hit" % (hit, len(functional)))
    if under:
        print("under the %.0f %% goal: %s" % (GOAL, ", ".join(under)))

    if args.holes:
        with open(args.holes, "w") as handle:
            for unit, _ in UNITS:
                for hole in holes.get(unit, []):
                    handle.write("%s\t%s\n" % (unit, hole))
    return 1 if under else 0


if __name__ == "__main__":
    sys.exit(main())
