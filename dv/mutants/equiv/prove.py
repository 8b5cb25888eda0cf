#!/usr/bin/env python3
"""Prove mutant rows equivalent to the RTL with eqy or with yosys's equivalence passes.

A row's proof is the file of its id in this folder: <id>.eqy, run with eqy, or <id>.ys, a yosys
script run with yosys. Both may name {root} (the repository), {mutant} (the copy that carries the
row) and {equiv} (this folder). A yosys script names {blacklist} for a file of the nets that
equiv_make leaves unmatched, which its "# BLACKLIST" lines list.
"""
import argparse
import os
import shutil
import subprocess
import sys
import time

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(here))
import run_mutants  # noqa: E402


def proof_file(ident):
    """The proof file of a row, or None."""
    for suffix in (".eqy", ".ys"):
        path = os.path.join(here, ident + suffix)
        if os.path.exists(path):
            return path
    return None


def prove(row, root, build, jobs):
    folder = os.path.join(build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    proof = proof_file(row["id"])
    if proof is None:
        return "ERROR", "no proof file"

    # Apply the row to a copy of its file
    os.makedirs(os.path.join(folder, "copy", os.path.dirname(row["file"])))
    shutil.copy(os.path.join(root, row["file"]), os.path.join(folder, "copy", row["file"]))
    if not run_mutants.apply(row, os.path.join(folder, "copy")):
        return "ERROR", "line gone: the table row no longer matches the source"

    # Point the proof at the real RTL and the copy
    config = open(proof).read()
    config = config.replace("{root}", root).replace("{mutant}", os.path.join(folder, "copy", row["file"]))
    config = config.replace("{equiv}", here)

    if proof.endswith(".ys"):
        # Write the nets that stay unmatched, and take a pass only from a script that ran to its end,
        # where equiv_status -assert and each sat -verify stop it on any unproven net
        blacklist = os.path.join(folder, "blacklist.txt")
        with open(blacklist, "w") as out:
            for line in config.splitlines():
                if line.startswith("# BLACKLIST "):
                    out.write("\n".join(line.split()[2:]) + "\n")
        config = config.replace("{blacklist}", blacklist)
        open(os.path.join(folder, "proof.ys"), "w").write(config)
        log_path = os.path.join(folder, "yosys.log")
        result = subprocess.run(["yosys", "-q", "-l", log_path, os.path.join(folder, "proof.ys")],
                                cwd=folder, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
        log = open(log_path).read() if os.path.exists(log_path) else ""
        checks = sum(1 for line in config.splitlines() if line.startswith("sat "))
        if checks == 0:
            return "ERROR", "the yosys proof has no base case (no sat command)"
        if (result.returncode == 0 and "Equivalence successfully proven!" in log
                and log.count("SAT proof finished - no model found: SUCCESS!") == checks):
            return "PASS", "gold and mutant proved equivalent"
        return "FAIL", f"yosys exit code {result.returncode}, see {log_path}"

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
        if ident not in rows or proof_file(ident) is None:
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
