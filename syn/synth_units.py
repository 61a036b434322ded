#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODULE_BLOCK = re.compile(r"^module \\(\S+)\n(.*?)^end\n", re.S | re.M)
CELL_LINE = re.compile(r"^\s+cell \\(\S+) \\(\S+)", re.M)
# names that yosys numbers itself, such as $procmux$1234 (cell types have a single $)
NUMBERED_NAME = re.compile(r"\$[^\s$]*\$\S*")


def read_modules(rtlil):
    modules = {}
    for match in MODULE_BLOCK.finditer(rtlil.read_text()):
        name, body = match.groups()
        modules[name] = {"body": body, "cells": CELL_LINE.findall(body)}
    return modules


def subtree(modules, name, seen=None):
    seen = [] if seen is None else seen
    if name not in seen:
        seen.append(name)
        for kind, _ in modules[name]["cells"]:
            if kind in modules:
                subtree(modules, kind, seen)
    return seen


def unit_path(module, top):
    return module.split(f"${top}.", 1)[1]


def path_pattern(top, path):
    return re.compile(re.escape(f"${top}.{path}") + r"(?=[.\s\"]|$)", re.M)


# Two instances with the same key elaborate to the same logic: their texts agree once the
# instance path is taken out of the module names and the numbered names are renumbered in
# order of appearance.
def unit_key(modules, module, top, salt):
    path = path_pattern(top, unit_path(module, top))
    text = "".join(f"module {path.sub('$UNIT', name)}\n{path.sub('$UNIT', modules[name]['body'])}"
                   for name in subtree(modules, module))
    names = {}
    text = NUMBERED_NAME.sub(lambda match: names.setdefault(match.group(0), f"$N{len(names)}"),
                             text)
    return hashlib.sha256((salt + text).encode()).hexdigest()


SOURCE_ATTRIBUTE = re.compile(r'attribute \\src "([^":]+)')


# The cache key of a unit instance covers every source file its modules come from, the
# packages, include files and top of the file list (which set its parameters), its instance
# path and the salt. A unit whose sources changed can still elaborate to the same logic, so
# the key of its RTLIL (unit_key) is looked up second.
def source_key(modules, module, top, salt, shared):
    files = set(shared)
    for name in subtree(modules, module):
        files.update(SOURCE_ATTRIBUTE.findall(modules[name]["body"]))
    digest = hashlib.sha256((salt + unit_path(module, top)).encode())
    for path in sorted(files):
        digest.update(f"\n{path}\n".encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def shared_sources(file_list, top):
    paths = [line.strip() for line in Path(file_list).read_text().splitlines()
             if line.strip() and not line.startswith(("+", "-", "#", "//"))]
    shared = [path for path in paths
              if path.endswith("_pkg.sv") or Path(path).stem == top]
    shared += [str(path) for path in sorted(Path(paths[0]).parent.glob("*.svh"))]
    return shared


def unit_dir(instance):
    return re.sub(r"[^A-Za-z0-9_]+", "_", instance).strip("_")


def rename_netlist(source, source_path, target, target_path, top):
    text = source.read_text()
    target.write_text(path_pattern(top, source_path).sub(f"${top}.{target_path}", text))


def run_unit(args, module, out_dir):
    out_dir.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with (out_dir / "yosys.out").open("w") as output:
        result = subprocess.run(
            ["yosys", "-q", "-l", str(out_dir / "synth.log"), "-c", args.script, "--",
             str(out_dir), module],
            stdout=output, stderr=subprocess.STDOUT,
            env=dict(os.environ, SYN_READ=str(args.rtlil)))
    seconds = int(time.time() - start)
    (out_dir / "runtime.txt").write_text(f"synth {seconds}\n")
    if result.returncode != 0 or not (out_dir / "netlist.v").is_file():
        print(f"units: {module} failed after {seconds} s, see {out_dir}/synth.log", flush=True)
        return False
    print(f"units: {module} mapped in {seconds} s", flush=True)
    return True


def salt(args):
    parts = [subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout]
    # the unit script and the mapping steps it sources
    for script in (Path(args.script), Path(args.script).parent / "map.tcl"):
        parts.append(script.read_text())
    for name in ("CELL_LIB", "SRAM_LIB", "PERIOD_PS", "MAP_PS"):
        parts.append(f"{name}={os.environ.get(name, '')}")
    return "\n".join(parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtlil", required=True, type=Path)
    parser.add_argument("--script", required=True)
    parser.add_argument("--top", default="mtm_top")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--cache", type=Path)
    parser.add_argument("--sources", help="file list of the build, for the cache key")
    parser.add_argument("--only", help="map only the instances whose path matches, to fill the "
                        "cache ahead of a run")
    args = parser.parse_args()

    modules = read_modules(args.rtlil)
    if args.top not in modules:
        print(f"units: no module {args.top} in {args.rtlil}", file=sys.stderr)
        return 1
    units = [kind for kind, _ in modules[args.top]["cells"] if kind in modules]
    if args.only:
        units = [unit for unit in units if re.search(args.only, unit_path(unit, args.top))]
    if not units:
        print(f"units: {args.top} instantiates no module", file=sys.stderr)
        return 1
    (args.out / "units.txt").write_text("".join(f"{unit}\n" for unit in units))

    # one mapping for each distinct unit, the largest first
    key_salt = salt(args)
    groups = {}
    for unit in units:
        groups.setdefault(unit_key(modules, unit, args.top, key_salt), []).append(unit)
    if args.cache and not args.sources:
        print("units: --cache needs --sources", file=sys.stderr)
        return 1
    shared = shared_sources(args.sources, args.top) if args.cache else []
    size = {key: sum(len(modules[name]["body"]) for name in subtree(modules, members[0]))
            for key, members in groups.items()}
    order = sorted(groups, key=lambda key: size[key], reverse=True)

    # A source edited after the read no longer matches the RTLIL, so the source keys are taken
    # before any mapping starts and only while every source is older than the RTLIL.
    cache_keys = {}
    if args.cache:
        read_time = args.rtlil.stat().st_mtime
        sources = set(shared)
        for name in modules:
            sources.update(SOURCE_ATTRIBUTE.findall(modules[name]["body"]))
        edited = sorted(path for path in sources
                        if Path(path).is_file() and Path(path).stat().st_mtime > read_time)
        for path in edited:
            print(f"units: {path} changed after the read, cache by RTLIL only", flush=True)
        for key, members in groups.items():
            cache_keys[key] = [] if edited else [
                source_key(modules, members[0], args.top, key_salt, shared)]
            cache_keys[key].append(f"rtlil-{key}")

    def map_group(key):
        first = groups[key][0]
        out_dir = args.out / unit_dir(unit_path(first, args.top))
        # by the sources, else by the elaborated logic
        cached = None
        if args.cache:
            keys = cache_keys[key]
            found = [args.cache / name for name in keys if (args.cache / name / "netlist.v").is_file()]
            cached = found[0] if found else args.cache / keys[0]
        if cached and (cached / "netlist.v").is_file():
            out_dir.mkdir(parents=True, exist_ok=True)
            rename_netlist(cached / "netlist.v", (cached / "path.txt").read_text().strip(),
                           out_dir / "netlist.v", unit_path(first, args.top), args.top)
            (out_dir / "runtime.txt").write_text("synth 0\n")
            print(f"units: {first} taken from {cached}", flush=True)
        elif not run_unit(args, first, out_dir):
            return False
        elif cached:
            for name in keys:
                entry = args.cache / name
                entry.mkdir(parents=True, exist_ok=True)
                shutil.copy(out_dir / "netlist.v", entry / "netlist.v.part")
                (entry / "path.txt").write_text(unit_path(first, args.top) + "\n")
                (entry / "netlist.v.part").rename(entry / "netlist.v")
        for other in groups[key][1:]:
            other_dir = args.out / unit_dir(unit_path(other, args.top))
            other_dir.mkdir(parents=True, exist_ok=True)
            rename_netlist(out_dir / "netlist.v", unit_path(first, args.top),
                           other_dir / "netlist.v", unit_path(other, args.top), args.top)
            (other_dir / "runtime.txt").write_text("synth 0\n")
            (other_dir / "same_as.txt").write_text(first + "\n")
        return True

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(map_group, order))
    if not all(results):
        return 1
    print(f"units: {len(units)} instances, {len(groups)} distinct", flush=True)
    (args.out / "netlists.txt").write_text(
        "".join(f"{args.out / unit_dir(unit_path(unit, args.top)) / 'netlist.v'}\n"
                for unit in units))
    return 0


if __name__ == "__main__":
    sys.exit(main())
