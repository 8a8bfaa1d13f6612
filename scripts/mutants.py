#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run them against their tests.

draw UNIT TEST [--file PATH]: draws the lines that the unit's share lacks with
shuf and appends rows; after rows left the table, only their replacements.
run [UNIT...]: applies each row to a copy of the tree and runs its test.
These faults are deliberate test bugs; the product is never changed.
"""
import argparse
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Share of the faults per unit, 30 in the cache, 10 in the pooling engine and
# 12 in the Adagrad engine, half of each share in control logic
SHARES = {
    "tagpipe": 3, "mshr": 3, "wbuf": 3, "dataarr": 3, "egress": 3, "ingress": 3,
    "gradacc": 2, "keyhash": 2, "csr": 2, "axim": 2, "sketch": 2, "maint": 2,
    "pool_cmd": 2, "pool_issue": 2, "pool_rob": 2, "pool_mac": 2, "pool_csr": 1, "pool_out": 1,
    "ada_rate": 2, "ada_state": 2, "ada_intake": 2, "ada_lanes": 2, "ada_issue": 2, "ada_csr": 2,
}

# Adagrad units whose modules do not carry the unit's name
UNIT_MODULES = {
    "ada_lanes": ["bzt_ada_norm.sv", "bzt_ada_scale.sv"],
    "ada_issue": ["bzt_ada_issue.sv", "bzt_ada_rsp.sv"],
}

# Fixed operator list, tried in this order on a drawn line
CONTROL_OPS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="), (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"!(?!=)", ""),
]
DATA_OPS = [
    (r"(?<![+])\+(?![+:])", "-"), (r"(?<![-])-(?![->:]|\s*1\s*[:\]])", "+"), (r"\^", "&"),
    (r"<<", ">>"), (r">>", "<<"), (r"(?<![&])&(?![&])", "|"), (r"(?<![|])\|(?![|])", "&"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
]

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|package|localparam|parameter|typedef|"
                  r"input|output|logic|function|endfunction|end\b|begin\b|else\s*$|"
                  r"assert|cover|assume)")


def unit_files(unit):
    files = sorted(f for f in os.listdir(os.path.join(ROOT, "rtl"))
                   if re.fullmatch(rf"bzt_{unit}(_\w+)?\.sv", f))
    if unit in UNIT_MODULES:
        files = UNIT_MODULES[unit]
    if unit == "dataarr":
        files += ["bzt_secded_enc.sv", "bzt_secded_dec.sv"]
    return [os.path.join("rtl", f) for f in files if os.path.exists(os.path.join(ROOT, "rtl", f))]


def code_part(text):
    return text.split("//", 1)[0]


def mutable_start(code):
    """Offset of the condition or right-hand side that a fault may touch, or None."""
    for keyword in ("if (", "case (", "while ("):
        if keyword in code:
            return code.index(keyword) + len(keyword)
    for operator in (" <= ", " = "):
        if operator in code:
            return code.index(operator) + len(operator)
    return None


def candidates(unit, ops, paths=None, taken=()):
    lines = []
    for path in paths or unit_files(unit):
        branches = []
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = code_part(text)
                # Simulation-only code belongs to the checks, like assertions
                directive = code.split()[:2] if code.lstrip().startswith("`") else []
                if directive and directive[0] in ("`ifdef", "`ifndef"):
                    on_synthesis = len(directive) > 1 and directive[1] == "SYNTHESIS"
                    branches.append((directive[0] == "`ifndef") if on_synthesis else None)
                    continue
                if directive and directive[0] == "`else" and branches and branches[-1] is not None:
                    branches[-1] = not branches[-1]
                    continue
                if directive and directive[0] == "`endif" and branches:
                    branches.pop()
                    continue
                if any(branches) or f"{path}:{number}" in taken:
                    continue
                # Lint sinks and assertions carry no function
                if "BZT_ASSERT" in code or "BZT_COVER" in code or "unused" in code:
                    continue
                if not code.strip() or SKIP.match(code):
                    continue
                start = mutable_start(code)
                if start is None or code.lstrip().startswith("for "):
                    continue
                if any(re.search(pattern, code[start:]) for pattern, _ in ops):
                    lines.append(f"{path}:{number}")
    return lines


def shuf(items, count, seed, build):
    """Draw count items with shuf, fed by a fixed random byte stream."""
    source = os.path.join(build, f"shuf_source_{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 20))
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(items) + "\n", text=True, capture_output=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def apply_first(code, ops):
    start = mutable_start(code)
    for pattern, replacement in ops:
        match = re.search(pattern, code[start:])
        if match:
            return code[:start + match.start()] + replacement + code[start + match.end():]
    return None


def read_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle.readlines()[1:] if line.strip()]


def draw(unit, test, build, path=None):
    rows = read_rows()
    share = SHARES[unit]
    taken = {f"{row[2]}:{row[3]}" for row in rows}
    new_rows = []
    for kind, ops, count in (("control", CONTROL_OPS, (share + 1) // 2),
                             ("data", DATA_OPS, share // 2)):
        # Draw only what the share lacks, so existing rows never change
        count -= sum(1 for row in rows if row[1] == unit and row[4] == kind)
        if count <= 0:
            continue
        pool = candidates(unit, ops, [path] if path else None, taken)
        seed = sum(ord(c) for c in unit + kind)
        for item in shuf(pool, count, seed, build):
            drawn, number = item.rsplit(":", 1)
            with open(os.path.join(ROOT, drawn)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            mutated = apply_first(code_part(text), ops)
            new_text = mutated + text[len(code_part(text)):]
            new_rows.append([unit, drawn, number, kind, text.strip(), new_text.strip(), test])
    if not new_rows:
        print(f"mutants: {unit} holds its share, nothing added")
        return 0
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    fresh = not os.path.exists(TABLE) or os.path.getsize(TABLE) == 0
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write(HEADER)
        for row in new_rows:
            handle.write("\t".join([f"M{next_id:02d}"] + row) + "\n")
            print(f"mutants: M{next_id:02d} {row[1]}:{row[2]} ({row[3]}) {row[4]!r} -> {row[5]!r}")
            next_id += 1
    return 0


def test_line(name):
    with open(os.path.join(ROOT, "dv", "tests.txt")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields and fields[0] == name:
                return fields
    return None


def run_row(row, sim, timeout, build):
    ident, unit, path, number, _, old, new, test = row
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # Follow the line if edits above it moved it: the nearest same text
        moved = [i for i, text in enumerate(lines) if text.strip() == old]
        if not moved:
            return ident, "line gone", ""
        index = min(moved, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(old, new)
    with open(target, "w") as handle:
        handle.writelines(lines)
    fields = test_line(test)
    if not fields:
        return ident, "no test", ""
    name, top, filelist, seeds = fields[:4]
    extra = fields[4:]
    elab = subprocess.run(sim["elab"] + ["-f", filelist] + [sim["top"], top], cwd=work,
                          capture_output=True, text=True)
    if elab.returncode != 0:
        return ident, "does not build", elab.stdout[-400:] + elab.stderr[-400:]
    for seed in seeds.split(","):
        try:
            proc = subprocess.run(sim["run"] + ["-f", filelist] + extra + [sim["top"], top, sim["seed"], seed],
                                  cwd=work, capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return ident, "wall-clock limit (not a kill)", ""
        if proc.returncode != 0 or f"{top}: PASS" not in proc.stdout:
            return ident, "killed", f"seed {seed}"
    return ident, "survived", ""


def run(units, jobs, timeout, build):
    sim = {"run": shlex.split(os.environ.get("SIM_CMD", "")),
           "elab": shlex.split(os.environ.get("ELAB_SIM_CMD", "")),
           "top": os.environ.get("SIM_TOP_OPT", "--top"),
           "seed": os.environ.get("SIM_SEED_OPT", "--seed")}
    if not sim["run"] or not sim["elab"]:
        print("mutants: SIM_CMD and ELAB_SIM_CMD must be set")
        return 2
    rows = [row for row in read_rows() if not units or row[1] in units]
    waived = {}
    waiver_path = os.path.join(ROOT, "dv", "mutants_waived.txt")
    if os.path.exists(waiver_path):
        with open(waiver_path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, reason = line.split(None, 1)
                    waived[ident] = reason.strip()
    if not rows:
        print("mutants: no rows to run")
        return 2
    print(f"mutants: running {len(rows)} deliberate test bugs on {jobs} jobs")
    killed = failed = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for ident, verdict, detail in pool.map(lambda r: run_row(r, sim, timeout, build), rows):
            note = f" (waived: {waived[ident]})" if ident in waived and verdict == "survived" else ""
            print(f"  {ident}: {verdict} {detail}{note}", flush=True)
            if verdict == "killed":
                killed += 1
            elif not (verdict == "survived" and ident in waived):
                failed += 1
    print(f"mutants: {killed} of {len(rows)} killed")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(SHARES))
    draw_parser.add_argument("test")
    draw_parser.add_argument("--file", help="draw from this RTL file only, such as a module that "
                             "took over lines of the unit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) - 1))
    run_parser.add_argument("--timeout", type=int, default=900)
    for sub_parser in (draw_parser, run_parser):
        sub_parser.add_argument("--build", default="build/mutants", help="folder of the copies and draw sources")
    args = parser.parse_args()
    build = os.path.join(ROOT, args.build)
    if args.command == "draw":
        if args.file and not os.path.exists(os.path.join(ROOT, args.file)):
            print(f"mutants: no file {args.file}")
            return 2
        return draw(args.unit, args.test, build, args.file)
    return run(args.units, args.jobs, args.timeout, build)


if __name__ == "__main__":
    sys.exit(main())
