#!/usr/bin/env python3
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "balikesir-acc mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test"]
HEADER = ("# Deliberate test bugs: run.py applies each row to a copy of rtl/ in the build folder, "
          "never to the design itself.\n")

# fault operators, tried in this order
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<-])<(?![<=])", "<="),
    (r"(?<![<])<=", "<"),
    (r"(?<![>\-=|])>(?![>=])", ">="),
    (r"(?<![>])>=", ">"),
    (r"(?<!\+)\+(?![+=:])", "-"),
    (r"(?<!-)-(?![-=:>])", "+"),
    (r"(?<![&~])&(?![&=])", "|"),
    (r"(?<![|~])\|(?![|=\-])", "&"),
    (r"(?<![~])\^(?![~=])", "&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
]

# control signals by name part
CONTROL_NAME = re.compile(
    r"(^|_)(valid|vld|ready|rdy|state|grant|gnt|pending|pend|count|cnt|pointer|ptr|head|tail|level|"
    r"enable|en|ce|we|re|full|empty|busy|credit|credits|push|pop|take|fire|stall)(_|$)")

LVALUE = r"[A-Za-z_]\w*(\.[A-Za-z_]\w*)*"
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|import|"
    r"function|endfunction|task|automatic|module|endmodule|[A-Za-z_]\w*_[te]\b)")


def unit_of(name):
    if name.startswith("bk_home"):
        for prefix, unit in (("bk_home_in", "home_in"), ("bk_home_dir", "home_dir"), ("bk_home_sf", "home_dir"),
                             ("bk_home_tt", "home_tt"), ("bk_home_snp", "home_tt"), ("bk_home_mem", "home_mem"),
                             ("bk_home_rsp", "home_rsp"), ("bk_home_db", "home_rsp"),
                             ("bk_home_regs", "home_regs")):
            if name == prefix or name.startswith(prefix + "_"):
                return unit
        return None
    if name.startswith("bk_port") or name == "bk_data_sched":
        return "port"
    if name.startswith("bk_tag") or name == "bk_evict_plru":
        return "tag"
    if name.startswith("bk_ram_") or name in ("bk_fifo", "bk_rr_arb", "bk_rst_sync"):
        return "prims"
    for unit in ("data", "evict", "mshr", "host", "mem", "regs"):
        if name == "bk_" + unit or name.startswith("bk_" + unit + "_"):
            return unit
    return None


# unit tests in order of preference, then a top-level test
UNIT_TESTS = {"port": ["port"], "tag": ["tag_pipe"], "data": ["data"], "evict": ["evict"], "mshr": ["mshr"],
              "host": ["host"], "mem": ["mem"], "regs": ["regs"], "home_in": ["home_edge"],
              "home_dir": ["home_dir"], "home_tt": ["home_tt"], "home_mem": ["home_edge"],
              "home_rsp": ["home_edge"], "home_regs": ["home_regs"]}
FILE_TESTS = {"bk_ram_sp": "ram_asap7", "bk_ram_2p": "ram_asap7", "bk_fifo": "fifo", "bk_rr_arb": "rr_arb",
              "bk_rst_sync": "rst_sync", "bk_data_lane": "fpadd"}
TOP_TEST = {"mem": "hit_miss", "regs": "regs", "mshr": "mshr_full", "host": "sharing", "home_in": "home_basic",
            "home_dir": "home_basic", "home_tt": "home_basic", "home_mem": "home_basic", "home_rsp": "home_basic",
            "home_regs": "home_basic"}


def test_of(unit, name):
    path = "rtl/%s.sv" % name
    for test in [FILE_TESTS.get(name)] + UNIT_TESTS.get(unit, []):
        if not test:
            continue
        test_list = "dv/unit/%s/test.f" % test
        if os.path.exists(test_list) and path in open(test_list).read().split():
            return test
    return TOP_TEST.get(unit, "")


def mask(code):
    # blank strings and part selects so that their text is never mutated
    code = re.sub(r'"[^"]*"', lambda m: " " * len(m.group()), code)
    return re.sub(r"\[[^\[\]]*:[^\[\]]*\]", lambda m: " " * len(m.group()), code)


def split_assignment(code):
    # the span of the assigned name and assignment operator, and the name, or (0, 0, "")
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("=", "!", ">") \
                and code[index + 1:index + 2] != "=":
            end = index - 1 if code[index - 1:index] in ("<", "|", "&", "^", "+", "-") else index
            start = re.match(r"\s*(assign\s+|else\s+)?", code).end()
            condition = re.match(r"(if|always_ff\s*@)\s*\(", code[start:])
            if condition:
                level, start = 1, start + condition.end()
                while start < end and level:
                    level += {"(": 1, ")": -1}.get(code[start], 0)
                    start += 1
            left = code[start:end].strip()
            while re.search(r"\[[^\[\]]*\]", left):
                left = re.sub(r"\s*\[[^\[\]]*\]", "", left)
            if re.fullmatch(LVALUE, left) or re.fullmatch(r"\{[^}]*\}", left):
                return start, index + 1, left.split(".")[-1]
            return 0, 0, ""
    return 0, 0, ""


def candidates(path):
    name = os.path.basename(path)[:-3]
    lines = open(path).read().split("\n")
    found = []
    skip_depth = 0
    in_header = False
    in_typedef = False
    case_depth = 0
    statement_name = ""
    statement_control = False
    previous = ";"
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0].rstrip()
        stripped = code.strip()

        # assertion blocks and headers
        if re.match(r"`ifn?def\b", stripped):
            if skip_depth or stripped == "`ifndef SYNTHESIS":
                skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            if re.match(r"\);", stripped):
                in_header = False
            continue
        if stripped.startswith("typedef"):
            in_typedef = not stripped.endswith(";")
            continue
        if in_typedef:
            in_typedef = not re.match(r"}\s*\w*\s*;", stripped)
            continue
        if not stripped:
            continue

        # statement context
        continuation = not stripped.startswith(".") and re.search(r"([-+&|^!~=<>?:,({]|\bor)$", previous)
        previous = stripped
        if re.match(r"(unique\s+|priority\s+)?case[zx]?\s*\(", stripped):
            case_depth += 1
        if stripped.startswith("endcase"):
            case_depth -= 1
        body = mask(code)
        if continuation:
            start, end, control = 0, 0, statement_control
        elif DECLARATION.match(stripped) or re.match(r"(for\s*\(|assign\s+unused)", stripped) or \
                re.search(r"\bbegin\s*:", stripped) or "rst_n" in stripped:
            statement_name, statement_control = "", False
            continue
        else:
            port = re.match(r"\s*\.(\w+)\s*\(", body)
            if port and not re.search("[a-z]", port.group(1)):
                continue
            if case_depth and not port:
                body = re.sub(r"^(\s*)([\w' ,]+):(?!:)", lambda m: m.group(1) + " " * (len(m.group()) - len(
                    m.group(1))), body)
            condition = bool(re.match(r"\s*(end\s+)?(else\s+)?if\s*\(|\s*(unique\s+|priority\s+)?case", body))
            start, end, statement_name = split_assignment(body)
            if port:
                start, end, statement_name = 0, port.end(), port.group(1)
            control = condition or bool(CONTROL_NAME.search(statement_name))
            statement_control = control
        if stripped.endswith(";"):
            previous = ";"

        # first operator of the list that fits
        region = body[:start] + " " * (end - start) + body[end:]
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, region)
            if match:
                new = code[:match.start()] + replacement + code[match.end():] + text[len(code):]
                found.append({"file": "rtl/%s.sv" % name, "line": str(number), "old": text.strip(),
                              "new": new.strip(), "class": "control" if control else "data"})
                break
    return found


def random_source(seed, folder):
    path = os.path.join(folder, "random_source")
    with open(path, "wb") as handle:
        handle.write(hashlib.shake_256(seed.encode()).digest(1 << 20))
    return path


def shuffle(keys, count, source):
    if not keys or count <= 0:
        return []
    result = subprocess.run(["shuf", "--random-source=" + source, "-n", str(count)],
                            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or fields[0] == "id" or len(fields) < len(COLUMNS):
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="", help="draw only from these units")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    rows = read_table(args.table)
    if rows and not args.append:
        sys.exit("%s already holds %d rows, and a later draw only adds rows (--append)" % (args.table,
                                                                                        len(rows)))

    # candidate lines of the units
    units = set(args.units.split())
    pool = {}
    for path in sorted(glob.glob("rtl/bk_*.sv")):
        name = os.path.basename(path)[:-3]
        unit = unit_of(name)
        if name in ("bk_pkg", "bk_cache", "bk_home_pkg", "bk_home", "bk_home_tt_pkg") or not unit or (units and unit not in units):
            continue
        for candidate in candidates(path):
            candidate["unit"] = unit
            candidate["test"] = test_of(unit, name)
            pool["%s:%s" % (candidate["file"], candidate["line"])] = candidate
    taken = {(row["file"], row["old"]) for row in rows} | {(row["file"], row["line"]) for row in rows}
    pool = {key: c for key, c in pool.items() if (c["file"], c["old"]) not in taken
            and (c["file"], c["line"]) not in taken}
    if args.list:
        for key, c in pool.items():
            print("\t".join([c["class"], c["unit"], key, c["old"], c["new"]]))
        return 0

    # draw; a later draw takes a fresh stream, so it never repeats the first
    with tempfile.TemporaryDirectory() as folder:
        source = random_source("%s/%d" % (args.seed, len(rows)), folder)
        drawn = []
        for kind, count in (("control", args.control), ("data", args.data)):
            keys = [key for key, c in pool.items() if c["class"] == kind]
            if len(keys) < count:
                print("only %d %s lines to draw from" % (len(keys), kind), file=sys.stderr)
            drawn += shuffle(keys, count, source)

    # append only
    number = max([int(row["id"][1:]) for row in rows] + [0])
    new_table = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_table:
            handle.write(HEADER + "\t".join(COLUMNS) + "\n")
        for key in drawn:
            number += 1
            row = dict(pool[key], id="m%02d" % number)
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
            if not row["test"]:
                print("%s has no test for unit %s" % (row["id"], row["unit"]), file=sys.stderr)
    print("%d rows added to %s" % (len(drawn), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
