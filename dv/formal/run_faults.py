#!/usr/bin/env python3
"""Apply each one-line fault of faults.txt to a copy of the RTL and expect its proof to fail."""
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent


def main():
    out = Path(sys.argv[1]).resolve()
    only = sys.argv[2:]
    caught = 0
    rows = [shlex.split(line) for line in (HERE / "faults.txt").read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    rows = [row for row in rows if not only or row[0] in only]
    for name, task, path, old, new in rows:
        work = out / f"fault_{name}"
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        shutil.copytree(HERE, work / "dv" / "formal")
        target = work / path
        text = target.read_text()
        if text.count(old) != 1:
            print(f"{name}: line not found once in {path}")
            return 1
        target.write_text(text.replace(old, new))
        log = out / f"fault_{name}.log"
        with open(log, "w") as handle:
            result = subprocess.run(["sby", "-f", "-d", str(work / "run"), "mtm_formal.sby", task],
                                    cwd=work / "dv" / "formal", stdout=handle,
                                    stderr=subprocess.STDOUT)
        failed = "DONE (FAIL" in log.read_text()
        caught += failed
        print(f"{name}: {task} {'fails as expected' if failed else 'NOT CAUGHT'} (rc {result.returncode})")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
