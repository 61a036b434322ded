#!/usr/bin/env python3
"""Compare the register addresses and strides, named fields, reset values, table sizes, queue numbers
and counter indices of sw/mtm_regs.h with the tables and text of doc/interface.rst."""
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# register name in the specification -> header expression, with {p} the port, {i} the entry or
# counter index, {s} the stream and {q} the queue
LOCAL = {
    "ID": "MTM_ID",
    "BUILD": "MTM_BUILD",
    "VERSION": "MTM_VERSION",
    "INGRESS_EN": "MTM_INGRESS_EN",
    "EGRESS_EN": "MTM_EGRESS_EN",
    "POOL_CFG": "MTM_POOL_CFG",
    "POOL_STATUS": "MTM_POOL_STATUS",
    "POOL_WATERMARK": "MTM_POOL_WATERMARK",
    "RING_CFG": "MTM_RING_CFG",
    "RING_STATUS": "MTM_RING_STATUS",
    "RING_WATERMARK": "MTM_RING_WATERMARK",
    "DESC_WATERMARK": "MTM_DESC_WATERMARK",
    "STREAM[s], s = 0 to 63": "MTM_STREAM({s})",
    "QUEUE_WATERMARK[q], q = 0 to 2N - 1": "MTM_QUEUE_WATERMARK({q})",
    "ingress counter i of port p": "MTM_ING_COUNTER({p}, {i})",
    "egress counter i of port p": "MTM_EGR_COUNTER({p}, {i})",
}
GATE = {
    "ENTRY[i], i = 0 to 63": "MTM_GATE_ENTRY({p}, {i})",
    "BASE_LO": "MTM_GATE_BASE_LO({p})",
    "BASE_HI": "MTM_GATE_BASE_HI({p})",
    "CYCLE": "MTM_GATE_CYCLE({p})",
    "LENGTH": "MTM_GATE_LENGTH({p})",
    "CONTROL": "MTM_GATE_CONTROL({p})",
    "STATUS": "MTM_GATE_STATUS({p})",
    "ACT_BASE_LO": "MTM_GATE_ACT_BASE_LO({p})",
    "ACT_BASE_HI": "MTM_GATE_ACT_BASE_HI({p})",
    "ACT_CYCLE": "MTM_GATE_ACT_CYCLE({p})",
    "ACT_LENGTH": "MTM_GATE_ACT_LENGTH({p})",
    "ACT_WINDOW": "MTM_GATE_ACT_WINDOW({p})",
}

# index values at which every address is compared, the first one at the base of each table
SAMPLES = [dict(p=0, i=0, s=0, q=0), dict(p=1, i=1, s=1, q=1), dict(p=7, i=4, s=63, q=31)]

# fields that the tables describe in words, (register, description) -> header macro
WORDED = {
    ("BUILD", "ports"): "MTM_BUILD_PORTS_MASK",
    ("BUILD", "log2 of banks"): "MTM_BUILD_LOG2_BANKS_MASK",
    ("BUILD", "fixed banks per queue"): "MTM_BUILD_FIXED_MASK",
    ("BUILD", "banks per pool segment"): "MTM_BUILD_POOL_SEG_MASK",
    ("STREAM", "maximum length in bytes"): "MTM_STREAM_MAX_LEN_MASK",
    ("STREAM", "enable"): "MTM_STREAM_ENABLE",
    ("ENTRY", "offset in ns"): "MTM_GATE_ENTRY_OFFSET_MASK",
    ("ENTRY", "scheduled open"): "MTM_GATE_ENTRY_SCHED_OPEN",
    ("ENTRY", "best effort open"): "MTM_GATE_ENTRY_BE_OPEN",
}

# registers whose worded fields also have a shift in the header
WORDED_SHIFTS = {"BUILD"}

# table sizes, register -> header macro
COUNTS = {"STREAM": "MTM_STREAM_COUNT", "ENTRY": "MTM_GATE_ENTRY_COUNT"}

WINDOW = re.compile(r"Port p owns the byte addresses (0x[0-9A-Fa-f]+ \+ 0x[0-9A-Fa-f]+p) ")
QUEUES = re.compile(r"best-effort queue p at q = ([^.]+?) and scheduled queue p at q = ([^.]+?)\.")

# reset values that the header names differently from MTM_<register>_RESET
RESET_NAMES = {"ID": "MTM_ID_VALUE", "VERSION": "MTM_VERSION_VALUE"}

# a field written [h:l] NAME or [b] NAME in the local table
FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)\b")
WORDED_FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([a-z][a-z0-9 ]*[a-z0-9])")
TERM = re.compile(r"^(0x[0-9A-Fa-f]+|\d+)?([A-Za-z])?$")


def evaluate(expression, values):
    """Value of a sum of terms such as 0x1000, 0x80p, 4i or N, with the variables given."""
    total = 0
    for term in expression.replace(" ", "").split("+"):
        match = TERM.match(term)
        if not term or not match:
            raise ValueError(f"term {term!r} of {expression!r} not understood")
        factor = int(match.group(1), 0) if match.group(1) else 1
        total += factor * (values[match.group(2)] if match.group(2) else 1)
    return total


def mask(high, low):
    low = high if low == "" else low
    return ((1 << (int(high) + 1)) - 1) & ~((1 << int(low)) - 1)


def table_rows(text, first_header):
    """Yield the cells of every row of the list tables whose first column header is given."""
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        block = re.split(r"\n\n(?=\S)", block)[0]
        rows = re.split(r"\n   \* - ", block)
        if len(rows) < 2 or re.split(r"\n     -", rows[1])[0].strip() != first_header:
            continue
        for row in rows[2:]:
            cells = [" ".join(c.split()) for c in re.split(r"\n     -(?: |$|(?=\n))", row)]
            if len(cells) >= 2:
                yield cells


def header_values(exprs, constants=()):
    """Evaluate header expressions, None for an expression whose macro is not defined. Enum
    constants cannot be tested by the preprocessor, so they are evaluated only when listed in
    constants."""
    source = '#include <stdio.h>\n#include "mtm_regs.h"\nint main(void) {\n'
    for expr in exprs:
        macro = expr.split("(")[0]
        if expr in constants:
            source += f'  printf("%u\\n", (unsigned)({expr}));\n'
        else:
            source += f'#ifdef {macro}\n  printf("%u\\n", (unsigned)({expr}));\n'
            source += f'#else\n  printf("-\\n");\n#endif\n'
    source += "  return 0;\n}\n"
    with tempfile.TemporaryDirectory() as tmp:
        src = Path(tmp) / "values.c"
        exe = Path(tmp) / "values"
        src.write_text(source)
        subprocess.run(["cc", "-Wall", "-Werror", "-I", str(ROOT / "sw"), "-o", str(exe), str(src)],
                       check=True)
        out = subprocess.run([str(exe)], check=True, capture_output=True, text=True).stdout
    return [None if v == "-" else int(v) for v in out.split()]


def local_checks(rows, prefix):
    """Yield (what, header expression, value) for the named fields, reset values and table
    sizes."""
    for cells in rows:
        base = cells[1].split("[")[0]
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", base) or len(cells) < 5:
            continue
        reset = cells[3].replace("_", "")
        if re.fullmatch(r"0x[0-9A-Fa-f]+", reset) and int(reset, 16) != 0:
            name = RESET_NAMES.get(base, f"{prefix}{base}_RESET")
            yield f"{base} reset", name, int(reset, 16)
        for high, low, field in FIELD.findall(cells[4]):
            if low == "":
                yield f"{base}.{field}", f"{prefix}{base}_{field}", 1 << int(high)
            else:
                yield f"{base}.{field} mask", f"{prefix}{base}_{field}_MASK", mask(high, low)
                yield f"{base}.{field} shift", f"{prefix}{base}_{field}_SHIFT", int(low)
        for high, low, words in WORDED_FIELD.findall(cells[4]):
            if (base, words) in WORDED:
                yield f"{base} {words}", WORDED[(base, words)], mask(high, low)
                if base in WORDED_SHIFTS:
                    yield (f"{base} {words} shift", WORDED[(base, words)].replace("_MASK", "_SHIFT"),
                           int(low or high))
        size = re.search(r"= 0 to (\d+)$", cells[1])
        if base in COUNTS and size:
            yield f"{base} entries", COUNTS[base], int(size.group(1)) + 1


# ring banks of each RING_CFG.SIZE value, as the ring bank table names them
RING_SIZES = {"0 (ring off)": "MTM_RING_SIZE_OFF", "N/2": "MTM_RING_SIZE_HALF",
              "N": "MTM_RING_SIZE_FULL"}


def ring_size_checks(text):
    """Yield (what, header macro, SIZE value) from the ring bank table."""
    for cells in table_rows(text, "SIZE"):
        if cells[1] in RING_SIZES:
            yield f"ring of {cells[1]} banks", RING_SIZES[cells[1]], int(cells[0].split()[0])


def counter_checks(text):
    """Yield (what, enum constant, index) from the counter index table."""
    for cells in table_rows(text, "i"):
        for prefix, name in zip(("MTM_ING_", "MTM_EGR_"), cells[1:3]):
            if name:
                yield f"counter {name}", prefix + name.upper(), int(cells[0])


def main():
    text = (ROOT / "doc" / "interface.rst").read_text()
    errors = 0
    window = WINDOW.search(" ".join(text.split()))
    if not window:
        print("gate window address not found in the specification")
        return 1
    spec = {}
    local_rows = list(table_rows(text, "Address"))
    gate_rows = list(table_rows(text, "Offset"))
    for cells in local_rows:
        spec[("local", cells[1])] = lambda v, e=cells[0]: evaluate(e, v)
    for cells in gate_rows:
        spec[("gate", cells[1])] = lambda v, e=cells[0]: evaluate(window.group(1), v) + evaluate(e, v)
    wanted = [("local", n, e) for n, e in LOCAL.items()] + [("gate", n, e) for n, e in GATE.items()]
    missing = [(k, n) for k, n, _ in wanted if (k, n) not in spec]
    for kind, name in missing:
        print(f"register {name} not found in the specification tables")
        errors += 1
    extra = set(spec) - {(k, n) for k, n, _ in wanted}
    for kind, name in sorted(extra):
        print(f"register {name} of the specification has no header check")
        errors += 1
    addresses = [(kind, name, expr.format(**values), values)
                 for values in SAMPLES for kind, name, expr in wanted]
    fields = list(local_checks(local_rows, "MTM_")) + list(local_checks(gate_rows, "MTM_GATE_"))
    for key, macro in WORDED.items():
        if not any(f"{key[0]} {key[1]}" == what for what, _, _ in fields):
            print(f"{key[0]} field '{key[1]}' not found in the specification tables")
            errors += 1

    # SIZE encodings of RING_CFG
    sizes = list(ring_size_checks(text))
    for banks, macro in RING_SIZES.items():
        if not any(m == macro for _, m, _ in sizes):
            print(f"ring size '{banks}' not found in the ring bank table")
            errors += 1
    fields += sizes

    # queue numbers of the watermarks
    queues = QUEUES.search(" ".join(text.split()))
    if not queues:
        print("queue numbering of the watermarks not found in the specification")
        errors += 1
    else:
        for ports, port in ((16, 3), (8, 7)):
            values = dict(N=ports, p=port)
            fields.append((f"best-effort queue {port} of {ports}", f"MTM_QUEUE_BE({port})",
                           evaluate(queues.group(1), values)))
            fields.append((f"scheduled queue {port} of {ports}", f"MTM_QUEUE_SCHED({ports}, {port})",
                           evaluate(queues.group(2), values)))

    # counter indices, both ways
    counters = list(counter_checks(text))
    if not counters:
        print("counter index table not found in the specification")
        errors += 1
    header = (ROOT / "sw" / "mtm_regs.h").read_text()
    enums = set()
    for block in re.findall(r"enum mtm_(?:ing|egr)_counter \{(.*?)\}", header, re.S):
        enums |= set(re.findall(r"\b(MTM_(?:ING|EGR)_\w+)\s*=", block))
    for name in sorted(enums - {c for _, c, _ in counters}):
        print(f"{name} of the header is not in the counter index table")
        errors += 1
    for what, name, _ in counters:
        if name not in enums:
            print(f"{what}: {name} is not in the header's counter enums")
            errors += 1
    fields += [c for c in counters if c[1] in enums]

    values = header_values([e for _, _, e, _ in addresses] + [e for _, e, _ in fields], enums)
    for (kind, name, expr, index), value in zip(addresses, values):
        if value is None:
            print(f"{name}: {expr} is not defined in the header")
            errors += 1
        elif (kind, name) in spec and spec[(kind, name)](index) != value:
            print(f"{name}: specification 0x{spec[(kind, name)](index):04X}, "
                  f"header {expr} = 0x{value:04X}")
            errors += 1
    for (what, expr, expected), value in zip(fields, values[len(addresses):]):
        if value is None:
            print(f"{what}: {expr} is not defined in the header")
            errors += 1
        elif value != expected:
            print(f"{what}: specification 0x{expected:08X}, header {expr} = 0x{value:08X}")
            errors += 1
    print(f"{len(wanted)} registers at {len(SAMPLES)} index sets and {len(fields)} field, reset, size, "
          f"queue and counter values compared, {errors} mismatches")
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
