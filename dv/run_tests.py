#!/usr/bin/env python3
"""Build and run the unit and top-level testbenches, print one summary line."""
import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
             "--x-initial", "unique", "--x-assign", "unique",
             "-O2", "-CFLAGS", "-O1", "--output-split", "20000", "-Irtl", "-j", "4"]
TOP_FILES = {"large": "rtl/mtm_large.f", "small": "rtl/mtm_small.f"}


def read_list(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def build(target, args, log):
    obj = BUILD / target
    obj.mkdir(parents=True, exist_ok=True)
    cmd = VERILATOR + args + ["-Mdir", str(obj), "-o", "sim"]
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0, obj / "sim"


def run(test, binary, plusargs, pass_pattern, log, timeout):
    cmd = [str(binary), "+verilator+rand+reset+2"] + plusargs
    try:
        with open(log, "w") as out:
            result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return test, False, "wall-clock time-out"
    text = Path(log).read_text(errors="replace")
    if result.returncode != 0:
        return test, False, f"exit code {result.returncode}"
    if not re.search(pass_pattern, text, re.M):
        return test, False, "no pass line"
    if re.search(r"^%(Error|Fatal)|assertion .* failed", text, re.M):
        return test, False, "error or assertion in log"
    return test, True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    opts = parser.parse_args()
    BUILD.mkdir(parents=True, exist_ok=True)
    known = set()
    known_file = ROOT / "dv" / "tests" / "known_failures.txt"
    if known_file.exists():
        known = {row[0] for row in read_list(known_file)}

    # collect tests
    jobs = []
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        unit = files.parent.name
        name = f"unit_{unit}"
        jobs.append((name, f"unit_{unit}",
                     ["-f", str(files.relative_to(ROOT)), "--top-module", f"tb_mtm_{unit}"],
                     [], r"^PASS\b"))
    top_list = ROOT / "dv" / "tests" / "top" / "tests.txt"
    missing = [] if top_list.exists() else [("top_test_list", False, f"{top_list} missing")]
    rows = []
    for path in sorted((ROOT / "dv" / "tests" / "top").glob("*.txt")):
        rows += read_list(path)
    for row in rows:
        name, build_name, plusargs = row[0], row[1], row[2:]
        jobs.append((name, f"top_{build_name}",
                     ["-f", TOP_FILES[build_name], "-f", "dv/tb/files.f",
                      "--top-module", "tb_top"],
                     plusargs, rf"^TEST {re.escape(name.split('.')[0])} PASS"))
    if opts.only:
        jobs = [job for job in jobs if re.search(opts.only, job[0])]
    scripts = [("header_map", ["python3", "dv/tests/header/check_header.py"])]
    if opts.only:
        scripts = [s for s in scripts if re.search(opts.only, s[0])]

    # build each binary once
    targets = {}
    for name, target, args, _, _ in jobs:
        targets.setdefault(target, args)
    binaries, broken = {}, {}
    with ThreadPoolExecutor(max_workers=max(1, opts.jobs // 4)) as pool:
        futures = {t: pool.submit(build, t, a, BUILD / f"{t}.build.log")
                   for t, a in targets.items()}
        for target, future in futures.items():
            ok, binary = future.result()
            if ok:
                binaries[target] = binary
            else:
                broken[target] = BUILD / f"{target}.build.log"

    # run
    results = [] if opts.only else missing
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = []
        for name, target, _, plusargs, pattern in jobs:
            if target in broken:
                results.append((name, False, f"build failed, see {broken[target]}"))
                continue
            log = BUILD / f"{name}.log"
            futures.append(pool.submit(run, name, binaries[target], plusargs, pattern, log,
                                       opts.timeout))
        results += [f.result() for f in futures]

    # script checks
    for name, cmd in scripts:
        log = BUILD / f"{name}.log"
        with open(log, "w") as out:
            result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        text = log.read_text()
        ok = result.returncode == 0 and re.search(r"^PASS$", text, re.M)
        results.append((name, bool(ok), "" if ok else "mismatch or error"))

    passed = failed = 0
    unexpected = []
    for name, ok, why in sorted(results):
        if ok:
            passed += 1
            print(f"PASS  {name}")
        else:
            failed += 1
            tag = "known" if name in known else "FAIL"
            print(f"{tag:5} {name}: {why} (log build/test/{name}.log)")
            if name not in known:
                unexpected.append(name)
    if known:
        print("known failures, listed in the README: " + ", ".join(sorted(known)))
    print(f"test: {passed} passed, {failed} failed")
    if not results:
        print("no test ran")
        return 1
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
