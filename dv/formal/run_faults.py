#!/usr/bin/env python3
"""Apply each one-line fault to a copy of the RTL and expect its proof or checker assertion to fail."""
import argparse
import concurrent.futures
import filecmp
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.dont_write_bytecode = True
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TOP_FILES = run_tests.TOP_FILES
SIM_TIMEOUT = 900
# a proof still running after this is not a catch
PROOF_TIMEOUT = 1800
FAILED_LINE = re.compile(r"failed assertion \S*?\.\\?(\S+) at \S+ step (\d+)")
# testbench clock period in simulation time units
CLOCK_PERIOD = 16

# The product assertions and the testbench stop at their first error by default. The fault runs
# raise both limits so that every assertion of the failing cycle is printed.
FAULT_PLUSARGS = ["+verilator+error+limit+1000000", "+max_errors=1000000"]


def read_rows(path):
    return [shlex.split(line) for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def apply_fault(work, path, old, new):
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return False
    target.write_text(text.replace(old, new))
    return True


def run_proofs(out, only):
    caught = 0
    rows = [row for row in read_rows(HERE / "faults.txt") if not only or row[0] in only]
    for name, task, path, old, new in rows:
        work = out / f"fault_{name}"
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        shutil.copytree(HERE, work / "dv" / "formal")
        if not apply_fault(work, path, old, new):
            print(f"{name}: line not found once in {path}")
            return 1
        log = out / f"fault_{name}.log"
        with open(log, "w") as handle:
            # sby runs in its own process group, so a time-out also ends its solvers
            process = subprocess.Popen(["sby", "-f", "-d", str(work / "run"), "mtm_formal.sby",
                                        task], cwd=work / "dv" / "formal", stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                rc = process.wait(timeout=PROOF_TIMEOUT)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                rc = "time-out"
        text = log.read_text()
        failed = "DONE (FAIL" in text
        caught += failed
        where = FAILED_LINE.findall(text)
        detail = ", ".join(f"{prop} at step {step}" for prop, step in where) or "no failed assertion"
        print(f"{name}: {task} {'fails as expected' if failed else 'NOT CAUGHT'} ({detail}, rc {rc})")
    return 0 if caught == len(rows) else 1


# checker faults

def verilator_args(build):
    args = list(run_tests.VERILATOR)
    # verilate only, with one object per generated file, so that a fault build recompiles only
    # the generated files that its line changes
    if "--binary" in args:
        binary = args.index("--binary")
        args[binary:binary + 1] = ["--cc", "--exe", "--main"]
    if "-j" in args:
        jobs = args.index("-j")
        del args[jobs:jobs + 2]
    args += ["--output-groups", "0"]
    return args + ["-f", TOP_FILES[build], "-f", "dv/tb/files.f", "--top-module", "tb_top"]


def verilate(work, build, log, jobs, reuse=None):
    """Verilate and compile in work/obj_<build>; reuse the objects of files equal to reuse's."""
    obj = work / f"obj_{build}"
    if reuse is not None:
        shutil.rmtree(obj, ignore_errors=True)
        shutil.copytree(reuse, obj, symlinks=True)
    with open(log, "w") as handle:
        result = subprocess.run(verilator_args(build) +
                                ["-Mdir", obj.name, "-o", "sim"],
                                cwd=work, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return None
        if reuse is not None:
            # a generated file equal to the reused one gets its old time back, so make keeps its object
            for path in obj.iterdir():
                old = reuse / path.name
                if path.is_file() and old.is_file() and path.suffix in (".cpp", ".h", ".mk") and \
                        filecmp.cmp(path, old, shallow=False):
                    shutil.copystat(old, path)
        handle.flush()
        # compile time, not run time, dominates these short runs, so nothing is optimized
        result = subprocess.run(["make", "-C", obj.name, "-f", "Vtb_top.mk", "-j", str(jobs),
                                 "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"],
                                cwd=work, stdout=handle, stderr=subprocess.STDOUT)
    return obj / "sim" if result.returncode == 0 else None


CHECKER_LINE = re.compile(r"assertion (\w+) failed in (\S*u_(?:core|ring)_checker\S*)")
ANY_LINE = re.compile(r"assertion (\w+) failed in (\S+)")


def simulate(work, binary, test, plusargs, log, stop_on=None):
    """Run one test; with stop_on, end the run once that checker assertion has been printed."""
    first = None
    first_checker = None
    seen = False
    passed = False
    with open(log, "w") as handle:
        process = subprocess.Popen([str(binary)] + plusargs, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        timer = threading.Timer(SIM_TIMEOUT, process.kill)
        timer.start()
        for line in process.stdout:
            handle.write(line)
            match = ANY_LINE.search(line)
            if match and first is None:
                first = f"{match.group(1)} in {match.group(2)}"
            match = CHECKER_LINE.search(line)
            if match:
                if first_checker is None:
                    first_checker = match.group(1)
                if match.group(1) == stop_on:
                    stamp = re.match(r"\[(\d+)\]", line)
                    seen = f"cycle {int(stamp.group(1)) // CLOCK_PERIOD}" if stamp else "unknown cycle"
                    break
            if re.match(rf"TEST {re.escape(test.split('.')[0])} PASS", line):
                passed = True
        timer.cancel()
        if process.poll() is None:
            process.kill()
        process.wait()
    return {"first": first, "first_checker": first_checker, "seen": seen, "passed": passed,
            "rc": process.returncode}


def test_table(source):
    tests = {}
    for path in sorted((source / "dv" / "tests" / "top").glob("*.txt")):
        for row in run_tests.read_list(path):
            tests[row[0]] = (row[1], row[2:])
    return tests


SOURCE_PARTS = ("rtl", "dv/tb", "dv/formal", "dv/tests")
# files that take no part in a build
NOT_BUILT = {".py", ".txt", ".rst", ".md", ".sby", ".mk"}


def built_files(root):
    return sorted(path.relative_to(root) for part in SOURCE_PARTS for path in (root / part).rglob("*")
                  if path.is_file() and path.suffix not in NOT_BUILT)


def same_source(source, work):
    """True when work holds the same files for a build as source."""
    if not work.is_dir():
        return False
    ours = built_files(source)
    if ours != built_files(work):
        return False
    return all(filecmp.cmp(source / name, work / name, shallow=False) for name in ours)


def copy_source(source, work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for part in SOURCE_PARTS:
        shutil.copytree(source / part, work / part)


SELECT_FILE = "dv/formal/mtm_fault_select.sv"
SELECT_TEXT = """package mtm_fault_pkg;
  int unsigned row = 0;
endpackage

module mtm_fault_select;
  initial begin
    if (!$value$plusargs("fault_row=%d", mtm_fault_pkg::row)) begin
      mtm_fault_pkg::row = 0;
    end
  end
endmodule
"""


def switched_text(old, planted):
    """One line with each planted variant behind its row select, the old line as the default.

    planted holds (row number, new line) pairs. A continuous assignment and an if condition
    select between right-hand sides or conditions, a statement between whole statements, a
    struct field or a port connection between values, and anything else is taken as an
    expression.
    """
    def select(number):
        return f"mtm_fault_pkg::row == 32'd{number}"

    if old.startswith("assign ") and old.endswith(";") and " = " in old:
        target, value = old[len("assign "):-1].split(" = ", 1)
        head = f"assign {target} = "
        if not all(new.startswith(head) and new.endswith(";") for _, new in planted):
            return None
        arms = "".join(f"({select(n)}) ? ({new[len(head):-1]}) : " for n, new in planted)
        return f"{head}{arms}({value});"
    if old.startswith("if (") and old.endswith(") begin"):
        if not all(new.startswith("if (") and new.endswith(") begin") for _, new in planted):
            return None
        arms = "".join(f"({select(n)}) ? ({new[4:-7]}) : " for n, new in planted)
        return f"if ({arms}({old[4:-7]})) begin"
    if old.endswith(";"):
        arms = "".join(f"if ({select(n)}) begin {new} end else " for n, new in planted)
        return f"{arms}begin {old} end"
    port = re.fullmatch(r"(\.\w+\s*)\((.*)\)(,?)", old)
    if port:
        pattern = re.compile(rf"{re.escape(port.group(1))}\((.*)\){re.escape(port.group(3))}")
        values = [pattern.fullmatch(new) for _, new in planted]
        if not all(values):
            return None
        arms = "".join(f"({select(n)}) ? ({value.group(1)}) : "
                       for (n, _), value in zip(planted, values))
        return f"{port.group(1)}({arms}({port.group(2)})){port.group(3)}"
    field = re.fullmatch(r"(\w+): (.*),", old)
    if field:
        head = f"{field.group(1)}: "
        if not all(new.startswith(head) and new.endswith(",") for _, new in planted):
            return None
        arms = "".join(f"({select(n)}) ? ({new[len(head):-1]}) : " for n, new in planted)
        return f"{head}{arms}({field.group(2)}),"
    arms = "".join(f"({select(n)}) ? ({new}) : " for n, new in planted)
    return f"({arms}({old}))"


def switched_copy(source, work, table):
    """Copy of source with every row planted behind a select, so one build serves every row.

    Row k of the table is active with +fault_row=k, and no row is active without the plusarg.
    Returns the rows whose line cannot be planted.
    """
    copy_source(source, work)
    numbers = {row[0]: number for number, row in enumerate(table, start=1)}
    lines = {}
    for name, _, _, path, old, new in table:
        lines.setdefault((path, old), []).append((numbers[name], new))
    failed = []
    originals = {path: (source / path).read_text() for path, _ in lines}
    for (path, old), planted in lines.items():
        text = (work / path).read_text()
        variant = switched_text(old, planted)
        if originals[path].count(old) != 1 or text.count(old) != 1 or variant is None:
            failed += [name for name, _, _, row_path, row_old, _ in table
                       if (row_path, row_old) == (path, old)]
            continue
        (work / path).write_text(text.replace(old, variant))
    (work / SELECT_FILE).write_text(SELECT_TEXT)
    files = work / TOP_FILES["large"]
    files.write_text(f"{SELECT_FILE}\n" + files.read_text())
    bind = work / "dv" / "formal" / "mtm_core_bind.sv"
    bind.write_text(bind.read_text() + "\nbind mtm_top mtm_fault_select u_fault_select ();\n")
    return failed


def run_switched(out, source, table, rows, tests, jobs, parallel):
    """One build with every row behind its select, then the unfaulted tests and one run per row."""
    numbers = {row[0]: number for number, row in enumerate(table, start=1)}
    work = out / "checker_switched"
    fresh = out / "checker_switched_new"
    failed = switched_copy(source, fresh, table)
    for name in failed:
        print(f"{name}: line not found once or not plantable behind a select", flush=True)
    if failed:
        return 1
    builds = sorted({tests[row[2]][0] for row in rows})
    if same_source(fresh, work) and all((work / f"obj_{b}" / "sim").is_file() for b in builds):
        print("switched build of an equal copy reused", flush=True)
        shutil.rmtree(fresh)
    else:
        shutil.rmtree(work, ignore_errors=True)
        fresh.rename(work)
        for build in builds:
            if verilate(work, build, out / f"checker_switched_{build}.build.log", jobs) is None:
                print(f"switched {build}: build failed, see "
                      f"{out / f'checker_switched_{build}.build.log'}", flush=True)
                return 1

    def run_base(test):
        build, plusargs = tests[test]
        result = simulate(work, work / f"obj_{build}" / "sim", test, plusargs + FAULT_PLUSARGS,
                          out / f"checker_base_{test}.log")
        clean = result["passed"] and result["first"] is None and result["rc"] == 0
        return clean, (f"base {test}: {'passes, checker silent' if clean else 'FAILS'}"
                       f"{'' if result['first'] is None else ', first assertion ' + result['first']}")

    def run_fault(row):
        name, prop, test = row[:3]
        build, plusargs = tests[test]
        result = simulate(work, work / f"obj_{build}" / "sim", test,
                          plusargs + FAULT_PLUSARGS + [f"+fault_row={numbers[name]}"],
                          out / f"checker_{name}.log", stop_on=prop)
        fired = f"fires {prop} at {result['seen']}" if result["seen"] else f"NOT CAUGHT by {prop}"
        return bool(result["seen"]), (f"{name}: {test} {fired} (first checker assertion "
                                      f"{result['first_checker']}, first assertion {result['first']})")

    ok = True
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        done = [pool.submit(run_base, test) for test in sorted({row[2] for row in rows})]
        done += [pool.submit(run_fault, row) for row in rows]
        for future in concurrent.futures.as_completed(done):
            caught, report = future.result()
            ok &= caught
            print(report, flush=True)
    return 0 if ok else 1


def run_row(out, source, row, tests, builds, jobs):
    """Plant one row's line in its own copy, build, run its test; return (caught, report)."""
    name, prop, test, path, old, new = row
    build, plusargs = tests[test]
    work = out / f"checker_{name}"
    copy_source(source, work)
    if not apply_fault(work, path, old, new):
        return False, f"{name}: line not found once in {path}"
    binary = verilate(work, build, out / f"checker_{name}.build.log", jobs, reuse=builds[build])
    if binary is None:
        return False, f"{name}: build failed, see {out / f'checker_{name}.build.log'}"
    result = simulate(work, binary, test, plusargs + FAULT_PLUSARGS, out / f"checker_{name}.log",
                      stop_on=prop)
    shutil.rmtree(work / f"obj_{build}", ignore_errors=True)
    fired = f"fires {prop} at {result['seen']}" if result["seen"] else f"NOT CAUGHT by {prop}"
    return bool(result["seen"]), (f"{name}: {test} {fired} (first checker assertion "
                                  f"{result['first_checker']}, first assertion {result['first']})")


def run_checker(out, only, commit, jobs, parallel, separate):
    out.mkdir(parents=True, exist_ok=True)
    source = ROOT
    if commit:
        source = out / f"source_{commit}"
        shutil.rmtree(source, ignore_errors=True)
        source.mkdir(parents=True)
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", commit, "rtl", "dv"],
                                 stdout=subprocess.PIPE, check=True)
        subprocess.run(["tar", "-x", "-C", str(source)], input=archive.stdout, check=True)
    listed = read_rows(source / "dv" / "formal" / "checker_faults.txt")
    table = {row[0]: row for row in listed}
    for name in only:
        if name not in table:
            print(f"{name}: no such row in checker_faults.txt", flush=True)
            return 1
    # named rows run in the order given, so the rows of interest can go first
    rows = [table[name] for name in only] if only else listed
    tests = test_table(source)
    for row in rows:
        if row[2] not in tests:
            print(f"{row[0]}: test {row[2]} is not in the test lists", flush=True)
            return 1
    if not separate:
        return run_switched(out, source, listed, rows, tests, jobs, parallel)

    # Unfaulted build of each needed build, and its tests must pass with a silent checker. A
    # base copy equal to the source keeps its build.
    base = out / "checker_base"
    reuse_base = same_source(source, base)
    if not reuse_base:
        copy_source(source, base)
    builds = {}
    ok = True
    for build in sorted({tests[row[2]][0] for row in rows}):
        if reuse_base and (base / f"obj_{build}" / "sim").is_file():
            print(f"base {build}: build of an equal copy reused", flush=True)
            builds[build] = base / f"obj_{build}"
            continue
        binary = verilate(base, build, out / f"checker_base_{build}.build.log", jobs)
        if binary is None:
            print(f"base {build}: build failed, see {out / f'checker_base_{build}.build.log'}",
                  flush=True)
            return 1
        builds[build] = base / f"obj_{build}"

    def run_base(test):
        build, plusargs = tests[test]
        result = simulate(base, builds[build] / "sim", test, plusargs + FAULT_PLUSARGS,
                          out / f"checker_base_{test}.log")
        clean = result["passed"] and result["first"] is None and result["rc"] == 0
        return clean, (f"base {test}: {'passes, checker silent' if clean else 'FAILS'}"
                       f"{'' if result['first'] is None else ', first assertion ' + result['first']}")

    # the unfaulted tests, then one copy and build per fault, parallel runs sharing the jobs
    row_jobs = max(1, jobs // parallel)
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        done = [pool.submit(run_base, test) for test in sorted({row[2] for row in rows})]
        done += [pool.submit(run_row, out, source, row, tests, builds, row_jobs) for row in rows]
        for future in concurrent.futures.as_completed(done):
            caught, report = future.result()
            ok &= caught
            print(report, flush=True)
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("names", nargs="*")
    parser.add_argument("--checker", action="store_true",
                        help="top-level tests against the checker faults")
    parser.add_argument("--commit", help="take rtl/ and dv/ from this commit instead of the tree")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs of the checker builds")
    parser.add_argument("--parallel", type=int, default=1, help="checker runs at once")
    parser.add_argument("--separate", action="store_true",
                        help="one copy and build for each checker row instead of one build")
    opts = parser.parse_args()
    out = opts.out.resolve()
    if opts.checker:
        return run_checker(out, opts.names, opts.commit, opts.jobs, opts.parallel, opts.separate)
    return run_proofs(out, opts.names)


if __name__ == "__main__":
    sys.exit(main())
