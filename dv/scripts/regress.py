#!/usr/bin/env python3
"""Run the test list and report one line per test."""
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

RESULT_LINE = re.compile(r"^(?:\S+:\s+)?(\d+) passed, (\d+) failed")

# Largest log a test may write, and the lines that report a failure
LOG_LIMIT = 64 << 20
ERROR_LINE = re.compile(r"error|fail|mismatch", re.IGNORECASE)


def parse_list(path, only):
    tests = []
    for number, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 4:
            sys.exit(f"regress: {path}:{number}: need name, simulator, file list and top")
        name, simulator, filelist, top = words[:4]
        extra = words[4:]
        known = "known" in extra
        random_init = "random-init" in extra
        plusargs = [w for w in extra if w.startswith("+")]
        seeds = [int(w.split("=", 1)[1]) for w in extra if w.startswith("seed=")] or [1]
        if simulator not in ("sim", "vlt"):
            sys.exit(f"regress: {path}:{number}: unknown simulator '{simulator}'")
        for seed in seeds:
            tests.append(dict(name=f"{name}.s{seed}", simulator=simulator, filelist=filelist, top=top,
                              plusargs=plusargs, seed=seed, known=known, random_init=random_init))
    if only:
        tests = [t for t in tests if re.search(only, t["name"])]
    return tests


def sim_command(test):
    command = shlex.split(os.environ["SIM_CMD"]) + ["-f", test["filelist"],
                                                    os.environ["SIM_TOP_OPT"], test["top"],
                                                    os.environ["SIM_SEED_OPT"], str(test["seed"])]
    if test["random_init"]:
        option = os.environ["SIM_RANDOM_INIT_OPT"].format(seed=test["seed"], dut="gva_bridge")
        command += shlex.split(option)
    return command + [f"+seed={test['seed']}"] + test["plusargs"]


def verilator_build(filelist, top, build, jobs):
    folder = os.path.join(build, "vlt", top)
    binary = os.path.join(folder, "V" + top)
    os.makedirs(folder, exist_ok=True)
    # Split the C++ output so that the compile of a large testbench runs on every core
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-j", str(jobs), "--output-split", "20000", "--output-split-cfuncs", "2000",
               "-CFLAGS", "-O0", "--x-assign", "unique", "--x-initial", "unique",
               "-f", filelist, "--top-module", top, "-Mdir", folder, "-o", "V" + top]
    log = os.path.join(build, "logs", f"vlt_build_{top}.log")
    with open(log, "w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    return binary if result.returncode == 0 else None


def run_one(test, build, timeout, binaries):
    log = os.path.join(build, "logs", test["name"] + ".log")
    if test["simulator"] == "sim":
        command = sim_command(test)
    else:
        binary = binaries[(test["filelist"], test["top"])].result()
        if binary is None:
            return test, False, "Verilator build failed", 0.0
        command = [binary, f"+verilator+seed+{test['seed']}", "+verilator+rand+reset+2",
                   f"+seed={test['seed']}"] + test["plusargs"]
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT)
        # Stop a run whose log passes the limit, which only a flood of failure messages reaches
        while process.poll() is None:
            time.sleep(0.5)
            if time.time() - start > timeout:
                process.kill()
                process.wait()
                return test, False, f"wall-clock time-out after {timeout} s", time.time() - start
            if os.path.getsize(log) > LOG_LIMIT:
                process.kill()
                process.wait()
                first = next((line.strip() for line in open(log, errors="replace") if ERROR_LINE.search(line)),
                             "no error line")
                return test, False, f"log past {LOG_LIMIT >> 20} MiB, first error: {first[:160]}", time.time() - start
        code = process.returncode
    elapsed = time.time() - start
    lines = open(log, errors="replace").read().splitlines()
    counts = [RESULT_LINE.match(line.strip()) for line in lines]
    counts = [m for m in counts if m]
    if code != 0:
        return test, False, f"exit code {code}", elapsed
    if not counts:
        return test, False, "no result line", elapsed
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if failed or not passed:
        return test, False, f"{passed} checks passed, {failed} failed", elapsed
    return test, True, f"{passed} checks passed", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--simulators", default="sim,vlt", help="comma-separated simulators to run")
    args = parser.parse_args()
    for name in ("SIM_CMD", "SIM_TOP_OPT", "SIM_SEED_OPT", "SIM_RANDOM_INIT_OPT"):
        if name not in os.environ:
            sys.exit(f"regress: {name} is not set; run the tests through make")
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)
    simulators = set(args.simulators.split(","))
    tests = [t for t in parse_list(args.list, args.only) if t["simulator"] in simulators]
    if not tests:
        sys.exit("regress: no test selected")

    # Build the Verilator binaries side by side while the simulator tests run
    keys = sorted({(t["filelist"], t["top"]) for t in tests if t["simulator"] == "vlt"})
    for key in keys:
        print(f"regress: building {key[1]} with Verilator", flush=True)
    builder = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(keys)))
    binaries = {key: builder.submit(verilator_build, key[0], key[1], args.build, args.jobs) for key in keys}

    # Start the simulator tests first, so that no job waits on a build it could skip
    tests.sort(key=lambda t: t["simulator"] != "sim")
    print(f"regress: running {len(tests)} tests on {args.jobs} jobs", flush=True)
    passed = failed = known_failed = known_passed = 0
    with builder, concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, args.build, args.timeout, binaries) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, detail, elapsed = future.result()
            tag = "PASS" if ok else "FAIL"
            if test["known"]:
                tag = "KNOWN-ISSUE PASSES" if ok else "KNOWN-ISSUE FAIL"
                known_passed += ok
                known_failed += not ok
            else:
                passed += ok
                failed += not ok
            print(f"regress: {tag:18} {test['name']:40} {test['simulator']} {elapsed:6.1f} s  {detail}",
                  flush=True)

    print(f"regress: known issues: {known_failed} still failing, {known_passed} now passing")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
