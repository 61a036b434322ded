#!/usr/bin/env python3
"""Run a hot-spot test over several seeds on one large build, replay each offered trace through
the ideal buffers and fail unless every seed keeps the loss with the pool at most half the loss
without it, in frames and in bytes."""
import argparse
import importlib.util
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TARGET = 0.5
SUMMARY = re.compile(r"^HOTSPOT(\d+) (\d+) cycles per run: frame loss ([\d.]+)% without pool, "
                     r"([\d.]+)% with pool, byte loss ([\d.]+)% without, ([\d.]+)% with, "
                     r"ratio ([\d.]+) \(frames\) ([\d.]+) \(bytes\)", re.M)
ENDED = re.compile(r"TEST (\S+) (PASS|FAIL)")
ERROR = re.compile(r"^ERROR cycle \d+: (.*)$", re.M)


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def build(runner, build_root, jobs):
    """The large top build of the test runner, with its flags and steps."""
    obj = build_root / "top_large"
    log = build_root / "top_large.build.log"
    args = ["-f", runner.TOP_FILES["large"], "-f", "dv/tb/files.f", "--top-module", "tb_top"]
    ok, _ = runner.verilate_model(obj, args, log, "tb_top")
    if ok:
        # the test sequences compile on one core beside the rest, as in the test runner
        with ThreadPoolExecutor(max_workers=2) as pool:
            parts = [pool.submit(runner.compile_part, obj, "tb_top", log, cores, part)
                     for part, cores in (("compile", max(1, jobs - 1)), ("sequences", 1))]
            ok = all(part.result()[0] for part in parts)
    if ok:
        ok, _ = runner.compile_part(obj, "tb_top", log, 1, "link")
    if not ok:
        raise SystemExit(f"build failed, see {log}")
    return obj / "sim"


def run_seed(binary, bias, seed, out, extra, timeout):
    log = out / f"hotspot{bias}_seed{seed}.log"
    trace = out / f"hotspot{bias}_seed{seed}.trace"
    cmd = [str(binary), "+verilator+rand+reset+2", f"+test=hotspot{bias}",
           f"+verilator+seed+{seed}", f"+hotspot_trace={trace}"] + extra
    start = time.monotonic()
    with open(log, "w") as stream:
        try:
            code = subprocess.run(cmd, stdout=stream, stderr=subprocess.STDOUT, cwd=ROOT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    return seed, code, time.monotonic() - start, log, trace


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bias", type=int, required=True, choices=(4, 8))
    parser.add_argument("--seeds", type=int, default=5)
    parser.add_argument("--first", type=int, default=1, help="first seed")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-dir", type=Path, default=Path("build/test"))
    parser.add_argument("--out", type=Path, default=Path("build/hotspot"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--no-build", action="store_true", help="use the existing binary")
    parser.add_argument("plusargs", nargs="*", help="more plusargs for every run, e.g. +cycles=N")
    opts = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    build_root = (ROOT / opts.build_dir).resolve()
    out = (ROOT / opts.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    runner = load_runner()
    binary = build_root / "top_large" / "sim"
    if not opts.no_build:
        binary = build(runner, build_root, opts.jobs)
    if not binary.exists():
        raise SystemExit(f"no binary at {binary}")

    with ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        runs = list(pool.map(lambda seed: run_seed(binary, opts.bias, seed, out, opts.plusargs,
                                                   opts.timeout),
                             range(opts.first, opts.seeds + 1)))

    failed = []
    print(f"hotspot{opts.bias}: target ratio at most {TARGET} in frames and in bytes")
    print(f"{'seed':>4} {'cycles':>7} {'frames off %':>12} {'on %':>6} {'bytes off %':>11} "
          f"{'on %':>6} {'ratio frames':>12} {'bytes':>6} {'sim cycles':>10} {'wall s':>7}  verdict")
    for seed, code, wall, log, trace in runs:
        text = log.read_text(errors="replace")
        summary = SUMMARY.search(text)
        ended = ENDED.search(text)
        cycles = runner.cycles(log)
        reasons = []
        if code is None:
            reasons.append("time-out")
        if summary is None:
            reasons.append("no HOTSPOT line")
            print(f"{seed:4}  {'':70}  FAIL ({', '.join(reasons)}, log {log})")
            failed.append(seed)
            continue
        run, off, on, off_bytes, on_bytes, ratio, ratio_bytes = (
            float(value) for value in summary.groups()[1:])
        if ratio > TARGET:
            reasons.append(f"frame ratio {ratio:.3f}")
        if ratio_bytes > TARGET:
            reasons.append(f"byte ratio {ratio_bytes:.3f}")
        # a failing test must fail on the ratio alone, any other error is a failure of its own
        errors = [line for line in ERROR.findall(text) if "is more than half" not in line]
        if ended is None:
            reasons.append("no verdict line")
        elif ended.group(2) == "FAIL" and errors:
            reasons.append(f"{len(errors)} errors, the first: {errors[0]}")
        elif ended.group(2) == "PASS" and code != 0:
            reasons.append(f"exit code {code}")
        verdict = "PASS" if not reasons else "FAIL (" + ", ".join(reasons) + ")"
        print(f"{seed:4} {int(run):7} {off:12.2f} {on:6.2f} {off_bytes:11.2f} {on_bytes:6.2f} "
              f"{ratio:12.3f} {ratio_bytes:6.3f} {cycles or 0:10} {wall:7.0f}  {verdict}")
        if reasons:
            failed.append(seed)
        for line in text.splitlines():
            if line.startswith(f"hotspot{opts.bias} pool"):
                print(f"     {line}")
        if trace.exists():
            ideal = subprocess.run([sys.executable, str(Path(__file__).with_name("ideal_buffer.py")),
                                    str(trace)], capture_output=True, text=True)
            print("\n".join("     " + line for line in ideal.stdout.splitlines()))
            if ideal.returncode != 0:
                print(f"     ideal buffer replay failed: {ideal.stderr.strip()}")
                failed.append(seed)
        else:
            print(f"     no trace at {trace}")
            failed.append(seed)

    if failed:
        print(f"hotspot{opts.bias}: FAIL on seeds {', '.join(str(s) for s in sorted(set(failed)))}")
        return 1
    print(f"hotspot{opts.bias}: PASS on seeds {opts.first} to {opts.seeds}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
