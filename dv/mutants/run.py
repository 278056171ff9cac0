#!/usr/bin/env python3
import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "mutants"
HEADER = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "result"]
LISTS = ["dv/tests/array.list", "dv/tests/reduced.list"]

# a survivor may be waived with its reason in the result column ("WAIVED: reason")
MAX_WAIVED = 2


def normalized(text):
    return " ".join(text.split())


def read_table(path):
    lines = path.read_text().splitlines()
    rows = [dict(zip(HEADER, line.split("\t"))) for line in lines
            if line and not line.startswith("#") and not line.startswith("id\t")]
    return lines, rows


def write_table(path, lines, rows):
    by_id = {row["id"]: row for row in rows}
    out = []
    for line in lines:
        key = line.split("\t")[0]
        if key in by_id and not line.startswith("#"):
            line = "\t".join(by_id[key][field] for field in HEADER)
        out.append(line)
    path.write_text("\n".join(out) + "\n")


def list_lines():
    for listing in LISTS:
        for line in (ROOT / listing).read_text().splitlines():
            if "\t" in line and not line.startswith("#"):
                yield line.split("\t", 1)


def test_command(name):
    for test, command in list_lines():
        if test == name:
            return command
    if name.startswith("unit_"):
        return f"make unit UNIT={name[len('unit_'):]}"
    return None


def builder(test):
    """the list line that builds what the test runs on, and a unit line builds its own"""
    command = test_command(test) or ""
    if "spt_harness" not in command:
        return test
    variant = "reduced" if "obj_dir_reduced/" in command else "array"
    return next((name for name, text in list_lines() if f"harness VARIANT={variant}" in text), test)


def environment():
    env = dict(os.environ, TMPDIR="/tmp")
    env.pop("SPT_COVERAGE_FILE", None)
    if shutil.which("ccache"):
        # a copy lays out its files as the tree does, so with paths made relative to the tree
        # every copy hits the objects of the unmutated builds except where its change lands
        env.update(
            OBJCACHE="ccache",
            CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")),
            CCACHE_BASEDIR=str(ROOT),
            CCACHE_NOHASHDIR="1",
            CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime",
        )
    return env


def cost(test):
    """rough build and run time of a test, so the longest start first"""
    command = test_command(test) or ""
    if "spt_harness" in command:
        return 3
    return 2 if test == "unit_spt_engine" else 1


def current_harness(command):
    """the tree's harness folder when the test runs on it and it is newer than every source"""
    folder = "obj_dir_reduced" if "obj_dir_reduced/" in command else "obj_dir"
    binary = ROOT / folder / "spt_harness"
    if "spt_harness" not in command or not binary.exists():
        return None
    sources = [path for pattern in ("rtl/*", "dv/checkers/*", "dv/harness/*", "dv/model/*")
               for path in ROOT.glob(pattern)]
    newest = max(path.stat().st_mtime for path in sources)
    return folder if binary.stat().st_mtime > newest else None


def listed_pass(test):
    """the test list of this tree passed the test after the last change to any source"""
    status = ROOT / "build" / "tests" / f"{test}.status"
    if not status.exists() or status.read_text().strip() != "0":
        return False
    sources = [path for pattern in ("rtl/*", "dv/checkers/*", "dv/harness/*", "dv/model/*", "dv/unit/*/*",
                                    "dv/tests/*.list", "Makefile")
               for path in ROOT.glob(pattern)]
    return status.stat().st_mtime > max(path.stat().st_mtime for path in sources)


def prepare(folder):
    """copy of rtl/ with the shared testbench and Makefile linked in"""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in ("dv", "Makefile"):
        (folder / name).symlink_to(ROOT / name)


def tidy(folder):
    """keep the mutated sources and the log, drop the objects"""
    for name in ("build", "obj_dir", "obj_dir_reduced"):
        shutil.rmtree(folder / name, ignore_errors=True)
    (folder / "coverage.dat").unlink(missing_ok=True)


def apply(folder, row):
    """mutate the recorded line, or the nearest line with the same text if it moved"""
    path = folder / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    old = normalized(row["old"])
    matches = [i for i, line in enumerate(lines) if normalized(line) == old]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    row["line"] = str(index + 1)
    return True


def shell(folder, text, limit, log):
    """exit status, or None when the wall-clock limit ran out"""
    log.write(f"$ {text}\n")
    log.flush()
    start = time.monotonic()
    process = subprocess.Popen(["bash", "-c", text], cwd=folder, env=environment(), stdout=log,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                               start_new_session=True)
    try:
        status = process.wait(timeout=limit)
        log.write(f"exit {status} after {time.monotonic() - start:.0f} s\n")
        return status
    except subprocess.TimeoutExpired:
        # the build and the simulator run under the shell, so stop its whole group
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        log.write(f"timed out after {limit} s\n")
        return None


def run_test(folder, test, limits, log):
    """returns pass, fail, nobuild, timeout or notest"""
    build_limit, test_limit = limits
    command = test_command(test)
    if command is None:
        log.write(f"no command for test {test}\n")
        return "notest"

    # the unit target builds and runs in one step, so its binary tells the two apart
    if command.startswith("make unit"):
        unit = command.split("UNIT=")[1].split()[0]
        status = shell(folder, command, build_limit + test_limit, log)
        if status is None:
            return "timeout"
        if not (folder / "build" / "unit" / unit / f"tb_{unit}").exists():
            return "nobuild"
    else:
        variant = "reduced" if "obj_dir_reduced/" in command else "array"
        status = shell(folder, f"make -s harness VARIANT={variant} HARNESS_STEP=verilate", build_limit, log)
        if status is None:
            return "timeout"
        if status != 0:
            return "nobuild"
        # Every generated file includes the model's root header, so a change that reaches it misses
        # the compiler cache everywhere. Such a copy is compiled without optimization, which builds
        # faster, and its one test runs a few times slower.
        header = Path("obj_dir_reduced" if variant == "reduced" else "obj_dir") / f"Vspt_top_{variant}___024root.h"
        cached = ((ROOT / header).exists() and (folder / header).exists()
                  and (ROOT / header).read_bytes() == (folder / header).read_bytes())
        optimization = "" if cached else " HARNESS_FAST=-O0"
        status = shell(folder, f"make -s harness VARIANT={variant} HARNESS_STEP=compile{optimization}",
                       build_limit, log)
        if status is None:
            return "timeout"
        if status != 0:
            return "nobuild"
        status = shell(folder, command, test_limit, log)
        if status is None:
            return "timeout"
    return "pass" if status == 0 else "fail"


def prove(folder, row, limit, log):
    """equivalence of the mutated copy and the RTL by the row's eqy script"""
    status = shell(ROOT, f"dv/mutants/eqy/run.sh {row['id']} {folder / 'eqy'}", limit, log)
    if status is None:
        return "timeout"
    summary = folder / "eqy" / "work" / "logfile.txt"
    proved = summary.exists() and "Successfully proved designs equivalent" in summary.read_text()
    return "equivalent" if status == 0 and proved else "unproven"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200, help="test or proof limit, seconds")
    parser.add_argument("--build-timeout", type=int, default=3600, help="build limit, seconds")
    parser.add_argument("--lists-status", metavar="FILE",
                        help="the test lists run beside and write FILE when they end")
    parser.add_argument("--more-jobs", type=int, default=0, help="jobs added once the lists end")
    parser.add_argument("--idle-file", metavar="FILE",
                        help="written once every mutant has ended, so the lists can take its jobs")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    table = Path(args.table)
    lines, rows = read_table(table)
    units = args.units.split()
    chosen = [row for row in rows if row["unit"] in units and (not args.ids or row["id"] in args.ids)]
    if not chosen:
        print(f"FAIL no mutants for units '{args.units}'")
        print("0 passed, 1 failed")
        return 1
    if not shutil.which("ccache"):
        print("note: ccache is missing, every mutant rebuilds in full")

    # each test must pass on the unmutated copy before its mutants mean anything
    def baseline(test):
        folder = WORK / f"base_{test}"
        prepare(folder)
        with open(folder / "mutant.log", "w") as log:
            harness = current_harness(test_command(test) or "")
            if listed_pass(test):
                log.write(f"passed in the test list, {ROOT / 'build/tests' / (test + '.log')}\n")
                outcome = "pass"
            elif harness:
                log.write(f"unmutated harness of the tree: {ROOT / harness}\n")
                (folder / harness).symlink_to(ROOT / harness)
                status = shell(folder, test_command(test), limits[1], log)
                (folder / harness).unlink()
                outcome = "timeout" if status is None else "pass" if status == 0 else "fail"
            else:
                outcome = run_test(folder, test, limits, log)
        tidy(folder)
        return test, outcome

    def mutant(row):
        folder = WORK / row["id"]
        prepare(folder)
        with open(folder / "mutant.log", "w") as log:
            if not apply(folder, row):
                return row, "gone"
            log.write(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
            if (ROOT / "dv/mutants/eqy" / f"{row['id']}.eqy").exists():
                outcome = prove(folder, row, args.timeout, log)
            else:
                outcome = run_test(folder, row["test"], limits, log)
        tidy(folder)
        return row, outcome

    limits = (args.build_timeout, args.timeout)
    waived = [row for row in rows if row["result"].startswith("WAIVED")]
    if len(waived) > MAX_WAIVED:
        print(f"FAIL {len(waived)} waived rows, at most {MAX_WAIVED} are allowed")

    # Beside the test lists a row starts once the list line that builds its unit or harness has
    # ended, so that its own build hits the compiler cache, and its baseline is the list's result.
    def lists_done():
        return not args.lists_status or Path(args.lists_status).exists()

    def ended(test):
        return (ROOT / "build" / "tests" / f"{test}.status").exists() or lists_done()

    def ready(row):
        return row in proofs or ended(builder(row["test"]))

    def listed_baseline(test):
        while not ended(test):
            time.sleep(10)
        return baseline(test)

    proofs = [row for row in chosen if (ROOT / "dv/mutants/eqy" / f"{row['id']}.eqy").exists()]
    tests = sorted({row["test"] for row in chosen if row not in proofs}, key=cost, reverse=True)
    baselines = {}
    outcomes = {}
    running = set()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs) + args.more_jobs) as pool:
        # run alone, the baselines go first and fill the compiler cache
        if not args.lists_status:
            baselines = dict(pool.map(baseline, tests))
        pending = [row for row in chosen if row in proofs or baselines.get(row["test"], "pass") == "pass"]
        pending.sort(key=lambda row: 9 if row in proofs else cost(row["test"]), reverse=True)
        while pending or running:
            jobs = max(1, args.jobs) + (args.more_jobs if lists_done() else 0)
            for row in [row for row in pending if ready(row)][:max(0, jobs - len(running))]:
                pending.remove(row)
                running.add(pool.submit(mutant, row))
            if not running:
                time.sleep(10)
                continue
            done, running = wait(running, timeout=10, return_when=FIRST_COMPLETED)
            for future in done:
                row, outcome = future.result()
                outcomes[row["id"]] = outcome
        # the baselines below only wait for list lines, so the lists may take the jobs now
        if args.idle_file:
            Path(args.idle_file).touch()
        if args.lists_status:
            baselines = dict(pool.map(listed_baseline, tests))

    for test, outcome in baselines.items():
        if outcome != "pass":
            print(f"FAIL baseline {test}: {outcome}, see build/mutants/base_{test}/mutant.log")
    results = {row["id"]: outcomes[row["id"]] for row in chosen if row["id"] in outcomes
               and (row in proofs or baselines.get(row["test"]) == "pass")}

    # a build error or a wall-clock time-out is no kill, while the harness watchdog fails the test
    names = {"pass": "SURVIVED", "timeout": "SURVIVED", "fail": "KILLED", "nobuild": "NOBUILD",
             "equivalent": "EQUIVALENT", "unproven": "UNPROVEN"}
    passed = failed = 0
    for row in chosen:
        outcome = results.get(row["id"], "untested")
        result = names.get(outcome, outcome.upper())
        if result == "SURVIVED" and row["result"].startswith("WAIVED") and len(waived) <= MAX_WAIVED:
            result = row["result"]
        row["result"] = result
        note = " (time-out)" if outcome == "timeout" else ""
        print(f"{result.split(':')[0]:<10} {row['id']} {row['unit']:<8} {row['file']}:{row['line']} "
              f"{row['operator']} {row['test']}{note}")
        if result in ("KILLED", "EQUIVALENT") or result.startswith("WAIVED"):
            passed += 1
        else:
            failed += 1
    write_table(table, lines, rows)
    failed += sum(outcome != "pass" for outcome in baselines.values())
    failed += len(waived) > MAX_WAIVED
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
