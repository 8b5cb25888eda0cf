#!/usr/bin/env python3
"""Prove mutant rows equivalent to the RTL with eqy."""
import argparse
import os
import shutil
import subprocess
import sys
import time

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(here))
import run_mutants  # noqa: E402


def prove(row, root, build, jobs):
    folder = os.path.join(build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)

    # Apply the row to a copy of its file
    os.makedirs(os.path.join(folder, "copy", os.path.dirname(row["file"])))
    shutil.copy(os.path.join(root, row["file"]), os.path.join(folder, "copy", row["file"]))
    if not run_mutants.apply(row, os.path.join(folder, "copy")):
        return "ERROR", "line gone: the table row no longer matches the source"

    # Point the proof at the real RTL and the copy
    config = open(os.path.join(here, row["id"] + ".eqy")).read()
    config = config.replace("{root}", root).replace("{mutant}", os.path.join(folder, "copy", row["file"]))
    open(os.path.join(folder, "proof.eqy"), "w").write(config)

    # Take a pass only from the status file that eqy writes at the end
    with open(os.path.join(folder, "eqy.log"), "w") as log:
        result = subprocess.run(["eqy", "-j", str(jobs), "-d", os.path.join(folder, "work"), "-f",
                                 os.path.join(folder, "proof.eqy")], stdout=log, stderr=subprocess.STDOUT)
    passed = os.path.exists(os.path.join(folder, "work", "PASS"))
    if result.returncode == 0 and passed:
        return "PASS", "gold and mutant proved equivalent"
    return "FAIL", f"eqy exit code {result.returncode}, see {folder}/eqy.log"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()
    root = os.getcwd()
    lines = [l for l in open(args.table).read().splitlines() if not l.startswith("#")]
    header = lines[0].split("\t")
    rows = {r["id"]: r for r in (dict(zip(header, l.split("\t"))) for l in lines[1:] if l.strip())}

    failed = 0
    for ident in args.ids:
        if ident not in rows or not os.path.exists(os.path.join(here, ident + ".eqy")):
            print(f"equiv: {ident} ERROR no table row or no proof file", flush=True)
            failed += 1
            continue
        start = time.time()
        print(f"equiv: {ident} proving {rows[ident]['file']}:{rows[ident]['line']}", flush=True)
        status, detail = prove(rows[ident], root, os.path.abspath(args.build), args.jobs)
        print(f"equiv: {ident} {status} in {time.time() - start:.0f} s, {detail}", flush=True)
        failed += status != "PASS"
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
