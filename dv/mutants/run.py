#!/usr/bin/env python3
"""Apply each mutant of table.tsv to a copy of rtl/ and dv/, build and run its test there."""
import argparse
import concurrent.futures
import filecmp
import importlib.util
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.dont_write_bytecode = True
SECONDS_FILE = ROOT / "dv" / "tests" / "run_seconds.txt"
# a check, an assertion or the cycle watchdog of a testbench prints one of these
CHECK_LINE = re.compile(r"^(?:\[\d+\] )?%(?:Error|Fatal)\b.*|assertion \S+ failed.*", re.M)


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:]]


def read_notes(path):
    notes = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                notes[key] = reason.strip()
    return notes


def copy_source(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv", work / "dv", ignore=shutil.ignore_patterns("__pycache__"))


def apply_mutant(work, row):
    path = work / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    # the RTL moves on after the draw, so a row follows its text to the nearest line that holds it
    found = [i + 1 for i, line in enumerate(lines) if line.count(row["old"]) == 1]
    if not found:
        raise LookupError(f"{row['file']}: the line of {row['id']} is gone")
    number = min(found, key=lambda n: (abs(n - number), n))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return number


def load_runner(work):
    """The test runner of the copy, so that paths, flags and pass lines are the copy's."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{work.name}",
                                                  work / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def unit_args(test):
    unit = test.removeprefix("unit_")
    return ["-f", f"dv/unit/{unit}/files.f", "--top-module", f"tb_mtm_{unit}",
            "--no-skip-identical"]


def build(work, test, log, base=None):
    """Verilate and compile the test in work; with base, keep the objects of unchanged files."""
    runner = load_runner(work)
    obj = work / "obj" / test
    if base is not None:
        shutil.rmtree(obj, ignore_errors=True)
        shutil.copytree(base, obj, symlinks=True)
    ok, cpu = runner.verilate(obj, unit_args(test), log)
    if not ok:
        return None, cpu, runner
    if base is not None:
        # a generated file equal to the base's gets its time back, so make keeps its object
        for path in obj.iterdir():
            old = base / path.name
            if path.suffix in (".cpp", ".h", ".mk") and old.is_file() and \
                    filecmp.cmp(path, old, shallow=False):
                shutil.copystat(old, path)
    ok, more = runner.compile_model(obj, f"tb_mtm_{test.removeprefix('unit_')}", log, 1)
    return (obj if ok else None), cpu + more, runner


def simulate(runner, obj, log, timeout):
    ok, why, cpu = runner.run(obj / "sim", [], r"^PASS\b", log, timeout)
    text = Path(log).read_text(errors="replace") if Path(log).exists() else ""
    if ok:
        return "survived", "test passed", cpu
    if why == "wall-clock time-out":
        return "error", why, cpu
    check = CHECK_LINE.search(text)
    if check:
        line = text[check.start():].split("\n", 1)[0].strip()
        return "killed", line[:120], cpu
    return "error", f"{why}, no check in the log", cpu


def equivalent(out, row, config):
    """Run the eqy configuration of a survivor on the base and mutated RTL."""
    work = out / f"eqy_{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gold")
    shutil.copytree(ROOT / "rtl", work / "gate")
    apply_mutant(work, dict(row, file=row["file"].replace("rtl/", "gate/", 1)))
    shutil.copy(config, work / config.name)
    log = out / f"eqy_{row['id']}.log"
    with open(log, "w") as handle:
        result = subprocess.run(["eqy", "-f", "-d", "run", config.name], cwd=work, stdout=handle,
                                stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    return result.returncode == 0 and re.search(r"Successfully proved designs equivalent", text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path, help="scratch and log folder")
    parser.add_argument("ids", nargs="*", help="only these mutants")
    parser.add_argument("--jobs", type=int, default=2, help="cores, one build or run each")
    parser.add_argument("--timeout", type=int, default=1800, help="wall seconds per run")
    opts = parser.parse_args()
    out = opts.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    rows = read_table(HERE / "table.tsv")
    if opts.ids:
        rows = [row for row in rows if row["id"] in opts.ids]
    waived = read_notes(HERE / "waivers.txt")
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most two are allowed")
        return 1
    estimate = {}
    if SECONDS_FILE.exists():
        for line in SECONDS_FILE.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                estimate[fields[0]] = float(fields[1])

    def cost(test):
        return sum(estimate.get(f"{test}{step}", 60) for step in (".verilate", ".compile", ""))

    lock = threading.Lock()
    cpu_total = [0.0]

    def count(cpu):
        with lock:
            cpu_total[0] += cpu

    # the unfaulted copy builds each test once, and each test must pass there
    tests = sorted({row["test"] for row in rows}, key=lambda test: -cost(test))
    base = out / "base"
    copy_source(base)
    bases = {}

    def base_task(test):
        t0 = time.monotonic()
        obj, cpu, runner = build(base, test, out / f"base_{test}.build.log")
        count(cpu)
        if obj is None:
            return test, None, f"build failed, see {out}/base_{test}.build.log", t0
        result, why, cpu = simulate(runner, obj, out / f"base_{test}.log", opts.timeout)
        count(cpu)
        if result != "survived":
            return test, None, f"fails without a mutant ({why})", t0
        return test, obj, "passes", t0

    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for test, obj, why, t0 in pool.map(base_task, tests):
            bases[test] = obj
            print(f"base {test}: {why} ({time.monotonic() - t0:.0f} s)", flush=True)

    def mutant_task(row):
        t0 = time.monotonic()
        work = out / row["id"]
        if bases[row["test"]] is None:
            return row, "error", f"{row['test']} does not pass without the mutant", t0
        copy_source(work)
        try:
            row = dict(row, line=str(apply_mutant(work, row)))
        except LookupError as error:
            return row, "error", str(error), t0
        log = out / f"{row['id']}.build.log"
        obj, cpu, runner = build(work, row["test"], log, bases[row["test"]])
        count(cpu)
        if obj is None:
            return row, "error", f"build failed, see {log}", t0
        result, why, cpu = simulate(runner, obj, out / f"{row['id']}.log", opts.timeout)
        count(cpu)
        shutil.rmtree(work / "obj", ignore_errors=True)
        return row, result, why, t0

    results = []
    order = sorted(rows, key=lambda row: -cost(row["test"]))
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(mutant_task, row) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, result, why, t0 = future.result()
            if result == "survived":
                config = HERE / "eqy" / f"{row['id']}.eqy"
                if config.exists() and equivalent(out, row, config):
                    result, why = "equivalent", f"eqy proves {config.name}"
                elif config.exists():
                    why = f"eqy does not prove {config.name}, see {out}/eqy_{row['id']}.log"
                elif row["id"] in waived:
                    result, why = "waived", waived[row["id"]]
            results.append((row, result))
            print(f"{row['id']} {row['unit']:9} {row['file']}:{row['line']} {row['test']}: "
                  f"{result.upper() if result in ('survived', 'error') else result} ({why}, "
                  f"{time.monotonic() - t0:.0f} s)", flush=True)

    tally = {}
    for _, result in results:
        tally[result] = tally.get(result, 0) + 1
    print("mutants: " + ", ".join(f"{tally.get(name, 0)} {name}" for name in
                                  ("killed", "equivalent", "waived", "survived", "error")) +
          f" of {len(results)}")
    print(f"wall time {time.monotonic() - start:.0f} s (cpu {cpu_total[0]:.0f} s) "
          f"on {opts.jobs} cores")
    bad = tally.get("survived", 0) + tally.get("error", 0)
    return 1 if bad or any(obj is None for obj in bases.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
