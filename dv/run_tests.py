#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

ERROR_LINE = re.compile(r"\b(error|fatal)\b", re.IGNORECASE)
ROOT = os.getcwd()


def expand_list(path, base, out):
    # entries count from base: the repository root for a list named by -f, the list's folder for -F
    with open(path) as handle:
        text = re.sub(r"//.*|#.*", "", handle.read())
    tokens = shlex.split(text)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            index += 1
            if token == "-f":
                expand_list(os.path.join(ROOT, tokens[index]), ROOT, out)
            else:
                nested = os.path.join(os.path.dirname(path), tokens[index])
                expand_list(nested, os.path.dirname(nested), out)
        elif token.startswith("+incdir+"):
            folders = [f for f in token[len("+incdir+"):].split("+") if f]
            out.append("+incdir+" + "+".join(os.path.join(base, f) for f in folders))
        elif token in ("-I", "-v", "-y"):
            index += 1
            out.append(token)
            out.append(os.path.join(base, tokens[index]))
        elif token in ("-D", "-U", "-G"):
            index += 1
            out.append(token)
            out.append(tokens[index])
        elif token.startswith("-I"):
            out.append("-I" + os.path.join(base, token[2:]))
        elif token.startswith(("-", "+")):
            out.append(token)
        else:
            out.append(os.path.join(base, token))
        index += 1


def read_known(path):
    # test | the text its failure message must contain | the reason
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = [field.strip() for field in line.split("|")]
                if len(fields) != 3 or not all(fields):
                    raise SystemExit("%s:%d: expected 'test | message | reason'" % (path, number))
                known[fields[0]] = fields[1]
    return known


def run_command(command, folder, log, timeout):
    # returns the exit code, or None on a time-out, and the lines the command printed
    with open(log, "w") as handle:
        handle.write(command + "\n")
        handle.flush()
        process = subprocess.Popen(command, shell=True, cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
    with open(log, errors="replace") as handle:
        return code, handle.read().splitlines()[1:]


def first_error(lines):
    return next((l.strip() for l in lines if ERROR_LINE.search(l)), "")


def prepare(test, folder, args):
    # the file list with absolute paths, and c sources as they are or as objects built apart
    os.makedirs(folder, exist_ok=True)
    sources = []
    expand_list(os.path.join(ROOT, test["list"]), ROOT, sources)
    # a source named by two nested lists (the primitives of two blocks) is compiled once
    seen = set()
    sources = [s for s in sources if not s.endswith((".sv", ".v")) or not (s in seen or seen.add(s))]
    files = os.path.join(folder, "sources.f")
    with open(files, "w") as handle:
        handle.write("\n".join(sources) + "\n")

    c_files = [os.path.join(ROOT, c) for c in test["c_files"]]
    if args.c_compile and c_files:
        objects = []
        for source in c_files:
            obj = os.path.join(folder, os.path.splitext(os.path.basename(source))[0] + ".o")
            command = args.c_compile.format(src=shlex.quote(source), obj=shlex.quote(obj))
            if subprocess.run(command, shell=True, cwd=folder, capture_output=True).returncode != 0:
                raise RuntimeError("C file %s does not compile" % os.path.basename(source))
            objects.append(obj)
        c_files = objects
    return {"files": shlex.quote(files), "c_files": " ".join(shlex.quote(c) for c in c_files),
            "top": test["top"]}


def build_key(test):
    return (test["top"], test["list"], tuple(test["c_files"]))


def build(key, test, name, args):
    # one build serves every test of the same bench
    folder = os.path.join(args.out, name)
    try:
        fields = prepare(test, folder, args)
    except RuntimeError as error:
        return key, folder, str(error)
    command = args.build.format(build=shlex.quote(folder), **fields)
    code, lines = run_command(command, folder, os.path.join(folder, "build.log"), args.build_timeout)
    if code is None:
        return key, folder, "build timed out after %d s" % args.build_timeout
    if code != 0:
        return key, folder, "does not build: " + (first_error(lines) or "exit code %d" % code)
    return key, folder, ""


def run_test(test, args, build_folder):
    folder = os.path.join(args.out, test["name"])
    if build_folder:
        os.makedirs(folder, exist_ok=True)
        fields = {"build": shlex.quote(build_folder), "top": test["top"]}
    else:
        try:
            fields = prepare(test, folder, args)
        except RuntimeError as error:
            return test["name"], "fail", str(error)
    command = args.sim.format(seed=test["seed"], args=test["args"], folder=shlex.quote(folder), **fields)

    started = time.monotonic()
    code, lines = run_command(command, folder, os.path.join(folder, "run.log"), test["timeout"])
    elapsed = time.monotonic() - started
    if code is None:
        return test["name"], "fail", "timed out after %d s" % test["timeout"]
    if code != 0:
        return test["name"], "fail", first_error(lines) or "exit code %d" % code
    # Verilator runs past its errors so that a failing test still writes its coverage
    reported = next((l.strip() for l in lines if "%Error" in l), "")
    if reported:
        return test["name"], "fail", reported
    if "PASS" not in (l.strip() for l in lines):
        return test["name"], "fail", "no PASS line"
    return test["name"], "pass", "%.0f s" % elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--known", default="dv/known_failing.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    args.sim = os.environ["SIM_CMD"]
    args.build = os.environ.get("SIM_BUILD_CMD", "")
    args.build_timeout = int(os.environ.get("SIM_BUILD_TIMEOUT", "1800"))
    args.c_compile = os.environ.get("SIM_C_COMPILE", "")
    args.out = os.path.abspath(args.out)

    # one test a line: name, top, file list, c files, seed, time-out, plusargs
    tests = []
    with open(args.manifest) as handle:
        for line in handle:
            fields = [field.strip() for field in line.split("\t")]
            if len(fields) < 7 or not fields[0]:
                continue
            name, top, file_list, c_files, seed, timeout, plusargs = fields[:7]
            tests.append({"name": name, "top": top, "list": file_list, "c_files": c_files.split(),
                          "seed": seed, "timeout": int(timeout), "args": plusargs})
    if args.only:
        selected = set(args.only.split())
        tests = [t for t in tests if t["name"] in selected]

    known = read_known(args.known)
    passed, failed, known_failed = [], [], []

    def report(name, result, detail):
        if result == "pass" and name in known:
            print("PASS %s: listed as known failing, take it off the list" % name, flush=True)
            passed.append(name)
        elif result == "pass":
            print("PASS %s" % name, flush=True)
            passed.append(name)
        elif name in known and known[name] in detail and not detail.startswith("timed out"):
            print("KNOWN %s: %s" % (name, detail), flush=True)
            known_failed.append(name)
        elif name in known:
            print("FAIL %s: %s (listed as known failing with '%s')" % (name, detail, known[name]), flush=True)
            failed.append(name)
        else:
            print("FAIL %s: %s" % (name, detail), flush=True)
            failed.append(name)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        # shared builds first, where the simulator builds apart from running
        builds = {}
        if args.build:
            first_of = {}
            for test in tests:
                first_of.setdefault(build_key(test), test)
            tops = [key[0] for key in first_of]
            jobs = [pool.submit(build, key, test, "build-" + test["top"] if tops.count(key[0]) == 1
                                else "build-" + test["name"], args)
                    for key, test in first_of.items()]
            for job in jobs:
                key, folder, error = job.result()
                builds[key] = (folder, error)

        futures = []
        for test in tests:
            folder, error = builds.get(build_key(test), ("", ""))
            if error:
                report(test["name"], "fail", error)
            else:
                futures.append(pool.submit(run_test, test, args, folder))
        for future in concurrent.futures.as_completed(futures):
            report(*future.result())

    if known_failed:
        print("%d known failures: %s" % (len(known_failed), " ".join(sorted(known_failed))))
    counted_passes = [n for n in passed if n not in known]
    print("%d passed, %d failed" % (len(counted_passes), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
