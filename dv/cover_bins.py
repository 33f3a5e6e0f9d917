#!/usr/bin/env python3
"""List every covergroup bin of Verilator coverage files with its count summed over the files.

With --plan, a bin that no file hit must be named in that document (as group.coverpoint.bin),
otherwise the script exits 1.
"""
import argparse
import collections
import re
import sys


def records(path):
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for part in key[3:].split("\x01"):
                name, _, value = part.partition("\x02")
                if name:
                    fields[name] = value
            yield fields, int(count)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="+", help="coverage.dat files")
    parser.add_argument("--prefix", default="", help="only covergroups whose name starts with this")
    parser.add_argument("--plan", help="document that must name every bin not hit")
    args = parser.parse_args()

    counts = collections.OrderedDict()
    for path in args.files:
        for fields, count in records(path):
            if fields.get("t") != "covergroup" or fields.get("bin_type") in ("ignore", "illegal"):
                continue
            name = fields.get("h", "")
            if not name.startswith(args.prefix):
                continue
            counts[name] = counts.get(name, 0) + count
    if not counts:
        print("no covergroup bins in the coverage files", file=sys.stderr)
        return 1

    groups = collections.OrderedDict()
    for name in sorted(counts):
        groups.setdefault(name.split(".")[0], []).append(name)
    plan = open(args.plan).read() if args.plan else ""
    missing = []
    total_hit = 0
    for group, names in groups.items():
        hit = sum(1 for name in names if counts[name] > 0)
        total_hit += hit
        print(f"{group}: {hit} of {len(names)} bins hit")
        for name in names:
            mark = "" if counts[name] > 0 else "  not hit"
            if counts[name] == 0 and args.plan and not re.search(re.escape(name) + r"(?![\w\[.])", plan):
                mark += ", not in the plan"
                missing.append(name)
            print(f"  {name:60s} {counts[name]:10d}{mark}")
    print(f"total: {total_hit} of {len(counts)} bins hit")
    if missing:
        print(f"{len(missing)} bins neither hit nor listed in {args.plan}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
