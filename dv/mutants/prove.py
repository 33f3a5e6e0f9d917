#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table  # noqa: E402
from run import mutate  # noqa: E402

ROOT = os.getcwd()
MITER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "miter.py")

# read_slang takes $onehot only in assertions, so both copies spell it out the same way
ONEHOT = re.compile(r"\$onehot\((\w+)\)")
ONEHOT_TEXT = r"(\1 != '0 && (\1 & (\1 - 1'b1)) == '0)"

SBY = """[options]
mode prove
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_rtlil miter.il
prep -top miter

[files]
miter.il
"""


def read_proofs(path):
    # id, top module, registers whose reset value is the fault, expected result, induction depth
    proofs = []
    for line in open(path):
        fields = line.split("#", 1)[0].split()
        if len(fields) < 5 or fields[0] == "id":
            continue
        proofs.append({"id": fields[0], "top": fields[1], "reset_only": [] if fields[2] == "-" else
                       fields[2].split(","), "expect": fields[3], "depth": int(fields[4])})
    return proofs


def spell_out(folder):
    for name in os.listdir(os.path.join(folder, "rtl")):
        path = os.path.join(folder, "rtl", name)
        if name.endswith(".sv"):
            text = open(path).read()
            spelled = ONEHOT.sub(ONEHOT_TEXT, text)
            if spelled != text:
                with open(path, "w") as handle:
                    handle.write(spelled)


def prove(proof, row, args):
    folder = os.path.join(args.out, proof["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    for copy in (gold, gate):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    if not mutate(gate, row):
        return "error", "%s:%s no longer reads as the old text" % (row["file"], row["line"])
    for copy in (gold, gate):
        spell_out(copy)

    # the miter of the design and its mutated copy
    env = dict(os.environ, MITER_GOLD=gold, MITER_GATE=gate, MITER_TOP=proof["top"],
               MITER_RESET_ONLY=" ".join(proof["reset_only"]), MITER_OUT=os.path.join(folder, "miter.il"))
    with open(os.path.join(folder, "miter.log"), "w") as log:
        code = subprocess.run(["yosys", "-q", "-y", MITER], env=env, cwd=folder, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    if code != 0:
        return "error", "miter not built, see %s" % os.path.relpath(os.path.join(folder, "miter.log"), ROOT)

    # unbounded proof by induction, from reset
    with open(os.path.join(folder, "miter.sby"), "w") as handle:
        handle.write(SBY.format(depth=proof["depth"]))
    log_path = os.path.join(folder, "sby.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "timeout", "no answer after %d s" % args.timeout
    done = re.findall(r"DONE \((\w+), rc=\d+\)", open(log_path).read())
    return (done[-1].lower() if done else "error"), os.path.relpath(log_path, ROOT)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--proofs", default="dv/mutants/proofs.tsv")
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    os.makedirs(args.out, exist_ok=True)
    for name in os.listdir(args.out):
        if name.endswith(".result"):
            os.remove(os.path.join(args.out, name))

    rows = {row["id"]: row for row in read_table(args.table)}
    proofs = read_proofs(args.proofs)
    if args.units:
        proofs = [p for p in proofs if p["id"] in rows and rows[p["id"]]["unit"] in args.units.split()]

    status = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = {}
        for proof in proofs:
            if proof["id"] not in rows:
                print("ERROR     %s is not in %s" % (proof["id"], args.table))
                status = 1
                continue
            jobs[pool.submit(prove, proof, rows[proof["id"]], args)] = proof
        for job in concurrent.futures.as_completed(jobs):
            proof = jobs[job]
            result, detail = job.result()
            # a control mutant, killed by its test, must fail its proof, or the miter proves nothing
            wanted = "pass" if proof["expect"] == "equivalent" else "fail"
            verdict = "equivalent" if result == "pass" else "different" if result == "fail" else result
            good = result == wanted
            status |= 0 if good else 1
            with open(os.path.join(args.out, proof["id"] + ".result"), "w") as handle:
                handle.write("%s\n" % verdict)
            print("%-9s %s %s (%s, expected %s) %s" % ("PASS" if good else "FAIL", proof["id"], proof["top"],
                                                     verdict, proof["expect"], detail), flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
