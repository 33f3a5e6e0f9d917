import os
import sys

from pyosys import libyosys as ys

# run by the formal front end's Python interpreter, with its settings in the environment
GOLD = os.environ["MITER_GOLD"]
GATE = os.environ["MITER_GATE"]
TOP = os.environ["MITER_TOP"]
RESET = os.environ.get("MITER_RESET", "rst_n")
RESET_ONLY = set(os.environ.get("MITER_RESET_ONLY", "").split())
OUT = os.environ["MITER_OUT"]

ASYNC_TYPES = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}

design = ys.Design()


def run(command):
    ys.run_pass(command, design)


def read(root, name):
    here = os.getcwd()
    os.chdir(root)
    try:
        run("read_slang -D SYNTHESIS -f rtl/%s.f --top %s" % ("bk_home" if TOP.startswith("bk_home") else "bk_cache",
                                                              TOP))
    finally:
        os.chdir(here)
    run("hierarchy -top %s" % TOP)
    run("proc")
    run("flatten")
    run("memory")
    run("opt_clean")
    run("rename %s %s" % (TOP, name))


def local_name(wire, side):
    name = wire.name.str()
    for prefix in ("\\%s." % side, "$flatten\\%s." % side):
        if name.startswith(prefix):
            return name[len(prefix):]
    return None


def bit_key(bit, side):
    if bit.wire is None:
        return None
    name = local_name(bit.wire, side)
    return None if name is None else (name, bit.offset)


def reset_only(name):
    return name in RESET_ONLY or name.split("[")[0].strip() in RESET_ONLY


def one_bit(signal, position):
    return ys.SigSpec(signal, position, 1)


# both copies, each flattened on its own, side by side with shared inputs
read(GOLD, "gold")
run("design -stash gold")
read(GATE, "gate")
run("design -copy-from gold -as gold gold")
run("miter -equiv -flatten -make_assert gold gate miter")
run("hierarchy -top miter")
miter = design.module(ys.IdString("\\miter"))

# register bits of each copy by their signal name
registers = {"gold": {}, "gate": {}}
gate_cells = []
for cell in list(miter.cells_.values()):
    if not cell.is_builtin_ff():
        continue
    for bit in cell.getPort(ys.IdString("\\Q")).bits():
        for side in registers:
            key = bit_key(bit, side)
            if key is not None:
                registers[side][key] = (bit, cell.type.str())
                if side == "gate" and (not gate_cells or gate_cells[-1] is not cell):
                    gate_cells.append(cell)
unmatched = [key for key in registers["gold"] if key not in registers["gate"]]
unmatched += [key for key in registers["gate"] if key not in registers["gold"]]
if RESET_ONLY and not any(reset_only(key[0]) for key in registers["gate"]):
    sys.exit("miter: no register named %s" % " ".join(sorted(RESET_ONLY)))

# reset holds in the first cycle, and the cycle after a reset is marked
initstate = miter.Initstate(ys.IdString("$miter_initstate"))
not_init = miter.LogicNot(ys.IdString("$miter_not_init"), initstate)
one = ys.SigSpec(ys.Const(1, 1))
reset = miter.wire(ys.IdString("\\in_%s" % RESET))
if reset is None:
    sys.exit("miter: no reset input in_%s" % RESET)
in_reset = miter.LogicNot(ys.IdString("$miter_in_reset"), ys.SigSpec(reset))
miter.addAssume(ys.IdString("$miter_reset_first"),
                miter.LogicOr(ys.IdString("$miter_reset_first_or"), not_init, in_reset), one)
after_reset = miter.addWire(ys.IdString("$miter_after_reset"), 1)
miter.addFf(ys.IdString("$miter_after_reset_ff"), in_reset, ys.SigSpec(after_reset))
settled = miter.LogicAnd(ys.IdString("$miter_settled"), ys.SigSpec(reset),
                         miter.LogicNot(ys.IdString("$miter_not_after_reset"), ys.SigSpec(after_reset)))

# The copy under test reads the reference's registers, and its own registers become shadows that
# are asserted equal to them. This proves by induction that every pair stays equal, and it lets
# the front end merge the logic that the two copies share. A register whose reset value is the
# fault keeps its own value, and it is not compared during reset or in the first cycle after it.
compared = 0
for index, cell in enumerate(gate_cells):
    q = cell.getPort(ys.IdString("\\Q"))
    shadow = miter.addWire(ys.IdString("$miter_shadow_%d" % index), q.size())
    driver = ys.SigSpec()
    always = [ys.SigSpec(), ys.SigSpec()]
    settled_only = [ys.SigSpec(), ys.SigSpec()]
    start = [ys.SigSpec(), ys.SigSpec()]
    for position, bit in enumerate(q.bits()):
        key = bit_key(bit, "gate")
        if key is None or key not in registers["gold"]:
            driver.append(one_bit(shadow, position))
            continue
        gold_bit, kind = registers["gold"][key]
        pair = [one_bit(shadow, position), ys.SigSpec(gold_bit, 1)]
        if kind not in ASYNC_TYPES:
            start[0].append(pair[0])
            start[1].append(pair[1])
        if reset_only(key[0]):
            driver.append(pair[0])
            settled_only[0].append(pair[0])
            settled_only[1].append(pair[1])
        else:
            driver.append(pair[1])
            always[0].append(pair[0])
            always[1].append(pair[1])
    cell.setPort(ys.IdString("\\Q"), ys.SigSpec(shadow))
    miter.connect(q, driver)

    # Both copies start from the same state. Registers with an asynchronous reset are left free,
    # because reset holds in the first cycle.
    if start[0].size():
        same = miter.Eq(ys.IdString("$miter_start_same_%d" % index), start[0], start[1])
        miter.addAssume(ys.IdString("$miter_start_%d" % index),
                        miter.LogicOr(ys.IdString("$miter_start_or_%d" % index), not_init, same), one)
    if always[0].size():
        same = miter.Eq(ys.IdString("$miter_same_%d" % index), always[0], always[1])
        miter.addAssert(ys.IdString("$miter_same_assert_%d" % index), same, one)
        compared += always[0].size()
    if settled_only[0].size():
        same = miter.Eq(ys.IdString("$miter_settled_same_%d" % index), settled_only[0], settled_only[1])
        miter.addAssert(ys.IdString("$miter_settled_assert_%d" % index), same, settled)
        compared += settled_only[0].size()
    print("miter: pair %d %s" % (index, ys.log_signal(q)))
miter.fixup_ports()

print("miter: %d register bits compared, %d unmatched" % (compared, len(unmatched)))
for key in sorted(unmatched)[:20]:
    print("miter: unmatched %s[%d]" % key)
if unmatched:
    sys.exit("miter: the two copies do not have the same registers")
run("check -assert")
run("opt")
run("opt_clean")
run("write_rtlil %s" % OUT)
