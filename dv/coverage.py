#!/usr/bin/env python3
"""Run the tests of dv/tests.txt under Verilator with coverage and report it."""
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import (COVERAGE_RUNS, HARNESSES, RECORDED_TIMES, ROOT, block_under_test, cores,  # noqa: E402
                       coverage_tests, plan_builds, read_list, read_times, run_capped, run_plusargs,
                       write_shared_top)

TARGET = 90.0

# Files that must each reach the target in lines and branches
FILE_TARGETS = ["rtl/bzt_pool_*.sv", "rtl/bzt_fp_mul.sv", "rtl/bzt_fp_narrow.sv", "rtl/bzt_ada_*.sv"]
CONTROL = "dv/coverage.vlt"
WAIVERS = "dv/coverage_waivers.txt"

# Compile the harness builds at -O1 with their functions split small. The
# C++ of a full-size harness build then takes about 40 percent of the time
# that -O1 needs on the unsplit functions, and it runs at nearly the speed of
# -Os. Unit tests run for seconds, so their builds are compiled at -O0 and
# not split. Split functions lost part of a task's local stimulus struct in the
# tagpipe unit test, which then failed only in this build, so the split is
# kept to the harness builds, whose tests check every response.
CFLAGS = os.environ.get("COVERAGE_CFLAGS", "-O1")
UNIT_CFLAGS = os.environ.get("COVERAGE_UNIT_CFLAGS", "-O0")

# Compile a harness build at QUICK_CFLAGS when the CPU seconds of its runs in
# the simulator add up to less than QUICK_SECONDS, because such a build takes
# far longer than its runs. At -O0 against -O1, the pooling engine's inference
# build took 160 CPU seconds against 295 and its three runs 42 against 6, and
# the Adagrad engine's build 264 against 550 and its two runs 42 against 21,
# with the same coverage. A run of unknown time counts as long.
QUICK_CFLAGS = os.environ.get("COVERAGE_QUICK_CFLAGS", "-O0")
QUICK_SECONDS = float(os.environ.get("COVERAGE_QUICK_SECONDS", "20"))
SPLIT = os.environ.get("COVERAGE_SPLIT", "200")

# Compile a harness build in this many pieces whatever the number of
# processes. The full-size training build holds about 200 MB of C++, which in
# three pieces took up to 3 GB a compiler and left further cores idle.
GROUPS = os.environ.get("COVERAGE_GROUPS", "12")

# Units and the RTL files that make them up
UNITS = [
    ("top", r"bzt_(train_top|infer_top|core)\.sv"),
    ("ports", r"bzt_(boundary|reg_slice)\.sv"),
    ("csr", r"bzt_csr.*\.sv"),
    ("ingress", r"bzt_ingress.*\.sv"),
    ("keyhash", r"bzt_keyhash\.sv"),
    ("tagpipe", r"bzt_tagpipe.*\.sv"),
    ("sketch", r"bzt_sketch.*\.sv"),
    ("mshr", r"bzt_mshr.*\.sv"),
    ("dataarr", r"bzt_(dataarr.*|secded_.*)\.sv"),
    ("gradacc", r"bzt_(gradacc.*|fp_add)\.sv"),
    ("wbuf", r"bzt_wbuf.*\.sv"),
    ("axim", r"bzt_axim.*\.sv"),
    ("maint", r"bzt_maint\.sv"),
    ("egress", r"bzt_egress.*\.sv"),
    ("shared", r"bzt_(pkg|fp_pkg|quota|ram_sp|queued_bank|apb_port)\.sv"),
    ("pool_csr", r"bzt_pool_csr\.sv"),
    ("pool_cmd", r"bzt_pool_cmd.*\.sv"),
    ("pool_issue", r"bzt_pool_issue\.sv"),
    ("pool_scale", r"bzt_pool_scale\.sv"),
    ("pool_lanes", r"bzt_fp_(mul|narrow)\.sv"),
    ("pool_rob", r"bzt_pool_rob\.sv"),
    ("pool_mac", r"bzt_pool_mac\.sv"),
    ("pool_out", r"bzt_pool_out\.sv"),
    ("ada_csr", r"bzt_ada_csr\.sv"),
    ("ada_intake", r"bzt_ada_intake(_buffer)?\.sv"),
    ("ada_norm", r"bzt_ada_norm\.sv"),
    ("ada_state", r"bzt_ada_state\.sv"),
    ("ada_rate", r"bzt_ada_rate\.sv"),
    ("ada_scale", r"bzt_ada_scale\.sv"),
    ("ada_issue", r"bzt_ada_issue\.sv"),
    ("ada_rsp", r"bzt_ada_rsp\.sv"),
]


def harness_cflags(build, times):
    """Compiler flags of a harness build, from the simulator's CPU times of its runs."""
    seconds = sum(times.get((test["name"], seed), times.get(test["name"], float("inf")))
                  for test in build["tests"] for seed in test["seeds"])
    return QUICK_CFLAGS if seconds < QUICK_SECONDS else CFLAGS


def verilate(build, folder, threads, timeout, cflags=CFLAGS):
    os.makedirs(folder, exist_ok=True)
    if build["shared"]:
        write_shared_top(build, folder)
    # Bind the harness's cover points into every build of the block
    harness = block_under_test(build["filelist"]) is not None
    checker = [build["harness"]["checker"]] if harness and build["harness"]["checker"] else []
    # Instrument the RTL only; the control file turns coverage off in dv/
    cmd = (shlex.split(os.environ.get("VERILATOR", "verilator"))
           + ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
              "-Wno-fatal", "-Wno-ENUMVALUE", "-Irtl", CONTROL, "-f", build["filelist"]]
           + build["sources"] + checker
           + ["--top-module", build["top"]]
           + (["--output-split-cfuncs", SPLIT, "--output-groups", GROUPS, "-CFLAGS", cflags] if harness
              else ["-CFLAGS", UNIT_CFLAGS])
           + ["-j", str(threads), "--Mdir", folder, "-o", "Vsim"])
    # Compile the runtime library once for all builds where ccache is installed
    env = dict(os.environ)
    if shutil.which("ccache"):
        cmd += ["-MAKEFLAGS", "OBJCACHE=ccache"]
        env.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(os.path.dirname(folder)), "ccache"))
    start = time.time()
    log_path = os.path.join(folder, "build.log")
    _, code, cpu = run_capped(cmd, log_path, timeout, env)
    binary = os.path.join(folder, "Vsim")
    ok = code == 0 and os.path.exists(binary)
    # Keep only the binary and the log, because the C++ and objects of every
    # build together take over 20 GB
    if ok:
        for item in os.listdir(folder):
            if item not in ("Vsim", "build.log", "files.f", "tb_shared.sv"):
                path = os.path.join(folder, item)
                shutil.rmtree(path) if os.path.isdir(path) else os.remove(path)
    wall = time.time() - start
    print(f"  build {build['name']} at {cflags}: {'done' if ok else 'FAILED, see ' + os.path.relpath(log_path, ROOT)} "
          f"({wall:.0f} s, {cpu:.0f} s CPU)", flush=True)
    return (binary if ok else None), wall, cpu


def run_one(binary, build, test, seed, out, timeout):
    data = os.path.join(out, "data", f"{test['name']}.seed{seed}.dat")
    log_path = os.path.join(out, "logs", f"{test['name']}.seed{seed}.log")
    if os.path.exists(data):
        os.remove(data)
    if binary is None:
        with open(log_path, "w") as log:
            log.write(f"coverage: not run, because the build of {test['name']} failed\n")
        return test["name"], seed, False, log_path, 0.0, 0.0
    cmd = ([binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", f"+verilator+coverage+file+{data}"]
           + run_plusargs(build, test))
    start = time.time()
    output, code, cpu = run_capped(cmd, log_path, timeout)
    passed = code == 0 and f"{test['top']}: PASS" in output
    wall = time.time() - start
    print(f"  {test['name']} seed {seed}: {'pass' if passed else 'FAIL'} ({wall:.0f} s, {cpu:.0f} s CPU)",
          flush=True)
    return test["name"], seed, passed, log_path, wall, cpu


def build_and_queue(build, out, threads, args, runs, times, sim_cpu, spent):
    """Build once, then queue every seed of every test of the build, the longest first."""
    binary, wall, cpu = verilate(build, os.path.join(out, "obj", build["name"]), threads, args.build_timeout,
                                 harness_cflags(build, sim_cpu))
    spent[build["name"]] = (wall, cpu)
    pairs = [(test, seed) for test in build["tests"] for seed in test["seeds"]]
    # Start runs of unknown time first
    pairs.sort(key=lambda pair: -times.get((pair[0]["name"], pair[1]), times.get(pair[0]["name"], float("inf"))))
    return [runs.submit(run_one, binary, build, test, seed, out, args.timeout) for test, seed in pairs]


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.strip())
            if not match:
                raise SystemExit(f"coverage: unreadable line in {path}: {line.strip()[:80]}")
            fields = dict(re.findall(r"\x01([^\x02]*)\x02([^\x01]*)", match.group(1)))
            points.append((fields, int(match.group(2))))
    return points


def read_waivers():
    """Waived points as (file pattern, line pattern, reason).

    A point is waived when its source line matches the pattern, or, for a
    pattern function:NAME, when it lies in the function NAME.
    """
    waivers = []
    for entry in read_list(os.path.join(ROOT, WAIVERS)):
        if len(entry) < 3:
            raise SystemExit(f"coverage: waiver without a reason: {' '.join(entry)}")
        waivers.append((entry[0], entry[1], " ".join(entry[2:])))
    return waivers


def functions_of(lines):
    """Name of the function that holds each line of a source file, or None."""
    names, current = [], None
    for text in lines:
        match = re.search(r"\bfunction\b.*?(\w+)\s*\(", text)
        current = match.group(1) if match else current
        names.append(current)
        current = None if re.search(r"\bendfunction\b", text) else current
    return names


def waived_by(waivers, path, line, lines, functions):
    for waiver in waivers:
        pattern = waiver[1]
        if not fnmatch.fnmatch(path, waiver[0]):
            continue
        if pattern.startswith("function:") and functions[line - 1] == pattern[len("function:"):]:
            return waiver
        if not pattern.startswith("function:") and re.search(pattern, lines[line - 1]):
            return waiver
    return None


def declared_groups():
    """Covergroups that the harnesses' cover point files declare, by file.

    Verilator writes a group's bins only from a build that binds its file, so
    a group with no bins in the data was not measured at all.
    """
    groups = {}
    for harness in HARNESSES:
        if harness["checker"]:
            with open(os.path.join(ROOT, harness["checker"])) as handle:
                groups[harness["checker"]] = re.findall(r"^\s*covergroup\s+(\w+)\s*;", handle.read(), re.M)
            if not groups[harness["checker"]]:
                raise SystemExit(f"coverage: no covergroup found in {harness['checker']}")
    return groups


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 0.0


def report(merged, waivers, gaps_path):
    """Print line and branch figures per unit and every cover bin; return the list of failures."""
    failures = []
    sources = {}
    units = {name: {"line": [0, 0], "branch": [0, 0]} for name, _ in UNITS}
    waived = {}
    bins = {}
    gaps = []
    by_file = {}

    # Count a source point as hit when any instance of any build hit it
    points = {}
    for fields, count in read_points(merged):
        if fields.get("t") == "covergroup":
            bins[fields["h"]] = bins.get(fields["h"], 0) + count
            continue
        if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[key] = points.get(key, 0) + count

    for (path, line, _, kind, comment), count in sorted(points.items()):
        if path not in sources:
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().splitlines()
            sources[path] = (lines, functions_of(lines))
        text = sources[path][0][line - 1]
        waiver = waived_by(waivers, path, line, *sources[path])
        if waiver:
            waived.setdefault(waiver, [0, 0])[count > 0] += 1
            continue
        unit = next((name for name, pattern in UNITS if re.fullmatch(pattern, os.path.basename(path))), None)
        if unit is None:
            failures.append(f"{path} belongs to no unit")
            continue
        units[unit][kind][0] += count > 0
        units[unit][kind][1] += 1
        if any(fnmatch.fnmatch(path, pattern) for pattern in FILE_TARGETS):
            files = by_file.setdefault(path, {"line": [0, 0], "branch": [0, 0]})
            files[kind][0] += count > 0
            files[kind][1] += 1
        if not count:
            gaps.append(f"{unit:8} {path}:{line} {kind} {comment}: {text.strip()[:90]}")

    print("\nLine and branch coverage of rtl/ (points hit / points)")
    print(f"  {'unit':10} {'line':>18} {'branch':>18}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for name, _ in UNITS:
        row = units[name]
        if row["line"][1] == 0:
            failures.append(f"no coverage data for unit {name}")
        for kind in total:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        print(f"  {name:10} " + " ".join(f"{percent(row[k]):6.1f}% {row[k][0]:5}/{row[k][1]:<5}" for k in total))
    print(f"  {'total':10} " + " ".join(f"{percent(total[k]):6.1f}% {total[k][0]:5}/{total[k][1]:<5}" for k in total))
    for kind in total:
        if percent(total[kind]) < TARGET:
            failures.append(f"{kind} coverage {percent(total[kind]):.1f}% is below {TARGET:.0f}%")

    print(f"\nFiles held to {TARGET:.0f} percent each ({' '.join(FILE_TARGETS)})")
    for path in sorted(by_file):
        row = by_file[path]
        print(f"  {os.path.basename(path):24} " + " ".join(
            f"{percent(row[k]):6.1f}% {row[k][0]:5}/{row[k][1]:<5}" for k in total))
        for kind in total:
            if row[kind][1] and percent(row[kind]) < TARGET:
                failures.append(f"{kind} coverage of {path} {percent(row[kind]):.1f}% is below {TARGET:.0f}%")

    print(f"\nWaived points (hit / waived), from {WAIVERS}")
    for (pattern, _, reason), counts in waived.items():
        print(f"  {pattern:28} {counts[1]:4}/{counts[0] + counts[1]:<4} {reason}")

    print("\nCover bins of the test plan (hits)")
    if not bins:
        failures.append("no cover bins in the coverage data")
    for checker, names in declared_groups().items():
        for name in names:
            if not any(key.startswith(f"__vlAnonCG_{name}.") for key in bins):
                failures.append(f"cover group {name} of {checker} has no bins in the coverage data")
                gaps.append(f"group    {name}")
    for name in sorted(bins):
        print(f"  {name:64} {bins[name]:8}{'' if bins[name] else '  NOT HIT'}")
        if not bins[name]:
            failures.append(f"cover bin {name} not hit")
            gaps.append(f"bin      {name}")

    # List every point and bin not hit, for closing the gaps
    with open(gaps_path, "w") as handle:
        handle.write("\n".join(gaps) + "\n")
    print(f"\ncoverage: {len(gaps)} points and bins not hit, listed in {os.path.relpath(gaps_path, ROOT)}")
    return failures


def run_keys(path, waivers, sources):
    """Points of rtl/ that a run's data file holds and hits, and its cover bins and those it hits."""
    held, hit, bins, bins_hit = set(), set(), set(), set()
    for fields, count in read_points(path):
        if fields.get("t") == "covergroup":
            bins.add(fields["h"])
            if count:
                bins_hit.add(fields["h"])
            continue
        if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        source = fields["f"]
        if source not in sources:
            with open(os.path.join(ROOT, source)) as handle:
                lines = handle.read().splitlines()
            sources[source] = (lines, functions_of(lines))
        if waived_by(waivers, source, int(fields["l"]), *sources[source]):
            continue
        key = (source, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        held.add(key)
        if count:
            hit.add(key)
    return held, hit, bins, bins_hit


def select(tests, out, goal, file_goal, file_pattern):
    """Choose the coverage runs from the data and CPU times of a candidate run; return the list's lines.

    Each step takes the run that adds the most per CPU second, where a run
    whose build is not yet taken also pays for the build. Runs are taken
    first for the bins, until every bin that a candidate hit is hit, then
    for the line and branch points, until both reach the goal against the
    points of all candidates, and last for the files that match
    file_pattern, until each reaches file_goal in lines and branches. A run
    adds what it hits and no run taken before it hit, the points of each kind
    as a fraction of their total (of their file's total in the last step).
    """
    times = {(entry[0], entry[1]): float(entry[3]) for entry in read_list(os.path.join(out, "times.txt"))}
    build_times = {entry[0]: float(entry[2]) for entry in read_list(os.path.join(out, "builds.txt"))}
    waivers, sources = read_waivers(), {}
    candidates = []
    held, bins = set(), set()
    for build in plan_builds(tests):
        for test in build["tests"]:
            for seed in test["seeds"]:
                data = os.path.join(out, "data", f"{test['name']}.seed{seed}.dat")
                if not os.path.exists(data) or (test["name"], seed) not in times:
                    raise SystemExit(f"coverage: no data or time of {test['name']} seed {seed} in {out}")
                if build["name"] not in build_times:
                    raise SystemExit(f"coverage: no build time of {build['name']} in {out}")
                run_held, run_hit, run_bins, run_bins_hit = run_keys(data, waivers, sources)
                held |= run_held
                bins |= run_bins
                candidates.append({"name": test["name"], "seed": seed, "build": build["name"],
                                   "cpu": times[(test["name"], seed)], "hit": run_hit, "bins": run_bins_hit})
    totals = {kind: sum(1 for key in held if key[3] == kind) for kind in ("line", "branch")}
    reachable = set().union(*(run["bins"] for run in candidates))
    print(f"coverage: {len(candidates)} candidate runs hold {totals['line']} line and {totals['branch']} branch "
          f"points and hit {len(reachable)} of {len(bins)} bins")
    hit, bins_hit, built, chosen, spent = set(), set(), set(), [], 0.0

    def percents():
        return [100.0 * sum(1 for key in hit if key[3] == kind) / totals[kind] for kind in totals]

    # Points of each file and kind under the file goal
    file_totals = {}
    for key in held:
        if fnmatch.fnmatch(key[0], file_pattern):
            file_totals[(key[0], key[3])] = file_totals.get((key[0], key[3]), 0) + 1

    def file_short(points):
        counts = {}
        for key in points:
            if (key[0], key[3]) in file_totals:
                counts[(key[0], key[3])] = counts.get((key[0], key[3]), 0) + 1
        return {pair for pair, total in file_totals.items() if 100.0 * counts.get(pair, 0) / total < file_goal}

    def file_gain(run):
        short = file_short(hit)
        return sum(1.0 / file_totals[(key[0], key[3])] for key in run["hit"] - hit if (key[0], key[3]) in short)

    def bin_gain(run):
        return len(run["bins"] - bins_hit)

    def point_gain(run):
        new = run["hit"] - hit
        return sum(sum(1 for key in new if key[3] == kind) / totals[kind] for kind in totals)

    # Take runs for the bins first, since every bin is required, then for the points
    for gain, short in ((bin_gain, lambda: bins_hit != reachable), (point_gain, lambda: min(percents()) < goal),
                        (file_gain, lambda: bool(file_short(hit)))):
        while short():
            best, best_score = None, 0.0
            for run in candidates:
                cost = run["cpu"] + (0.0 if run["build"] in built else build_times[run["build"]])
                score = gain(run) / max(cost, 1.0)
                if run not in chosen and score > best_score:
                    best, best_score = run, score
            if best is None:
                raise SystemExit("coverage: the candidates do not reach the goal")
            spent += best["cpu"] + (0.0 if best["build"] in built else build_times[best["build"]])
            chosen.append(best)
            built.add(best["build"])
            hit |= best["hit"]
            bins_hit |= best["bins"]
            line, branch = percents()
            print(f"  take {best['name']} seed {best['seed']} ({best['build']}): lines {line:.1f}%, branches "
                  f"{branch:.1f}%, bins {len(bins_hit)}/{len(reachable)}, {spent:.0f} s CPU so far", flush=True)

    # Drop the runs that later runs made redundant, the costliest first
    def cost_alone(run):
        alone = all(other is run or other["build"] != run["build"] for other in chosen)
        return run["cpu"] + (build_times[run["build"]] if alone else 0.0)

    for run in sorted(chosen, key=cost_alone, reverse=True):
        rest = [other for other in chosen if other is not run]
        rest_hit = set().union(*(other["hit"] for other in rest))
        rest_bins = set().union(*(other["bins"] for other in rest))
        kinds = [100.0 * sum(1 for key in rest_hit if key[3] == kind) / totals[kind] for kind in totals]
        if rest_bins == reachable and min(kinds) >= goal and not file_short(rest_hit):
            chosen = rest
            print(f"  drop {run['name']} seed {run['seed']}, which later runs made redundant "
                  f"({cost_alone(run):.0f} s CPU)")
    hit = set().union(*(run["hit"] for run in chosen))
    line, branch = percents()
    cost = sum(run["cpu"] for run in chosen) + sum(build_times[name] for name in {run["build"] for run in chosen})
    print(f"coverage: {len(chosen)} runs in {len({run['build'] for run in chosen})} builds: lines {line:.1f}%, "
          f"branches {branch:.1f}%, bins {len(reachable)}/{len(reachable)}, {cost:.0f} s CPU")
    files = sorted({path for path, _ in file_totals})
    for path in files:
        figures = []
        for kind in ("line", "branch"):
            total = file_totals.get((path, kind), 0)
            count = sum(1 for key in hit if key[0] == path and key[3] == kind)
            name = {"line": "lines", "branch": "branches"}[kind]
            figures.append(f"{name} {100.0 * count / total:.1f}% {count}/{total}" if total else f"no {name}")
        print(f"  {path}: " + ", ".join(figures))
    return [f"{run['name']} {run['seed']}" for run in sorted(chosen, key=lambda run: (run["name"], run["seed"]))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=0, help="builds at a time; 0 for one per four cores")
    parser.add_argument("--threads", type=int, default=0,
                        help="Verilator and compiler processes of each build; 0 to share the cores")
    parser.add_argument("--runs", type=int, default=0, help="test runs at a time; 0 for one a core")
    parser.add_argument("--timeout", type=int, default=7200,
                        help="wall-clock seconds after which a stuck run is stopped")
    parser.add_argument("--build-timeout", type=int, default=7200)
    parser.add_argument("--report-only", action="store_true", help="report on the data of an earlier run")
    parser.add_argument("--times", help="run times of make test, to start the longest runs first")
    parser.add_argument("--candidates", action="store_true",
                        help="every entry on its first seed, without the layout-size entries of a test that "
                             "also runs at full size, instead of the runs of dv/coverage_runs.txt")
    parser.add_argument("--all", action="store_true", help="every entry on every seed")
    parser.add_argument("--select", action="store_true",
                        help="choose the runs of dv/coverage_runs.txt from the data of a --candidates run")
    parser.add_argument("--goal", type=float, default=95.0,
                        help="line and branch percent that --select reaches")
    parser.add_argument("--file-goal", type=float, default=0.0,
                        help="line and branch percent that --select reaches in each file of --file-pattern")
    parser.add_argument("--file-pattern", default="rtl/*", help="files that --file-goal applies to")
    parser.add_argument("--add", action="store_true",
                        help="with --select, keep the listed runs of the tests that the patterns leave out")
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()
    args.jobs = args.jobs or max(1, cores() // 4)
    args.threads = args.threads or max(1, cores() // args.jobs)
    args.runs = args.runs or cores()
    out = os.path.join(ROOT, args.build)
    start = time.time()

    known = {entry[0] for entry in read_list(os.path.join(ROOT, "dv", "known_failures.txt"))}
    entries = read_list(os.path.join(ROOT, "dv", "tests.txt"))
    mode = "all" if args.all else "candidates" if args.candidates or args.select else "listed"
    tests, left_out, skipped = coverage_tests(entries, mode, args.patterns)
    for name in skipped:
        print(f"coverage: {name} skipped, its file list holds no RTL")
    if left_out:
        print(f"coverage: {len(left_out)} entries left out, " + (
            f"which {os.path.relpath(COVERAGE_RUNS, ROOT)} does not list" if mode == "listed" else
            "layout-size entries whose tests also run at full size"))
    if not tests:
        print("coverage: no test matches")
        return 2
    if args.select:
        lines = select(tests, out, args.goal, args.file_goal, args.file_pattern)
        header = ("# Runs of make coverage, written by dv/coverage.py --select from the data and\n"
                  f"# CPU times of {len(tests)} candidate runs (see Coverage in the verification guide)\n")
        if args.add:
            # Keep the other tests' runs and their header, and add a section for these
            with open(COVERAGE_RUNS) as handle:
                note = f"# Runs of {os.path.commonprefix(args.patterns).rstrip('*')}* added by dv/coverage.py --select --add"
                kept = [line for line in handle
                        if not line.startswith(note)
                        and (line.startswith("#") or not line.strip()
                             or not any(fnmatch.fnmatch(line.split()[0], pattern) for pattern in args.patterns))]
            header = "".join(kept) + f"{note} from {len(tests)} candidate runs\n"
        with open(COVERAGE_RUNS, "w") as handle:
            handle.write(header)
            handle.write("\n".join(lines) + "\n")
        print(f"coverage: {len(lines)} runs written to {os.path.relpath(COVERAGE_RUNS, ROOT)}")
        return 0
    builds = plan_builds(tests)
    failures = []
    if not args.report_only:
        for folder in ("data", "logs"):
            os.makedirs(os.path.join(out, folder), exist_ok=True)
        # Start the builds with the most runs first, since they set the wall time
        builds.sort(key=lambda b: -sum(len(test["seeds"]) for test in b["tests"]))
        print(f"coverage: {len(tests)} tests in {len(builds)} builds, {args.jobs} builds of "
              f"{args.threads} processes and {args.runs} runs at a time", flush=True)
        spent = {}
        with ThreadPoolExecutor(max_workers=args.jobs) as builders, \
                ThreadPoolExecutor(max_workers=args.runs) as runs:
            times = read_times(args.times)
            # CPU seconds of the runs in the simulator, by which a build may be compiled quickly
            sim_cpu = read_times(RECORDED_TIMES, 3)
            sim_cpu.update(read_times(args.times, 3))
            queued = [builders.submit(build_and_queue, build, out, args.threads, args, runs, times, sim_cpu, spent)
                      for build in builds]
            results = [run.result() for future in queued for run in future.result()]
        # Keep the wall and CPU seconds of every build and run, from which --select chooses
        with open(os.path.join(out, "times.txt"), "w") as handle:
            handle.writelines(f"{name} {seed} {wall:.1f} {cpu:.1f}\n"
                              for name, seed, _, _, wall, cpu in sorted(results))
        with open(os.path.join(out, "builds.txt"), "w") as handle:
            handle.writelines(f"{name} {wall:.1f} {cpu:.1f}\n" for name, (wall, cpu) in sorted(spent.items()))
        for name, seed, passed, log_path, _, _ in results:
            # A known failure is listed by test name, or as name@seed for one seed
            listed = name in known or f"{name}@{seed}" in known
            if not passed and not listed:
                failures.append(f"{name} seed {seed} failed, see {os.path.relpath(log_path, ROOT)}")
            elif not passed:
                print(f"coverage: {name} seed {seed} failed and is listed as a known failure")
        build_cpu = sum(cpu for _, cpu in spent.values())
        run_cpu = sum(result[5] for result in results)
        print(f"coverage: runs finished after {time.time() - start:.0f} s, builds {build_cpu:.0f} s CPU, "
              f"runs {run_cpu:.0f} s CPU", flush=True)
        run_passes = sum(1 for result in results if result[2])
        run_failures = sum(1 for name, seed, passed, _, _, _ in results
                           if not passed and name not in known and f"{name}@{seed}" not in known)
        runs_summary = f"coverage: {run_passes} passed, {run_failures} failed"

    data_files = []
    for test in tests:
        for seed in test["seeds"]:
            data = os.path.join(out, "data", f"{test['name']}.seed{seed}.dat")
            if os.path.exists(data):
                data_files.append(data)
            elif test["name"] in known or f"{test['name']}@{seed}" in known:
                print(f"coverage: no data from {test['name']} seed {seed}, a listed known failure")
            else:
                failures.append(f"no coverage data from {test['name']} seed {seed}")
    merged = os.path.join(out, "merged.dat")
    annotated = os.path.join(out, "annotated")
    if not data_files:
        failures.append("no coverage data at all")
    else:
        for cmd in (["verilator_coverage", "--write", merged] + data_files,
                    ["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged]):
            if subprocess.run(cmd, cwd=ROOT, stdout=subprocess.DEVNULL).returncode != 0:
                failures.append(f"{cmd[0]} {cmd[1]} failed")
                break
        else:
            failures += report(merged, read_waivers(), os.path.join(out, "gaps.txt"))
            print(f"coverage: merged data in {os.path.relpath(merged, ROOT)}, annotated sources in "
                  f"{os.path.relpath(annotated, ROOT)}")

    print(f"coverage: {time.time() - start:.0f} s wall time")
    if not args.report_only:
        # The test runs' count, since in CI these runs stand for make test on their seeds
        print(runs_summary)
    for failure in failures:
        print(f"coverage: FAIL: {failure}")
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
