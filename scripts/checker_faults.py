#!/usr/bin/env python3
# =============================================================================
# checker_faults.py : planted faults that each checker assertion must catch
# =============================================================================
#
# Every row of dv/checker_faults.tsv names one assertion of a bound checker,
# a one-line fault of the RTL and the run that must report that assertion.
# The row is applied to a copy of the tree in build/checker_faults/ID/ by the
# copy and apply steps of scripts/mutants.py, and passes only when the run
# fails and its log names the assertion by its instance path. An assertion of
# a checker in CHECKERS that no row targets fails the run as well. Checkers in
# OPTIONAL_CHECKERS may have rows without one for each assertion, and a row
# that names an assertion of neither map fails before any copy is made. Both
# maps hold the end of the instance path that the unit testbench and the top
# level share, and a row matches it without its generate blocks.
#
# With --row the script only runs the given rows and writes each outcome to
# build/checker_faults/ID.status, so that make can schedule rows as targets,
# and --report then reads them. A row without an outcome fails.

import argparse
import concurrent.futures
import os
import re
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

REPO = mutants.REPO
TABLE = "dv/checker_faults.tsv"
COLUMNS = ("id", "assertion", "file", "line", "old", "new", "test", "status")

# Checkers that need a row for every assertion
CHECKERS = {
    "rtl/out/sk_out_stage_chk.sv": "u_out_stage.u_chk",
    "rtl/dec/sk_dec_stats_chk.sv": "u_stats_chk",
    "rtl/front/sk_fe_cpl_writer_chk.sv": "u_cpl_writer.u_chk",
}

# Checkers whose rows are optional. A generate index in a row's path, such as
# g_slot[1], is left out when the row is matched to its checker.
OPTIONAL_CHECKERS = {
    "rtl/dec/sk_dec_ctrl_chk.sv": "u_ctrl.u_chk",
    "rtl/dec/sk_dec_slot_chk.sv": "u_ctrl.g_slot.u_slot.u_chk",
    "rtl/input/sk_harq_dma_chk.sv": "u_chk",
    "rtl/front/sk_front_end_chk.sv": "u_chk",
    "rtl/input/sk_rate_recovery_chk.sv": "u_chk",
}

HEADER = """\
# =============================================================================
# checker_faults.tsv : deliberate test bugs that checker assertions must catch
# =============================================================================
# Every row is a bug put in on purpose to see one assertion fire. It is applied
# only to a copy of the tree in build/checker_faults/ID/, never to the sources.
# Assertion: the instance path of the assertion as the failed run reports it.
# Test: unit:NAME (every seed of dv/unit/NAME) or top:NAME:SEED. Status:
# not-run, fired, not-fired (the run passed), other-failure (the run failed
# without naming the assertion), did-not-build, line-gone.
"""


# -----------------------------------------------------------------------------
# Checkers
# -----------------------------------------------------------------------------
def labels(path):
    with open(os.path.join(REPO, path), encoding="utf-8") as handle:
        return re.findall(r"^\s*(\w+)\s*:\s*\n?\s*assert\s+property", handle.read(), re.M)


def matches(assertion, name):
    """True when a row's assertion is the named one of a checker map.

    A scope may sit below the instance that the run reports, as in a unit
    testbench (dut.u_chk) or the top level (u_dec_core.u_ctrl.u_chk). A
    generate block inside the checker, such as g_no_buffer[0], is left out.
    """
    path = re.sub(r"\[\d+\]", "", assertion)
    path = re.sub(r"\.g_\w+\.(?=\w+$)", ".", path)
    return path == name or path.endswith("." + name)


def untargeted(rows):
    """Assertions of the checkers in CHECKERS that no row targets."""
    missing = []
    for path, scope in CHECKERS.items():
        missing += [f"{scope}.{label}" for label in labels(path)
                    if not any(matches(row["assertion"], f"{scope}.{label}") for row in rows)]
    return missing


def foreign(rows):
    """Rows whose assertion belongs to no checker of either map."""
    known = [f"{scope}.{label}"
             for path, scope in {**CHECKERS, **OPTIONAL_CHECKERS}.items()
             for label in labels(path)]
    return [row for row in rows if not any(matches(row["assertion"], name) for name in known)]


# -----------------------------------------------------------------------------
# One row
# -----------------------------------------------------------------------------
def named(log, assertion):
    pattern = re.compile(r"(?<![\w.])(?:\w+\.)*" + re.escape(assertion) + r"(?!\w)")
    if not os.path.exists(log):
        return False
    with open(log, encoding="utf-8", errors="replace") as handle:
        return any(pattern.search(text) for text in handle)


def run_row(row, build, limit):
    folder = os.path.join(REPO, build, "checker_faults", row["id"])
    mutants.copy_tree(folder)
    if not mutants.apply_fault(folder, row):
        return "line-gone"
    compile_targets, runs = mutants.test_targets(row["test"])
    if not mutants.make(folder, compile_targets, limit) \
            or "pass" not in mutants.results(folder, compile_targets):
        return "did-not-build"
    finished = mutants.make(folder, runs, limit)
    outcomes = mutants.results(folder, runs)
    logs = [os.path.join(folder, os.path.dirname(target), "sim.log") for target in runs]
    if any(outcome == "fail" and named(log, row["assertion"])
           for outcome, log in zip(outcomes, logs)):
        return "fired"
    if finished and "fail" not in outcomes:
        return "not-fired"
    return "other-failure"


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def status_path(build, fault):
    return os.path.join(REPO, build, "checker_faults", f"{fault}.status")


def record(build, row, limit):
    """Runs one row and writes its outcome beside its copy, whole or not at all."""
    path = status_path(build, row["id"])
    if os.path.exists(path):
        os.remove(path)
    status = run_row(row, build, limit)
    with open(path + ".part", "w", encoding="utf-8") as handle:
        handle.write(status + "\n")
    os.replace(path + ".part", path)


def chosen_rows(args):
    """The rows of the given ids, or every row; None after a refusal."""
    rows = mutants.read_table(os.path.join(REPO, TABLE), COLUMNS)
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    unknown = sorted(set(args.ids) - {row["id"] for row in rows})
    if unknown or not chosen:
        print(f"checker-faults: no row {' '.join(unknown)} in {TABLE}")
        return rows, None
    strays = foreign(chosen)
    for row in strays:
        print(f"checker-faults: row {row['id']} names {row['assertion']}, "
              f"an assertion of no listed checker")
    return rows, None if strays else chosen


def report(args, rows, chosen, started):
    """Outcome of every chosen row into the table; a row without one fails."""
    failed = 0
    for row in chosen:
        path = status_path(args.build, row["id"])
        status = open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "no-result"
        print(f"{row['id']}  {row['assertion']:40} {row['file']}:{row['line']:4} "
              f"{row['test']:22} {status}", flush=True)
        if status != "no-result":
            row["status"] = status
        if status != "fired":
            failed += 1
    mutants.write_table(os.path.join(REPO, TABLE), rows, COLUMNS, HEADER)
    missing = untargeted(rows) if not args.ids else []
    for assertion in missing:
        print(f"checker-faults: no row targets {assertion}")
    fired = sum(row["status"] == "fired" for row in chosen)
    elapsed = f" in {time.time() - started:.0f} s" if started else ""
    print(f"checker-faults: {fired} of {len(chosen)} fired{elapsed}")
    return 1 if failed or missing else 0


def run(args):
    rows, chosen = chosen_rows(args)
    if chosen is None:
        return 1
    if args.report:
        return report(args, rows, chosen, None)
    os.makedirs(os.path.join(REPO, args.build, "checker_faults"), exist_ok=True)
    if args.row:
        for row in chosen:
            record(args.build, row, args.limit)
        return 0
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda row: record(args.build, row, args.limit), chosen))
    return report(args, rows, chosen, started)


def main():
    parser = argparse.ArgumentParser(description="Planted faults against checker assertions")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--limit", type=int, default=600, help="wall-clock seconds a step")
    parser.add_argument("--row", action="store_true",
                        help="only run the given rows, one after another, and write their outcomes")
    parser.add_argument("--report", action="store_true",
                        help="only report the outcomes that --row wrote")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    os.chdir(REPO)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
