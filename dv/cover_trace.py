#!/usr/bin/env python3
"""Count the covergroup bins of the top-level bench from logs of runs with +cover_trace.

The default simulator keeps no coverage database, so the bench prints every sample and this
script maps each printed sample to the bins of dv/tb/bk_tb_cover.sv. Every bin is listed with
its count and the tests that hit it most; with --plan, a bin that no log hit must be named in
that document, otherwise the script exits 1.
"""
import argparse
import collections
import os
import re
import sys

STATES = "isem"
CAUSES = {"COV_CAUSE_GRANT": "grant", "COV_CAUSE_MEM_FILL": "mem_fill", "COV_CAUSE_STORE": "store",
          "COV_CAUSE_SNOOP": "snoop", "COV_CAUSE_WRITEBACK": "writeback", "COV_CAUSE_MEM_WRITE": "mem_write",
          "COV_CAUSE_DROP": "drop"}
MOVES = ["grant_i_s", "grant_i_e", "grant_s_e", "mem_fill_i_e", "store_e_m", "snoop_m_s", "snoop_e_s",
         "snoop_m_i", "snoop_e_i", "snoop_s_i", "writeback_m_i", "mem_write_m_i", "drop_s_i", "drop_e_i"]
WHERE = ["tags_m", "tags_e", "tags_s", "absent", "mshr", "upgrade", "victim", "victim_captured", "tracker",
         "device"]
RACES = {"COV_RACE_UPGRADE_INV": "upgrade_invalidated", "COV_RACE_PENDING_RD_SHARED": "pending_rd_shared",
         "COV_RACE_PENDING_RD_OWN": "pending_rd_own", "COV_RACE_VICTIM_BEFORE_CAPTURE": "victim_before_capture",
         "COV_RACE_VICTIM_CAPTURED": "victim_captured", "COV_RACE_WRITEBACK_SENT": "writeback_sent",
         "COV_RACE_OTHER_SECTOR_UPGRADE": "other_sector_upgrade", "COV_RACE_DEVICE_LINE": "device_line"}
ONE_KIND = ("upgrade_invalidated", "other_sector_upgrade")
OPS = ["read", "write", "add_fp32", "add_int32"]
CODES = ["grant_idle", "grant_sector", "wb_ack", "flit_count", "snp_device", "grant_status", "axi_read",
         "axi_write", "flip_busy", "axi_id"]
KINDS = {"BK_SNP_INV": "invalidate", "BK_SNP_SHARED": "shared"}


def all_bins():
    bins = []
    bins += [f"cg_cov_state.cp_agent.agent[{a}]" for a in range(2)]
    bins += [f"cg_cov_state.cp_move.{m}" for m in MOVES]
    bins += [f"cg_cov_state.x_agent_move.agent[{a}]_x_{m}" for a in range(2) for m in MOVES]
    bins += [f"cg_cov_snoop.cp_kind.{k}" for k in KINDS.values()]
    bins += [f"cg_cov_snoop.cp_where.{w}" for w in WHERE]
    bins += [f"cg_cov_snoop.x_kind_where.{k}_x_{w}" for k in KINDS.values() for w in WHERE]
    for race in RACES.values():
        if race in ONE_KIND:
            bins.append(f"cg_cov_race.cp_race.{race}")
        else:
            bins += [f"cg_cov_race.cp_race.{race}_{k}" for k in KINDS.values()]
    bins += [f"cg_cov_flip.cp_dir.{d}" for d in ("to_host", "to_device")]
    bins += [f"cg_cov_flip.cp_{p}.{o}" for p in ("misses", "wbs") for o in ("none", "outstanding")]
    bins += [f"cg_cov_flip.x_dir_{p}.{d}_x_{o}" for p in ("misses", "wbs") for d in ("to_host", "to_device")
             for o in ("none", "outstanding")]
    bins += [f"cg_cov_axi_err.cp_axi_err.{c}_{r}" for c in ("read", "write") for r in ("slverr", "decerr")]
    bins += [f"cg_cov_err_code.cp_code.{c}" for c in CODES]
    bins += [f"cg_cov_access.cp_op_outcome.{o}_{r}" for o in OPS for r in ("hit", "miss", "upgrade")
             if (o, r) != ("read", "upgrade")]
    bins += [f"cg_cov_miss_bias.cp_op.{o}" for o in OPS]
    bins += [f"cg_cov_miss_bias.cp_bias.{b}" for b in ("host", "device")]
    bins += [f"cg_cov_miss_bias.x_op_bias.{o}_x_{b}" for o in OPS for b in ("host", "device")]
    bins += [f"cg_cov_mshr_full.cp_{p}_replaying.ports[{n}]" for p in ("full", "no_entry") for n in range(5)]
    return bins


def samples(words):
    kind = words[0]
    if kind == "state":
        before, after = (int(x) for x in words[4].split(">"))
        move = f"{CAUSES[words[3]]}_{STATES[before]}_{STATES[after]}"
        return [f"cg_cov_state.cp_agent.agent[{words[2]}]", f"cg_cov_state.cp_move.{move}",
                f"cg_cov_state.x_agent_move.agent[{words[2]}]_x_{move}"]
    if kind == "snoop":
        snoop, where = KINDS[words[3]], words[4][4:].lower()
        return [f"cg_cov_snoop.cp_kind.{snoop}", f"cg_cov_snoop.cp_where.{where}",
                f"cg_cov_snoop.x_kind_where.{snoop}_x_{where}"]
    if kind == "race":
        race = RACES[words[4]]
        return [f"cg_cov_race.cp_race.{race}" if race in ONE_KIND else
                f"cg_cov_race.cp_race.{race}_{KINDS[words[3]]}"]
    if kind == "access":
        op = OPS[int(words[2])]
        found = [f"cg_cov_access.cp_op_outcome.{op}_{words[3]}"]
        if words[3] == "miss":
            bias = "device" if words[5] == "1" else "host"
            found += [f"cg_cov_miss_bias.cp_op.{op}", f"cg_cov_miss_bias.cp_bias.{bias}",
                      f"cg_cov_miss_bias.x_op_bias.{op}_x_{bias}"]
        return found
    if kind == "flip":
        direction = "to_device" if words[4] == "1" else "to_host"
        misses = "outstanding" if words[6] == "1" else "none"
        wbs = "outstanding" if words[8] == "1" else "none"
        return [f"cg_cov_flip.cp_dir.{direction}", f"cg_cov_flip.cp_misses.{misses}", f"cg_cov_flip.cp_wbs.{wbs}",
                f"cg_cov_flip.x_dir_misses.{direction}_x_{misses}", f"cg_cov_flip.x_dir_wbs.{direction}_x_{wbs}"]
    if kind == "axi":
        return [f"cg_cov_axi_err.cp_axi_err.{words[3]}_{'slverr' if words[5] == '2' else 'decerr'}"]
    if kind == "status":
        return [f"cg_cov_err_code.cp_code.{CODES[int(words[4]) - 1]}"]
    if kind == "mshr":
        found = []
        if words[4] == "1":
            found.append(f"cg_cov_mshr_full.cp_full_replaying.ports[{words[9]}]")
        if words[7] == "1":
            found.append(f"cg_cov_mshr_full.cp_no_entry_replaying.ports[{words[9]}]")
        return found
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("logs", nargs="+", help="run logs, one per test, named after the test or in its folder")
    parser.add_argument("--plan", help="document that must name every bin not hit")
    args = parser.parse_args()

    bins = all_bins()
    known = set(bins)
    hits = collections.defaultdict(collections.Counter)
    for path in args.logs:
        test = os.path.splitext(os.path.basename(path))[0]
        if test == "run":
            test = os.path.basename(os.path.dirname(os.path.abspath(path)))
        with open(path, errors="replace") as handle:
            for line in handle:
                match = re.search(r"\] cover (.*)", line)
                if match:
                    for name in samples(match.group(1).split()):
                        if name in known:
                            hits[name][test] += 1

    plan = open(args.plan).read() if args.plan else ""
    missing = []
    groups = collections.OrderedDict()
    for name in bins:
        groups.setdefault(name.split(".")[0], []).append(name)
    total_hit = 0
    for group, names in groups.items():
        hit = sum(1 for name in names if hits[name])
        total_hit += hit
        print(f"{group}: {hit} of {len(names)} bins hit")
        for name in names:
            count = sum(hits[name].values())
            tests = " ".join(test for test, _ in hits[name].most_common(3))
            mark = tests if count else "not hit"
            if not count and args.plan and not re.search(re.escape(name) + r"\b", plan):
                mark += ", not in the plan"
                missing.append(name)
            print(f"  {name:58s} {count:9d}  {mark}")
    print(f"total: {total_hit} of {len(bins)} bins hit")
    if missing:
        print(f"{len(missing)} bins neither hit nor listed in {args.plan}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
