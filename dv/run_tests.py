#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches, print one summary line."""
import argparse
import os
import queue
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
             "--x-initial", "unique", "--x-assign", "unique", "-O2", "--output-split", "20000",
             "-Irtl"]
CXX_OPT = "-O1"
# test sequences are inlined into initial processes of many thousand lines, which gcc takes
# many minutes to optimize and which cost little at run time
CXX_SEQUENCE_OPT = "-O0"
FUNCTION = re.compile(r"^\S.*\) \{$")
TOP_FILES = {"large": "rtl/mtm_large.f", "small": "rtl/mtm_small.f"}
BUILD_STEPS = (".verilate", ".compile")
SECONDS_FILE = ROOT / "dv" / "tests" / "run_seconds.txt"
CYCLES = re.compile(r"\((\d+) cycles\)|^(?:ERROR )?cycle (\d+):", re.M)


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


class Task:
    def __init__(self, name, cores, seconds, action, after=None, kind="run"):
        self.name = name
        self.cores = cores
        self.seconds = seconds
        self.action = action
        self.after = after
        self.kind = kind
        self.children = []
        self.rank = seconds
        self.wall = None
        self.cpu = 0.0
        self.result = None


def schedule(tasks, cores):
    """Run tasks on a pool of cores, the longest remaining chain first."""
    for task in tasks:
        if task.after is not None:
            task.after.children.append(task)
    for task in reversed(tasks):
        task.rank = task.seconds + max((child.rank for child in task.children), default=0)

    done = queue.Queue()

    def work(task):
        start = time.monotonic()
        if task.after is not None and not task.after.result[0]:
            task.result = task.after.result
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
            if task.after is not None and task.after.wall is None:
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
    code, _, cpu = call(VERILATOR + args + ["-Mdir", str(obj), "-o", "sim"], log, cwd=ROOT)
    return code == 0, cpu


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


def compile_model(obj, top, log, cores):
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
    (obj / "mtm_opt.mk").write_text("\n".join(rules) + "\n")
    (obj / "sim").unlink(missing_ok=True)

    # headers, then the sequences ahead of the rest
    steps = [[f"V{top}__pch.h.fast.gch", f"V{top}__pch.h.slow.gch"],
             [f"{cpp.stem}.o" for cpp in sequences] + ["default"]]
    total = 0.0
    for goals in steps:
        code, _, cpu = call(["make", "-C", str(obj), "-f", f"V{top}.mk", "-f", "mtm_opt.mk",
                             "-j", str(cores)] + goals, log, "a", env=make_env())
        total += cpu
        if code != 0:
            return False, total
    return (obj / "sim").exists(), total


def run(binary, plusargs, pass_pattern, log, timeout):
    cmd = [str(binary), "+verilator+rand+reset+2"] + plusargs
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="cores for builds and runs together")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--build-dir", default=os.environ.get("MTM_BUILD_DIR", "build/test"),
                        help="build and log folder (default MTM_BUILD_DIR or build/test)")
    opts = parser.parse_args()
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
        unit = files.parent.name
        tests.append((f"unit_{unit}", f"unit_{unit}",
                      ["-f", str(files.relative_to(ROOT)), "--top-module", f"tb_mtm_{unit}"],
                      [], r"^PASS\b"))
    top_list = ROOT / "dv" / "tests" / "top" / "tests.txt"
    missing = [] if top_list.exists() else [("top_test_list", False, f"{top_list} missing")]
    rows = []
    for path in sorted((ROOT / "dv" / "tests" / "top").glob("*.txt")):
        rows += read_list(path)
    for row in rows:
        name, build_name, plusargs = row[0], row[1], row[2:]
        tests.append((name, f"top_{build_name}",
                      ["-f", TOP_FILES[build_name], "-f", "dv/tb/files.f",
                       "--top-module", "tb_top"],
                      plusargs, rf"^TEST {re.escape(name.split('.')[0])} PASS"))
    if opts.only:
        tests = [test for test in tests if re.search(opts.only, test[0])]
    scripts = [("header_map", ["python3", "dv/tests/header/check_header.py"])]
    if opts.only:
        scripts = [s for s in scripts if re.search(opts.only, s[0])]

    # one build per binary, then its runs
    tasks, builds = [], {}
    compile_cores = max(1, min(4, opts.jobs))
    for name, target, args, plusargs, pattern in tests:
        if target not in builds:
            obj = build_root / target
            top = args[args.index("--top-module") + 1]
            log = build_root / f"{target}.build.log"
            why = f"build failed, see {log_dir}/{target}.build.log"
            first = Task(f"{target}.verilate", 1,
                         estimate.get(f"{target}.verilate", longest(".verilate")),
                         lambda obj=obj, args=args, log=log, why=why:
                         outcome(*verilate(obj, args, log), why),
                         kind="build")
            builds[target] = Task(f"{target}.compile", compile_cores,
                                  estimate.get(f"{target}.compile", longest(".compile")),
                                  lambda obj=obj, top=top, log=log, why=why:
                                  outcome(*compile_model(obj, top, log, compile_cores), why),
                                  first, kind="build")
            tasks += [first, builds[target]]
        tasks.append(Task(name, 1, estimate.get(name, longest()),
                          lambda obj=build_root / target, plusargs=plusargs, pattern=pattern,
                          log=build_root / f"{name}.log":
                          run(obj / "sim", plusargs, pattern, log, opts.timeout),
                          builds[target]))
    for name, cmd in scripts:
        tasks.append(Task(name, 1, estimate.get(name, 1.0),
                          lambda cmd=cmd, log=build_root / f"{name}.log": script(cmd, log)))
    schedule(tasks, max(1, opts.jobs))

    # results with cycles, wall and CPU seconds, then the build steps
    results = [] if opts.only else [(name, ok, why, None) for name, ok, why in missing]
    for task in tasks:
        if task.kind == "run":
            ran = task.after is None or task.after.result[0]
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
            tag = "known" if name in known else "FAIL"
            print(f"{tag:5} {name}: {why}{figures} (log {log_dir}/{name}.log)")
            if name not in known:
                unexpected.append(name)
    for target, task in builds.items():
        first = task.after
        if first.wall is not None:
            line = f"build {target}: verilate {first.wall:.0f} s (cpu {first.cpu:.0f} s)"
            if first.result[0]:
                line += f", compile {task.wall:.0f} s (cpu {task.cpu:.0f} s)"
            print(line)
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
