#!/usr/bin/env python3
"""Apply each mutant of table.tsv to a copy of rtl/ and dv/, build and run its test there.

The unit builds and runs of dv/run_tests.py are the unfaulted base, so this script hands the
work to the test runner with --mutants.
"""
import argparse
import filecmp
import importlib.util
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.dont_write_bytecode = True
TABLE = HERE / "table.tsv"
WAIVERS = HERE / "waivers.txt"
MAX_WAIVERS = 2
RESULTS = ("killed", "equivalent", "waived", "survived", "error")
# a check, an assertion or the cycle watchdog of a testbench prints one of these
CHECK_LINE = re.compile(r"^(?:\[\d+\] )?%(?:Error|Fatal)\b.*|assertion \S+ failed.*", re.M)


def read_table(path=TABLE):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:]]


def read_notes(path=WAIVERS):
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


def build(work, test, log, base):
    """Verilate and compile the test in work from a copy of the base objects, so that make
    compiles only the files that the fault changed."""
    runner = load_runner(work)
    obj = work / "obj" / test
    shutil.rmtree(obj, ignore_errors=True)
    shutil.copytree(base, obj, symlinks=True)
    runner.coverage_on = (base / "mtm_coverage").exists()
    ok, cpu = runner.verilate(obj, runner.unit_args(test) + ["--no-skip-identical"], log)
    if not ok:
        return None, cpu, runner

    # a generated file equal to the base's gets its time back, so make keeps its object
    for path in obj.iterdir():
        old = base / path.name
        if path.suffix in (".cpp", ".h", ".mk") and old.is_file() and \
                filecmp.cmp(path, old, shallow=False):
            shutil.copystat(old, path)
    ok, more = runner.compile_model(obj, runner.unit_top(test), log, 1)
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
    """Run the eqy or sby proof of a survivor on the product and the mutated RTL."""
    work = out / f"{config.suffix[1:]}_{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gold")
    shutil.copytree(ROOT / "rtl", work / "gate")
    gate = dict(row, file=row["file"].replace("rtl/", "gate/", 1))
    apply_mutant(work, gate)
    shutil.copy(config, work / config.name)
    log = out / f"{work.name}.log"
    if config.suffix == ".eqy":
        cmd = ["eqy", "-f", "-d", "run", config.name]
        passed = r"Successfully proved designs equivalent"
    else:
        # a sequential miter holds both copies in one design, so the mutated module is renamed
        path = work / gate["file"]
        path.write_text(re.sub(r"^module (\w+)", r"module \1_mutant", path.read_text(),
                               count=1, flags=re.M))
        shutil.copy(config.with_name(f"{row['id']}_miter.sv"), work)
        cmd = ["sby", "-f", "-d", "run", config.name]
        passed = r"DONE \(PASS, rc=0\)"
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    return result.returncode == 0 and re.search(passed, text)


def proof_of(row):
    """The equivalence proof of a row, eqy on its partitions or sby on a sequential miter."""
    for config in (HERE / "eqy" / f"{row['id']}.eqy", HERE / "sby" / f"{row['id']}.sby"):
        if config.exists():
            return config
    return None


def run_mutant(out, row, base, timeout, waived):
    """Return the result, its reason, the line the fault went to and the CPU seconds."""
    work = out / row["id"]
    copy_source(work)
    try:
        line = apply_mutant(work, row)
    except LookupError as error:
        return "error", str(error), row["line"], 0.0
    log = out / f"{row['id']}.build.log"
    obj, cpu, runner = build(work, row["test"], log, base)
    if obj is None:
        return "error", f"build failed, see {log}", line, cpu
    result, why, more = simulate(runner, obj, out / f"{row['id']}.log", timeout)
    shutil.rmtree(work, ignore_errors=True)
    if result == "survived":
        config = proof_of(row)
        tool = config.suffix[1:] if config else ""
        if config and equivalent(out, row, config):
            result, why = "equivalent", f"{tool} proves {config.name}"
        elif config:
            why = f"{tool} does not prove {config.name}, see {out}/{tool}_{row['id']}.log"
        elif row["id"] in waived:
            result, why = "waived", waived[row["id"]]
    return result, why, line, cpu + more


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path, help="scratch and log folder")
    parser.add_argument("ids", nargs="*", help="only these mutants")
    parser.add_argument("--jobs", type=int, default=2, help="cores for builds and runs together")
    parser.add_argument("--build-dir", type=Path, help="unit builds of the test runner")
    parser.add_argument("--timeout", type=int, help="wall seconds per run, as in the test runner")
    opts = parser.parse_args()
    rows = read_table()
    if opts.ids:
        rows = [row for row in rows if row["id"] in opts.ids]
    tests = sorted({row["test"] for row in rows})
    cmd = [sys.executable, str(ROOT / "dv" / "run_tests.py"),
           "--only", "^(" + "|".join(tests) + ")$", "--jobs", str(opts.jobs),
           "--mutants", str(opts.out)]
    if opts.ids:
        cmd += ["--mutant-ids"] + opts.ids
    if opts.build_dir:
        cmd += ["--build-dir", str(opts.build_dir)]
    if opts.timeout:
        cmd += ["--timeout", str(opts.timeout)]
    return subprocess.call(cmd, cwd=ROOT)


if __name__ == "__main__":
    sys.exit(main())
