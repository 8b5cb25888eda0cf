#!/usr/bin/env python3
"""Apply each mutant of the table to a copy and run its test."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import regress  # noqa: E402

COPIED = ["rtl", "dv", "tools"]
EQUIV_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "equiv")
sys.path.insert(0, EQUIV_DIR)


def apply(row, folder):
    path = os.path.join(folder, row["file"])
    lines = open(path).read().split("\n")
    # Follow the line if edits above it have moved it
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def run(row, build, repo):
    folder = os.path.join(build, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for item in COPIED:
        shutil.copytree(os.path.join(repo, item), os.path.join(folder, item))
    if not apply(row, folder):
        return row, "error", "line gone: the table row no longer matches the source"

    # Check that the mutant builds, so a build error is never taken as a kill
    tests = regress.parse_list(os.path.join(folder, "dv", "tests.list"), f"^{re.escape(row['test'])}$")
    if not tests:
        return row, "error", f"test {row['test']} is not in the test list"
    check = subprocess.run(shlex.split(os.environ["SIM_CMD"]) + ["--lint-only", "-f", tests[0]["filelist"],
                                                                 os.environ["SIM_TOP_OPT"], tests[0]["top"]],
                           cwd=folder, capture_output=True, text=True)
    if check.returncode != 0:
        return row, "error", "mutant does not build"

    result = subprocess.run([sys.executable, "dv/scripts/regress.py", "--build", "build",
                             "--only", f"^{re.escape(row['test'])}$", "--jobs", "1"],
                            cwd=folder, capture_output=True, text=True)
    log = result.stdout
    if "wall-clock time-out" in log:
        return row, "error", "wall-clock time-out (not a kill)"
    if result.returncode != 0 and " FAIL " in log:
        return row, "killed", "test failed"
    if result.returncode != 0:
        # The test did not run to a verdict, for example because the run was set up wrongly
        return row, "error", f"test run ended with exit code {result.returncode} and no failing test"

    # A survivor whose row names an equivalence proof is proved, not waived
    import prove  # noqa: E402
    if prove.proof_file(row["id"]) is not None:
        status, detail = prove.prove(row, repo, os.path.join(build, "equiv"), 2)
        if status == "PASS":
            return row, "proved", detail
        return row, "survived", f"test passed and the equivalence proof did not: {detail}"
    return row, "survived", "test passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="", help="run only the rows whose id matches this regular expression")
    args = parser.parse_args()
    repo = os.getcwd()
    lines = [l for l in open(args.table).read().splitlines() if not l.startswith("#")]
    header = lines[0].split("\t")
    rows = [dict(zip(header, l.split("\t"))) for l in lines[1:] if l.strip()]
    total = len(rows)
    # The limit of two waivers holds for the whole table, whichever rows run
    table_waivers = [r["id"] for r in rows if r.get("waiver", "").strip() and not r["waiver"].startswith("proved")]
    rows = [r for r in rows if not args.only or re.fullmatch(args.only, r["id"])]
    if not rows:
        sys.exit("mutants: the table has no rows")
    os.makedirs(args.build, exist_ok=True)
    scope = "the whole table" if len(rows) == total else f"{len(rows)} of the table's {total} rows"
    print(f"mutants: running {len(rows)} mutants ({scope}) on {args.jobs} jobs", flush=True)

    killed = survived = errors = waived = proved = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail in pool.map(lambda r: run(r, os.path.abspath(args.build), repo), rows):
            if verdict == "survived" and row.get("waiver", "").strip() and not row["waiver"].startswith("proved"):
                verdict = "waived"
            print(f"mutants: {row['id']} {row['unit']:10} {verdict:8} {row['test']:32} {detail}", flush=True)
            killed += verdict == "killed"
            survived += verdict == "survived"
            waived += verdict == "waived"
            proved += verdict == "proved"
            errors += verdict == "error"
    if waived > 2:
        print(f"mutants: {waived} waivers, at most 2 are allowed")
        survived += waived - 2
    if len(table_waivers) > 2:
        print(f"mutants: the table waives {len(table_waivers)} rows ({', '.join(table_waivers)}), at most 2 are allowed")
        errors += 1
    print(f"mutants: {len(rows)} rows ({scope}): {killed} killed, {proved} proved equivalent, "
          f"{waived} waived, {survived} survived, {errors} errors")
    print(f"{killed + proved + waived} passed, {survived + errors} failed")
    sys.exit(1 if survived or errors else 0)


if __name__ == "__main__":
    main()
