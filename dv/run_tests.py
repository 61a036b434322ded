#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches, print one summary line."""
import argparse
import importlib.util
import os
import queue
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# Gate optimization is left out. It takes three quarters of the verilation of a top build, which
# starts the longest chain, and the models run only about 6% slower without it.
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
             "--x-initial", "unique", "--x-assign", "unique", "-O2", "-fno-gate",
             "--output-split", "20000", "-Irtl"]
CXX_OPT = "-O1"
# test sequences are inlined into initial processes of many thousand lines, which gcc takes
# many minutes to optimize and which cost little at run time. Without exceptions gcc skips the
# lowering of their cleanups, about a third of its time there, and a sequence neither throws nor
# catches (gcc would refuse it).
CXX_SEQUENCE_OPT = "-O0 -fno-exceptions"
FUNCTION = re.compile(r"^\S.*\) \{$")
TOP_FILES = {"large": "rtl/mtm_large.f", "small": "rtl/mtm_small.f"}
BUILD_STEPS = (".verilate", ".compile", ".sequences", ".link")
SECONDS_FILE = ROOT / "dv" / "tests" / "run_seconds.txt"
REGRESS_LIST = ROOT / "dv" / "tests" / "regress.txt"
SEED_ARG = re.compile(r"^\+verilator\+seed\+\d+$")
# line, branch and cover-point counting, set by --coverage
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
coverage_on = False
CYCLES = re.compile(r"\((\d+) cycles\)|^(?:ERROR )?cycle (\d+):", re.M)


def unit_args(test):
    unit = test.removeprefix("unit_")
    return ["-f", f"dv/unit/{unit}/files.f", "--top-module", f"tb_mtm_{unit}"]


def unit_top(test):
    return f"tb_mtm_{test.removeprefix('unit_')}"


def load_mutants():
    spec = importlib.util.spec_from_file_location("mutants", ROOT / "dv" / "mutants" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


class Task:
    def __init__(self, name, cores, seconds, action, after=(), kind="run"):
        self.name = name
        self.cores = cores
        self.seconds = seconds
        self.action = action
        self.after = tuple(after) if isinstance(after, (list, tuple)) else \
            (() if after is None else (after,))
        self.kind = kind
        self.children = []
        self.rank = seconds
        self.wall = None
        self.cpu = 0.0
        self.result = None


def schedule(tasks, cores):
    """Run tasks on a pool of cores, the longest remaining chain first."""
    for task in tasks:
        for parent in task.after:
            parent.children.append(task)
    for task in reversed(tasks):
        task.rank = task.seconds + max((child.rank for child in task.children), default=0)

    done = queue.Queue()

    def work(task):
        start = time.monotonic()
        failed = [parent for parent in task.after if not parent.result[0]]
        if failed:
            task.result = failed[0].result
        else:
            try:
                *task.result, task.cpu = task.action()
            except Exception as error:
                task.result = (False, f"runner error: {error}")
        task.wall = time.monotonic() - start
        done.put(task)

    # a compile may start on one free core and take more, so no core idles
    waiting = sorted(tasks, key=lambda t: -t.rank)
    running = 0
    free = cores
    while waiting or running:
        for task in list(waiting):
            if free <= 0:
                break
            if any(parent.wall is None for parent in task.after):
                continue
            waiting.remove(task)
            free -= min(task.cores, cores)
            running += 1
            threading.Thread(target=work, args=(task,), daemon=True).start()
        task = done.get()
        running -= 1
        free += min(task.cores, cores)


def make_env():
    # the runner may sit under make -j, whose jobserver must not reach the model builds
    env = dict(os.environ)
    for key in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(key, None)
    return env


def call(cmd, log, mode="w", timeout=None, **options):
    """Return the exit code, whether the time ran out, and the CPU seconds of the command and
    of every process it waited for."""
    expired = threading.Event()
    with open(log, mode) as out:
        process = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, **options)

        def stop():
            expired.set()
            process.kill()
        timer = threading.Timer(timeout, stop) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, expired.is_set(), usage.ru_utime + usage.ru_stime


def verilate(obj, args, log):
    obj.mkdir(parents=True, exist_ok=True)
    flags = VERILATOR + (COVERAGE_FLAGS if coverage_on else [])
    code, _, cpu = call(flags + args + ["-Mdir", str(obj), "-o", "sim"], log, cwd=ROOT)
    # a mutant build copies these objects and must verilate them with the same flags
    marker = obj / "mtm_coverage"
    if coverage_on:
        marker.touch()
    else:
        marker.unlink(missing_ok=True)
    return code == 0, cpu


def verilate_model(obj, args, log, top):
    ok, cpu = verilate(obj, args, log)
    if ok:
        prepare_model(obj, top)
    return ok, cpu


def sequence_share(cpp):
    total = initial = 0
    inside = False
    with open(cpp, errors="replace") as lines:
        for line in lines:
            if FUNCTION.match(line):
                inside = "___eval_initial__" in line
            total += 1
            initial += inside
    return initial / max(total, 1)


def prepare_model(obj, top):
    """Write the optimization rules of the model, and the goal mtm_rest for every object but
    the test sequences."""
    # code that runs once at time zero stays unoptimized, as verilator has it by default
    rules = [f"OPT_FAST := {CXX_OPT}", "OPT_SLOW := -O0", f"OPT_GLOBAL := {CXX_OPT}"]
    sequences = sorted((cpp for cpp in obj.glob(f"V{top}*.cpp") if sequence_share(cpp) > 0.5),
                       key=lambda cpp: -cpp.stat().st_size)
    for cpp in sequences:
        # gcc refuses a precompiled header built at another level
        rules += [f"{cpp.stem}.o: private OPT_FAST := {CXX_SEQUENCE_OPT}",
                  f"{cpp.stem}.o: private OPT_SLOW := {CXX_SEQUENCE_OPT}",
                  f"{cpp.stem}.o: private VK_PCH_I_FAST :=",
                  f"{cpp.stem}.o: private VK_PCH_I_SLOW :="]
    objects = " ".join(f"{cpp.stem}.o" for cpp in sequences)
    rules += [".PHONY: mtm_rest",
              f"mtm_rest: $(filter-out {objects},$(VK_OBJS) $(VK_GLOBAL_OBJS) $(VK_USER_OBJS))"]
    (obj / "mtm_opt.mk").write_text("\n".join(rules) + "\n")
    (obj / "sim").unlink(missing_ok=True)
    return [f"{cpp.stem}.o" for cpp in sequences]


def make_model(obj, top, log, cores, goals):
    code, _, cpu = call(["make", "-C", str(obj), "-f", f"V{top}.mk", "-f", "mtm_opt.mk",
                         "-j", str(cores)] + goals, log, "a", env=make_env())
    return code == 0, cpu


def compile_part(obj, top, log, cores, part):
    """One of three steps: the headers and every object but the test sequences ("compile"),
    beside it the sequences, then the link."""
    headers = [f"V{top}__pch.h.fast.gch", f"V{top}__pch.h.slow.gch"]
    if part == "compile":
        ok, cpu = make_model(obj, top, log, cores, headers)
        if not ok:
            return False, cpu
        ok, more = make_model(obj, top, log, cores, ["mtm_rest"])
        return ok, cpu + more
    # the sequences read no precompiled header, so a header built after them must not make
    # them stale
    keep = [option for header in headers for option in ("-o", header)]
    if part == "sequences":
        goals = [line.split(":")[0] for line in (obj / "mtm_opt.mk").read_text().splitlines()
                 if "private OPT_FAST" in line]
        if not goals:
            return True, 0.0
        return make_model(obj, top, log, cores, keep + goals)
    ok, cpu = make_model(obj, top, log, cores, keep + ["default"])
    return ok and (obj / "sim").exists(), cpu


def compile_model(obj, top, log, cores):
    """Compile and link the model in one go."""
    sequences = prepare_model(obj, top)

    # headers, then the sequences ahead of the rest
    steps = [[f"V{top}__pch.h.fast.gch", f"V{top}__pch.h.slow.gch"], sequences + ["default"]]
    total = 0.0
    for goals in steps:
        ok, cpu = make_model(obj, top, log, cores, goals)
        total += cpu
        if not ok:
            return False, total
    return (obj / "sim").exists(), total


def run(binary, plusargs, pass_pattern, log, timeout):
    cmd = [str(binary), "+verilator+rand+reset+2"] + plusargs
    # Each run writes its counts beside its log, so a mutant's never mix with the tests'. The
    # counts of an earlier run are removed first, because the report merges every file it finds.
    counts = Path(log).with_suffix(".dat")
    counts.unlink(missing_ok=True)
    if coverage_on:
        cmd.append(f"+verilator+coverage+file+{counts}")
    code, expired, cpu = call(cmd, log, timeout=timeout, cwd=ROOT)
    text = Path(log).read_text(errors="replace")
    if expired:
        return False, "wall-clock time-out", cpu
    if code != 0:
        return False, f"exit code {code}", cpu
    if not re.search(pass_pattern, text, re.M):
        return False, "no pass line", cpu
    if re.search(r"^%(Error|Fatal)|assertion .* failed", text, re.M):
        return False, "error or assertion in log", cpu
    return True, "", cpu


def script(cmd, log):
    code, _, cpu = call(cmd, log, cwd=ROOT)
    ok = code == 0 and re.search(r"^PASS$", log.read_text(), re.M)
    return bool(ok), "" if ok else "mismatch or error", cpu


def outcome(ok, cpu, why):
    return ok, "" if ok else why, cpu


def cycles(log):
    if not log.exists():
        return None
    found = CYCLES.findall(log.read_text(errors="replace"))
    return int(found[-1][0] or found[-1][1]) if found else None


def seeded_rows(rows, count, first):
    """Each test of the regress list on both builds, once per seed, the earlier seeds first."""
    by_name = {row[0]: row for row in rows}
    seeded = []
    for (base, *_) in read_list(REGRESS_LIST):
        if base not in by_name:
            sys.exit(f"{REGRESS_LIST}: no top-level test {base}")
        # a test without a row of its own on the small build takes the large build's arguments
        for build, name in (("large", base), ("small", f"{base}.small")):
            row = by_name.get(name, by_name[base])
            plusargs = [arg for arg in row[2:] if not SEED_ARG.match(arg)]
            for seed in range(first, first + count):
                seeded.append((seed - first, [f"{name}@{seed}", build] + plusargs +
                                              [f"+verilator+seed+{seed}"]))
    return [row for _, row in sorted(seeded, key=lambda item: item[0])]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores for builds and runs together")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--build-dir", default=os.environ.get("MTM_BUILD_DIR", "build/test"),
                        help="build and log folder (default MTM_BUILD_DIR or build/test)")
    parser.add_argument("--mutants", type=Path, metavar="DIR",
                        help="also run the mutants of dv/mutants/table.tsv on the unit builds, "
                        "scratch and logs in DIR")
    parser.add_argument("--mutant-ids", nargs="+", metavar="ID", help="only these mutants")
    parser.add_argument("--mutants-pending", type=Path, metavar="FILE",
                        help="leaves out the mutants listed in FILE, each with its reason")
    parser.add_argument("--seeds", type=int, metavar="N",
                        help="run only the tests of dv/tests/regress.txt, on both builds with N "
                        "seeds each")
    parser.add_argument("--seed-start", type=int, default=1001, metavar="SEED",
                        help="first seed of --seeds (default 1001)")
    parser.add_argument("--coverage", action="store_true",
                        help="builds with line, branch and cover-point counting, one .dat per run")
    opts = parser.parse_args()
    global coverage_on
    coverage_on = opts.coverage
    start = time.monotonic()
    build_root = (ROOT / opts.build_dir).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    log_dir = os.path.relpath(build_root, ROOT)
    known = set()
    known_file = ROOT / "dv" / "tests" / "known_failures.txt"
    if known_file.exists():
        known = {row[0] for row in read_list(known_file)}

    # wall seconds of an earlier run order the work, and a new test counts as long
    estimate = {}
    if SECONDS_FILE.exists():
        estimate = {row[0]: float(row[1]) for row in read_list(SECONDS_FILE)}

    def longest(step=None):
        found = [value for key, value in estimate.items()
                 if (key.endswith(step) if step else not key.endswith(BUILD_STEPS))]
        return max(found, default=60.0)

    # collect tests
    tests = []
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        name = f"unit_{files.parent.name}"
        if not opts.seeds:
            tests.append((name, name, unit_args(name), [], r"^PASS\b"))
    top_list = ROOT / "dv" / "tests" / "top" / "tests.txt"
    missing = [] if top_list.exists() else [("top_test_list", False, f"{top_list} missing")]
    rows = []
    for path in sorted((ROOT / "dv" / "tests" / "top").glob("*.txt")):
        rows += read_list(path)
    if opts.seeds:
        rows = seeded_rows(rows, opts.seeds, opts.seed_start)
    # a seeded run is named test@seed
    for row in rows:
        name, build_name, plusargs = row[0], row[1], row[2:]
        base = name.split("@")[0]
        tests.append((name, f"top_{build_name}",
                      ["-f", TOP_FILES[build_name], "-f", "dv/tb/files.f",
                       "--top-module", "tb_top"],
                      plusargs, rf"^TEST {re.escape(base.split('.')[0])} PASS"))
    arguments = {name: (target, plusargs) for name, target, _, plusargs, _ in tests}
    # the unit tests are the unfaulted base of their mutants
    mutants, faults, waived = None, [], {}
    if opts.mutants:
        mutants = load_mutants()
        faults = mutants.read_table()
        if opts.mutant_ids:
            faults = [row for row in faults if row["id"] in opts.mutant_ids]
        if opts.mutants_pending:
            if not opts.mutants_pending.is_file():
                print(f"{opts.mutants_pending} missing")
                return 1
            pending = mutants.read_notes(opts.mutants_pending)
            unknown = sorted(set(pending) - {row["id"] for row in mutants.read_table()})
            if unknown or not all(pending.values()):
                print(f"{opts.mutants_pending}: unknown rows {unknown} or a row without reason")
                return 1
            faults = [row for row in faults if row["id"] not in pending]
            print(f"mutants left out, listed in {opts.mutants_pending}: " + ", ".join(pending))
        waived = mutants.read_notes()
        if len(waived) > mutants.MAX_WAIVERS:
            print(f"{len(waived)} mutant waivers, at most {mutants.MAX_WAIVERS} are allowed")
            return 1
        mutant_out = opts.mutants.resolve()
        mutant_out.mkdir(parents=True, exist_ok=True)
    bases = {row["test"] for row in faults}
    if opts.only:
        tests = [test for test in tests if re.search(opts.only, test[0]) or test[0] in bases]
    scripts = [("header_map", ["python3", "dv/tests/header/check_header.py"])]
    if opts.seeds:
        scripts = []
    if opts.only:
        scripts = [s for s in scripts if re.search(opts.only, s[0])]

    # one build per binary, then its runs
    tasks, builds = [], {}
    compile_cores = max(1, min(4, opts.jobs))
    steps = {}
    for name, target, args, plusargs, pattern in tests:
        if target not in builds:
            obj = build_root / target
            top = args[args.index("--top-module") + 1]
            log = build_root / f"{target}.build.log"
            why = f"build failed, see {log_dir}/{target}.build.log"

            def step(part, cores, after, obj=obj, top=top, log=log, why=why, target=target):
                return Task(f"{target}.{part}", cores,
                            estimate.get(f"{target}.{part}", longest(f".{part}")),
                            lambda: outcome(*compile_part(obj, top, log, cores, part), why),
                            after, kind="build")

            # the test sequences compile on one core beside the rest of the model
            first = Task(f"{target}.verilate", 1,
                         estimate.get(f"{target}.verilate", longest(".verilate")),
                         lambda obj=obj, args=args, log=log, top=top, why=why:
                         outcome(*verilate_model(obj, args, log, top), why),
                         kind="build")
            rest = step("compile", compile_cores, first)
            sequences = step("sequences", 1, first)
            builds[target] = step("link", 1, (rest, sequences))
            steps[target] = (first, rest, sequences, builds[target])
            tasks += steps[target]
        seconds = estimate.get(name.split("@")[0], longest())
        if "@" in name:
            seconds += 1e6 * (opts.seeds - (int(name.split("@")[1]) - opts.seed_start))
        tasks.append(Task(name, 1, seconds,
                          lambda obj=build_root / target, plusargs=plusargs, pattern=pattern,
                          log=build_root / f"{name}.log":
                          run(obj / "sim", plusargs, pattern, log, opts.timeout),
                          builds[target]))
    for name, cmd in scripts:
        tasks.append(Task(name, 1, estimate.get(name, 1.0),
                          lambda cmd=cmd, log=build_root / f"{name}.log": script(cmd, log)))

    # a mutant starts from the objects of its unit build beside the unfaulted run, and counts
    # only if that run passes
    outcomes = {}
    unit_runs = {task.name: task for task in tasks if task.kind == "run"}

    def mutant(row):
        result, why, line, cpu = mutants.run_mutant(mutant_out, row, build_root / row["test"],
                                                    opts.timeout, waived)
        outcomes[row["id"]] = (result, why, line)
        return result in ("killed", "equivalent", "waived"), f"{result}, {why}", cpu

    for row in faults:
        if row["test"] not in unit_runs:
            outcomes[row["id"]] = ("error", f"no unit test {row['test']}", row["line"])
            continue
        tasks.append(Task(f"mutant_{row['id']}", 1, estimate.get(f"mutant_{row['id']}", 60.0),
                          lambda row=row: mutant(row), builds[row["test"]], kind="mutant"))
    schedule(tasks, max(1, opts.jobs))

    # results with cycles, wall and CPU seconds, then the build steps
    results = [] if opts.only else [(name, ok, why, None) for name, ok, why in missing]
    for task in tasks:
        if task.kind == "run":
            ran = all(parent.result[0] for parent in task.after)
            results.append((task.name, *task.result, task if ran else None))
    passed = failed = 0
    unexpected = []
    for name, ok, why, task in sorted(results, key=lambda result: result[0]):
        figures = ""
        if task is not None:
            count = cycles(build_root / f"{name}.log")
            figures = f"  {count:,} cycles" if count is not None else ""
            figures += f"  {task.wall:.0f} s (cpu {task.cpu:.0f} s)"
        if ok:
            passed += 1
            print(f"PASS  {name}{figures}")
        else:
            failed += 1
            tag = "known" if name.split("@")[0] in known else "FAIL"
            print(f"{tag:5} {name}: {why}{figures} (log {log_dir}/{name}.log)")
            if "@" in name:
                target, plusargs = arguments[name]
                seed = name.split("@")[1]
                print(f"      rerun: python3 dv/run_tests.py --seeds 1 --seed-start {seed} "
                      f"--only '^{re.escape(name)}$' --jobs 2 --build-dir {log_dir}")
                print(f"      or: {log_dir}/{target}/sim +verilator+rand+reset+2 "
                      + " ".join(plusargs))
            if name.split("@")[0] not in known:
                unexpected.append(name)
    if mutants:
        tally = dict.fromkeys(mutants.RESULTS, 0)
        for row in faults:
            task = next((t for t in tasks if t.name == f"mutant_{row['id']}"), None)
            base = unit_runs.get(row["test"])
            if base is not None and not base.result[0]:
                outcomes[row["id"]] = ("error", f"{row['test']} does not pass without the "
                                       f"mutant", row["line"])
            elif row["id"] not in outcomes:
                outcomes[row["id"]] = ("error", task.result[1], row["line"])
            result, why, line = outcomes[row["id"]]
            tally[result] += 1
            figures = f", {task.wall:.0f} s (cpu {task.cpu:.0f} s)" if task and task.wall else ""
            shown = result.upper() if result in ("survived", "error") else result
            print(f"{row['id']} {row['unit']:9} {row['file']}:{line} {row['test']}: "
                  f"{shown} ({why}{figures})")
            if result in ("survived", "error"):
                unexpected.append(row["id"])
        print("mutants: " + ", ".join(f"{tally[name]} {name}" for name in mutants.RESULTS) +
              f" of {len(faults)}")
    for target, parts in steps.items():
        done = [f"{task.name.rsplit('.', 1)[1]} {task.wall:.0f} s (cpu {task.cpu:.0f} s)"
                for task in parts if task.wall is not None]
        if done:
            print(f"build {target}: " + ", ".join(done))
    cpu = sum(task.cpu for task in tasks)
    print(f"wall time {time.monotonic() - start:.0f} s (cpu {cpu:.0f} s) on {opts.jobs} cores")
    (build_root / "run_seconds.txt").write_text(
        "".join(f"{task.name} {task.wall:.0f}\n" for task in tasks if task.wall is not None))

    if known:
        print("known failures, listed in the README: " + ", ".join(sorted(known)))
    print(f"test: {passed} passed, {failed} failed")
    if not results:
        print("no test ran")
        return 1
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
