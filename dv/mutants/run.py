#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import read_table  # noqa: E402

ROOT = os.getcwd()
RUNNER = os.path.join(ROOT, "dv", "run_tests.py")
NO_BUILD = ("does not build", "C file", "build timed out")


def read_manifest(path):
    tests = {}
    with open(path) as handle:
        for line in handle:
            fields = [field.strip() for field in line.split("\t")]
            if len(fields) >= 7 and fields[0] and fields[0] not in tests:
                tests[fields[0]] = "\t".join(fields)
    return tests


def read_waived(path):
    waived = {}
    if os.path.exists(path):
        for line in open(path):
            name, _, reason = line.split("#", 1)[0].strip().partition(" ")
            if name and reason.strip():
                waived[name] = reason.strip()
    return waived


def proved(folder, name):
    # the result that make mutant-proofs left for this mutant, if any
    path = os.path.join(folder, name + ".result")
    return open(path).read().strip() if os.path.exists(path) else "no proof result"


def make_copy(folder, manifest_row):
    # all of dv/ goes along, because test sources include files of other folders
    if os.path.exists(folder):
        shutil.rmtree(folder)
    for relative in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, relative), os.path.join(folder, relative))
    with open(os.path.join(folder, "manifest.tsv"), "w") as handle:
        handle.write(manifest_row + "\n")


def mutate(folder, row):
    path = os.path.join(folder, row["file"])
    lines = open(path).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def simulate(folder, manifest_row, check):
    # elaboration first, because the simulator may report a build error like a failed test
    fields = manifest_row.split("\t")
    if check:
        command = check.format(top=fields[1], list=shlex.quote(fields[2]))
        result = subprocess.run(command, shell=True, cwd=folder, capture_output=True, text=True)
        if result.returncode != 0:
            detail = run_tests.first_error((result.stdout + result.stderr).splitlines())
            return "no-build", detail or "elaboration exit code %d" % result.returncode

    # the runner of make test, on the copy
    command = [sys.executable, RUNNER, "--manifest", "manifest.tsv", "--out", "run", "--known", os.devnull,
               "--jobs", "1"]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    with open(os.path.join(folder, "runner.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    for line in result.stdout.splitlines():
        if line.startswith("PASS "):
            return "pass", ""
        if line.startswith("FAIL "):
            detail = line.split(": ", 1)[1] if ": " in line else ""
            if detail.startswith(NO_BUILD):
                return "no-build", detail
            if detail.startswith("timed out"):
                return "timeout", detail
            return "fail", detail
    return "error", "runner gave no result, see %s/runner.log" % os.path.relpath(folder, ROOT)


def run_row(row, tests, args):
    folder = os.path.join(args.out, row["id"])
    if row["test"] not in tests:
        return row, "error", "test %s is not in the manifest" % row["test"]
    make_copy(folder, tests[row["test"]])
    if not mutate(folder, row):
        return row, "line gone", "%s:%s no longer reads as the old text" % (row["file"], row["line"])
    result, detail = simulate(folder, tests[row["test"]], args.check)
    return row, {"fail": "killed", "pass": "survived"}.get(result, result), detail


def run_baseline(test, tests, args):
    folder = os.path.join(args.out, "base-" + test)
    make_copy(folder, tests[test])
    return test, simulate(folder, tests[test], args.check)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--waived", default="dv/mutants/waived.txt")
    parser.add_argument("--proofs", default="", help="folder of the equivalence proof results")
    parser.add_argument("--check", default="", help="elaboration command with {top} and {list}")
    parser.add_argument("--units", default="")
    parser.add_argument("--ids", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    args.proofs = os.path.abspath(args.proofs or os.path.join(args.out, "proofs"))
    if not args.check and not os.environ.get("SIM_BUILD_CMD"):
        sys.exit("no elaboration command: a simulator that builds as it runs counts build errors as kills")

    rows = read_table(args.table)
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units.split()]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids.split()]
    if not rows:
        print("no mutants selected from %s" % args.table)
        return 1
    tests = read_manifest(args.manifest)
    waived = read_waived(args.waived)
    # each draw of thirty rows (m01 to m30, m31 to m60, ...) may list two mutants
    per_draw = {}
    for name in waived:
        draw = (int(name[1:]) - 1) // 30
        per_draw[draw] = per_draw.get(draw, 0) + 1
    if any(count > 2 for count in per_draw.values()):
        print("%s lists more than two mutants of one draw of thirty" % args.waived)
        return 1
    counts = {}

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # every test must pass unmutated, or its kills mean nothing
        names = sorted({r["test"] for r in rows if r["test"] in tests})
        broken = {}
        for test, (result, detail) in pool.map(lambda t: run_baseline(t, tests, args), names):
            if result != "pass":
                broken[test] = detail
                print("BASELINE %s fails unmutated: %s" % (test, detail), flush=True)

        # a row whose test fails unmutated is still listed, and counts as not killed
        futures = []
        results = []
        for row in rows:
            if row["test"] in broken:
                counts["baseline fails"] = counts.get("baseline fails", 0) + 1
                detail = "%s fails unmutated" % row["test"]
                results.append((row["id"], "baseline fails", detail))
                print("%-10s %s %s %s:%s (%s) %s" % ("UNTESTED", row["id"], row["class"], row["file"], row["line"],
                                                  row["test"], detail), flush=True)
            else:
                futures.append(pool.submit(run_row, row, tests, args))
        for future in concurrent.futures.as_completed(futures):
            row, result, detail = future.result()

            # a survivor listed as equivalent counts only when its proof has passed in this build folder, and
            # one listed as waived counts as waived with its reason
            if result == "survived" and row["id"] in waived:
                reason = waived[row["id"]]
                if reason.startswith("waived"):
                    result, detail = "waived", reason
                else:
                    proof = proved(args.proofs, row["id"])
                    if proof == "equivalent":
                        result, detail = "equivalent", reason
                    else:
                        detail = "listed as equivalent, but its proof gave: %s" % proof
            counts[result] = counts.get(result, 0) + 1
            results.append((row["id"], result, detail))
            print("%-10s %s %s %s:%s (%s) %s" % (result.upper(), row["id"], row["class"], row["file"],
                                              row["line"], row["test"], detail), flush=True)

    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.writelines("%s\t%s\t%s\n" % result for result in sorted(results))

    order = ["killed", "equivalent", "waived", "survived", "no-build", "timeout", "line gone", "error",
             "baseline fails"]
    print("%d mutants: " % len(rows) + ", ".join("%d %s" % (counts.get(k, 0), k) for k in order))
    settled = counts.get("killed", 0) + counts.get("equivalent", 0) + counts.get("waived", 0)
    return 0 if settled == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
