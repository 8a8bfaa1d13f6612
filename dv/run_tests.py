#!/usr/bin/env python3
"""Run the self-checking tests listed in dv/tests.txt."""
import argparse
import fnmatch
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line.split())
    return entries


def verilate(build, folder, threads, timeout):
    """Build the tests of one build under Verilator; return the binary or None, and the log."""
    os.makedirs(folder, exist_ok=True)
    if build["shared"]:
        write_shared_top(build, folder)
    log_path = os.path.join(folder, "build.log")
    # Take '{default: '0} into enum members, which Verilator refuses as ENUMVALUE
    cmd = (shlex.split(os.environ.get("VERILATOR", "verilator"))
           + ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-ENUMVALUE", "-Irtl"]
           + ["-f", build["filelist"]] + [os.path.join(ROOT, source) for source in build["sources"]]
           + ["--top-module", build["top"], "-j", str(threads), "--Mdir", folder, "-o", "Vsim"])
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True)
        output, code = proc.stdout, proc.returncode
    except (subprocess.TimeoutExpired, OSError) as exc:
        output, code = f"run_tests: build stopped: {exc}\n", -1
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in cmd) + "\n" + output)
    binary = os.path.join(folder, "Vsim")
    ok = code == 0 and os.path.exists(binary)
    print(f"  build {build['name']}: {'done' if ok else 'FAILED'} ({time.time() - start:.1f} s)", flush=True)
    return (binary if ok else None), log_path


# Top-level harnesses and the block that each instantiates. A harness file is
# a source of its file lists, or an environment include of their test modules.
# A shared harness is instantiated once as tb in a build of several tests. The
# block is the inference top where the file list defines its define, and a
# stand-in define replaces the block, which then starts from reset only. A
# shared build is named after the harness's build prefix and its file list.
HARNESSES = [
    {"file": "dv/tb/tb_top.sv", "module": "tb_top", "shared": True, "infer": "BZT_INFER",
     "blocks": ("bzt_train_top", "bzt_infer_top"), "stand_in": ("BZT_TRAIN_DUT",),
     "checker": "dv/tb/bzt_cover.sv", "build": "harness"},
    {"file": "dv/pool/tb/tb_pool_top.sv", "module": "tb_pool_top", "shared": True, "infer": "BZT_POOL_INFER",
     "blocks": ("bzt_pool_train_top", "bzt_pool_infer_top"),
     "stand_in": ("BZT_POOL_TRAIN_DUT", "BZT_POOL_INFER_DUT"), "checker": "dv/pool/tb/bzt_pool_cover.sv",
     "build": "pool_harness"},
    # The system tests hold engine and cache in a harness inside each test module; the cache starts random
    {"file": "dv/pool/sys/tb_pool_sys.sv", "module": None, "shared": False, "infer": "BZT_POOL_SYS_INFER",
     "blocks": ("bzt_train_top", "bzt_infer_top"), "stand_in": (), "checker": None, "build": None},
    # The Adagrad engine has one top, so no define picks another block
    {"file": "dv/ada/tb/tb_ada_top.sv", "module": "tb_ada_top", "shared": True, "infer": None,
     "blocks": ("bzt_ada_top", "bzt_ada_top"), "stand_in": ("BZT_ADA_DUT",),
     "checker": "dv/ada/tb/bzt_ada_cover.sv",
     "build": "ada_harness"},
    # The chain of pooling engine, Adagrad engine and cache is one module; the Adagrad engine starts random
    {"file": "dv/ada/sys/tb_ada_sys.sv", "module": None, "shared": False, "infer": None,
     "blocks": ("bzt_ada_top", "bzt_ada_top"), "stand_in": (), "checker": None, "build": None},
    # The review tests include this environment, which holds the engine, so each is a top of its own
    {"file": "dv/pool/review/pool_review_env.svh", "module": None, "shared": False, "infer": "POOL_INFER",
     "blocks": ("bzt_pool_train_top", "bzt_pool_infer_top"), "stand_in": (), "checker": None, "build": None},
]


def read_filelist(path, defines, sources):
    """Collect the defines and source files of a file list and the lists it includes."""
    with open(os.path.join(ROOT, path)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            read_filelist(words[index + 1], defines, sources)
            index += 2
            continue
        if word.startswith("+define+"):
            for item in word[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value
        elif not word.startswith(("-", "+")):
            sources.append(word)
        index += 1


# Top of a build that holds the harness tests of one file list
SHARED_TOP = "tb_shared"


def harness_key(test):
    """File list and C sources of a test that runs in the harness, or None for a unit test.

    Harness tests with the same key differ only in their test modules, so they
    share one build in which +test= picks the test that runs. File lists are
    not merged, because a build of more tests runs each of them slower.
    """
    harness = harness_of(test["filelist"])[0]
    if harness is None or not harness["shared"]:
        return None
    return test["filelist"], tuple(word for word in test["extra"] if not word.startswith("+"))


def harness_of(filelist):
    """Harness of a file list, or None, with the file list's defines and sources."""
    defines, sources = {}, []
    read_filelist(filelist, defines, sources)
    for harness in HARNESSES:
        if harness["file"].endswith(".svh"):
            include = f'`include "{os.path.basename(harness["file"])}"'
            if any(include in read_source(source) for source in sources):
                return harness, defines, sources
        elif harness["file"] in sources:
            return harness, defines, sources
    return None, defines, sources


def read_source(path):
    full = os.path.join(ROOT, path)
    if not os.path.exists(full):
        return ""
    with open(full, errors="replace") as handle:
        return handle.read()


def plan_builds(tests):
    """Builds for the tests: one per harness file list, and one per unit test module and file list."""
    builds = {}
    for test in tests:
        key = harness_key(test)
        sources = tuple(word for word in test["extra"] if not word.startswith("+"))
        if key is None:
            key = (test["filelist"], test["top"], sources)
        build = builds.setdefault(key, {"name": test["name"], "filelist": test["filelist"], "top": test["top"],
                                        "sources": list(sources), "tests": [], "shared": False,
                                        "harness": harness_of(test["filelist"])[0]})
        build["tests"].append(test)
    for build in builds.values():
        if len({test["top"] for test in build["tests"]}) > 1:
            build["shared"] = True
            build["name"] = build["harness"]["build"] + "_" + os.path.splitext(os.path.basename(build["filelist"]))[0]
    return list(builds.values())


def write_shared_top(build, folder):
    """Write the file list and the top of a shared build into its folder.

    The top holds one harness and every test module of the build, which reach
    the harness as tb. Each test waits in the harness's start() unless +test=
    names it, so a run starts one test alone.
    """
    os.makedirs(folder, exist_ok=True)
    top_path = os.path.join(folder, f"{SHARED_TOP}.sv")
    with open(top_path, "w") as handle:
        handle.write("// Generated by dv/run_tests.py: the tests of one shared build, chosen by +test=\n\n")
        handle.write(f"module {SHARED_TOP};\n")
        handle.write(f"  {build['harness']['module']} tb ();\n")
        for top in dict.fromkeys(test["top"] for test in build["tests"]):
            handle.write(f"  {top} {top} ();\n")
        handle.write("endmodule\n")
    filelist_path = os.path.join(folder, "files.f")
    with open(filelist_path, "w") as handle:
        handle.write("\n".join(["+define+BZT_SHARED_HARNESS", "-f", build["filelist"],
                                 os.path.relpath(top_path, ROOT)]) + "\n")
    build["filelist"], build["top"] = os.path.relpath(filelist_path, ROOT), SHARED_TOP


def run_plusargs(build, test):
    """Plusargs of one test's run: its own, and +test= where the build holds other tests."""
    chosen = [f"+test={test['top']}"] if build["shared"] else []
    return chosen + [word for word in test["extra"] if word.startswith("+")]


def coverage_tests(entries, mode="listed", patterns=()):
    """Tests and seeds that make coverage runs, and the entries it leaves out.

    By default (listed) these are the runs of dv/coverage_runs.txt. The
    candidates are every entry on its first seed, without the layout-size
    entries of a test module that also runs at full size, and all is every
    entry on every seed. Entries whose file list holds no RTL are skipped.
    """
    full_size = {entry[1] for entry in entries if "_layout" not in entry[2]}
    listed = read_runs(COVERAGE_RUNS) if mode == "listed" else set()
    names = {entry[0] for entry in entries}
    for name, _ in listed:
        if name not in names:
            raise SystemExit(f"run_tests: {COVERAGE_RUNS}: no test {name} in dv/tests.txt")
    tests, left_out, skipped = [], [], []
    for entry in entries:
        if patterns and not any(fnmatch.fnmatch(entry[0], pattern) for pattern in patterns):
            continue
        seeds = entry[3].split(",")
        if mode == "listed":
            seeds = [seed for seed in seeds if (entry[0], seed) in listed]
        elif mode == "candidates":
            if "_layout" in entry[2] and entry[1] in full_size:
                left_out.append(entry[0])
                continue
            seeds = seeds[:1]
        if not seeds:
            left_out.append(entry[0])
            continue
        defines, sources = {}, []
        read_filelist(entry[2], defines, sources)
        if not any(source.startswith("rtl/") for source in sources):
            skipped.append(entry[0])
            continue
        tests.append({"name": entry[0], "top": entry[1], "filelist": entry[2],
                      "seeds": seeds, "extra": entry[4:]})
    return tests, left_out, skipped


def block_under_test(filelist):
    """Module name of the block that the top-level harness instantiates, or None."""
    harness, defines, sources = harness_of(filelist)
    if harness is None or any(name in defines for name in harness["stand_in"]):
        # Unit benches and stand-ins are not the block
        return None
    module = harness["blocks"][harness["infer"] in defines]
    if any(f"module {module}" in read_source(source) for source in sources):
        return module
    raise RuntimeError(f"{filelist}: the harness is used but module {module} is not in its sources")


def random_state_options(test, seed):
    """Options that start the block from a random register state drawn from the seed."""
    template = os.environ.get("SIM_RANDOM_STATE_OPT")
    if template is None:
        template = tool_setting("SIM_RANDOM_STATE_OPT")
    module = test["block"]
    if module is None or not template.strip():
        return []
    return shlex.split(template.replace("{seed}", str(seed)).replace("{module}", module))


def tool_setting(name):
    """Default of a tool setting, read from the make include of the tool commands."""
    with open(os.path.join(ROOT, "tools", "tools.mk")) as handle:
        for line in handle:
            key, sep, value = line.partition("?=")
            if sep and key.strip() == name:
                return value.strip()
    raise RuntimeError(f"tools/tools.mk has no {name}")


# A run that prints more than this has run away; it is stopped and fails
LOG_LIMIT = 20 * 1024 * 1024


def run_capped(cmd, log_path, timeout, env=None):
    """Run cmd with its output in log_path, stopped at the time or size limit.

    Return the output, the exit status (-1 when stopped) and the CPU seconds
    (user and system) of the command and the processes it waited for.
    """
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        note = ""
        while True:
            # Reap with wait4, which gives the CPU time of the run and its children
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            time.sleep(0.2)
            if time.time() - start > timeout:
                note = f"run_tests: wall-clock limit of {timeout} s reached, process stopped"
            elif os.path.getsize(log_path) > LOG_LIMIT:
                note = f"run_tests: output over {LOG_LIMIT} bytes, run stopped"
            if note:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                break
        proc.returncode = os.waitstatus_to_exitcode(status)
    if os.path.getsize(log_path) > LOG_LIMIT:
        with open(log_path, "r+") as log:
            log.truncate(LOG_LIMIT)
    with open(log_path, "a") as log:
        if note:
            log.write("\n" + note + "\n")
    with open(log_path, errors="replace") as log:
        output = log.read()
    return output, (-1 if note else proc.returncode), usage.ru_utime + usage.ru_stime


def cores():
    """Cores this process may run on."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def read_times(path, column=2):
    """Seconds of each test and seed in an earlier run, and the longest seed of each test.

    Column 2 holds the wall time and column 3 the CPU time of a run.
    """
    times = {}
    if path and os.path.exists(path):
        for entry in read_list(path):
            seconds = float(entry[column if len(entry) > column else 2])
            times[(entry[0], entry[1])] = seconds
            times[entry[0]] = max(seconds, times.get(entry[0], 0.0))
    return times


# CPU times of every run of a whole make test, committed so that a fresh
# clone, as in CI, also starts its longest runs first
RECORDED_TIMES = os.path.join(ROOT, "dv", "test_times.txt")


def run_order(tests, build):
    """Runs of the tests as (test, seeds), the longest first.

    The seeds of a unit test run one after the other in one slot, so that
    they may reuse the compile of the first (see cache_options). Each seed of
    a top-level test runs on its own. The CPU times of the runs in the build
    folder are used, and the recorded ones for the others, because CPU time
    depends less on the load of the machine than wall time. A run of unknown time
    takes the longest time of its test, and a test of unknown time goes
    first, because it may be long.
    """
    last = read_times(RECORDED_TIMES, 3)
    last.update(read_times(os.path.join(build, "times.txt"), 3))
    groups = []
    for test in sorted(tests, key=weight, reverse=True):
        if test["block"] is None:
            groups.append((test, list(test["seeds"])))
        else:
            groups += [(test, [seed]) for seed in test["seeds"]]

    def seconds(group):
        test, seeds = group
        return sum(last.get((test["name"], seed), last.get(test["name"], float("inf"))) for seed in seeds)

    groups.sort(key=lambda group: -seconds(group))
    return groups


def record_times(times, path):
    """Write the CPU and wall times of a whole run as the recorded times."""
    with open(path, "w") as handle:
        handle.write("# Generated by dv/run_tests.py --record from a whole make test: test, seed,\n"
                     "# wall and CPU seconds of each run, by which a run without earlier times\n"
                     "# starts its longest runs first\n")
        handle.writelines(f"{name} {seed} {seconds:.1f} {cpu:.1f}\n" for name, seed, seconds, cpu in sorted(times))


def weight(test):
    """Rough cost of one run, so that the longest runs start first."""
    if test["top"] == "tb_stress":
        return 3
    return 2 if harness_key(test) is not None else 1


def run_one(test, seed, cmd, log_path, timeout):
    """Run one seed of a test; return the test, seed, verdict, wall and CPU seconds, log and MEASURE lines."""
    start = time.time()
    output, code, cpu = run_capped(cmd, log_path, timeout)
    # A test passes only if it exits 0 and prints its own PASS line
    passed = code == 0 and f"{test['top']}: PASS" in output
    measures = [line for line in output.splitlines() if line.startswith("MEASURE")]
    return test, seed, passed, time.time() - start, cpu, log_path, measures


def run_seeds(test, seeds, sim, seed_opt, top_opt, build, timeout):
    """Run seeds of one test one after the other; return the result of each as run_one does."""
    return [run_one(test, seed, sim_command(test, seed, sim, seed_opt, top_opt),
                    os.path.join(build, f"{test['name']}.seed{seed}.log"), timeout) for seed in seeds]


def cache_options(folder):
    """Options that let the runs of one design share its compile through a cache folder.

    The folder starts empty in every make test and is removed at its end.
    Runs of one design may write it at the same time.
    """
    template = os.environ.get("SIM_CACHE_OPT")
    if template is None:
        template = tool_setting("SIM_CACHE_OPT")
    if not template.strip():
        return []
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    return shlex.split(template.replace("{dir}", folder))


def sim_command(test, seed, sim, seed_opt, top_opt):
    return (sim + ["-f", test["filelist"]] + test["extra"] + [top_opt, test["top"], seed_opt, seed]
            + random_state_options(test, seed))


def read_runs(path):
    """Pairs of test name and seed listed one a line in path."""
    runs = set()
    for entry in read_list(path):
        if len(entry) != 2:
            raise SystemExit(f"run_tests: {path}: expected a test name and a seed: {' '.join(entry)}")
        runs.add((entry[0], entry[1]))
    return runs


# Runs that make coverage makes in CI, which make test then leaves out
COVERAGE_RUNS = os.path.join(ROOT, "dv", "coverage_runs.txt")


def build_and_run(build, folder, threads, args, runs):
    """Build once under Verilator, then queue every seed of every test of the build."""
    binary, build_log = verilate(build, os.path.join(folder, build["name"]), threads, args.build_timeout)
    queued = []
    for test in build["tests"]:
        for seed in test["seeds"]:
            if binary is None:
                queued.append(runs.submit(lambda t=test, s=seed: (t, s, False, 0.0, 0.0, build_log, [])))
                continue
            cmd = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + run_plusargs(build, test)
            log_path = os.path.join(folder, f"{test['name']}.seed{seed}.log")
            queued.append(runs.submit(run_one, test, seed, cmd, log_path, args.timeout))
    return queued


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=0, help="runs at a time; 0 for one a core")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock seconds after which a stuck run is stopped")
    parser.add_argument("--verilator", action="store_true",
                        help="build and run each test under Verilator instead of SIM_CMD")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--leave-coverage-runs", action="store_true",
                        help="leave out the runs of dv/coverage_runs.txt, which make coverage makes, for CI")
    parser.add_argument("--record", action="store_true",
                        help=f"also write the run times into {os.path.relpath(RECORDED_TIMES, ROOT)}")
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()
    jobs = args.jobs or cores()
    if args.record and (args.patterns or args.verilator):
        print("run_tests: --record takes a whole run in the simulator")
        return 2

    # One simulator thread a run, because the runs already fill the cores
    sim = shlex.split(os.environ.get("SIM_CMD", "")) + shlex.split(os.environ.get("SIM_RUN_OPT", ""))
    if not args.verilator and not sim:
        print("run_tests: SIM_CMD is not set")
        return 2
    seed_opt = os.environ.get("SIM_SEED_OPT", "--seed")
    top_opt = os.environ.get("SIM_TOP_OPT", "--top")
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)
    cache = os.path.join(build, "sim_cache")
    if not args.verilator:
        sim += cache_options(cache)

    known = {entry[0] for entry in read_list(args.known)} if os.path.exists(args.known) else set()
    entries = read_list(args.list)
    seeds_of = {entry[0]: entry[3].split(",") for entry in entries}
    left = set()
    if args.leave_coverage_runs:
        left = read_runs(COVERAGE_RUNS)
        for name, seed in left:
            if seed not in seeds_of.get(name, []):
                print(f"run_tests: {os.path.relpath(COVERAGE_RUNS, ROOT)}: {name} seed {seed} is not in the list")
                return 2
    left_here = 0
    tests = []
    for entry in entries:
        name, top, filelist, seeds = entry[0], entry[1], entry[2], seeds_of[entry[0]]
        if args.patterns and not any(fnmatch.fnmatch(name, p) for p in args.patterns):
            continue
        try:
            block = block_under_test(filelist)
        except (OSError, RuntimeError) as exc:
            print(f"run_tests: {name}: {exc}")
            return 2
        if left:
            left_here += sum((name, seed) in left for seed in seeds)
            seeds = [seed for seed in seeds if (name, seed) not in left]
            if not seeds:
                continue
        tests.append({"name": name, "top": top, "filelist": filelist, "seeds": seeds,
                      "extra": entry[4:], "block": block})
    if left:
        print(f"run_tests: {left_here} runs left to make coverage, which runs them under Verilator")
    if not tests:
        print("run_tests: no test matches")
        return 2

    runs = sum(len(test["seeds"]) for test in tests)
    passed = failed = known_failed = 0
    failures = []
    times = []
    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        if args.verilator:
            # One build per harness and size, shared by its tests; builds share the cores
            builds = plan_builds(tests)
            print(f"run_tests: {len(tests)} tests, {runs} runs in {len(builds)} builds, {jobs} at a time",
                  flush=True)
            with ThreadPoolExecutor(max_workers=max(1, jobs // 4)) as builders:
                queued = [builders.submit(build_and_run, b, build, 4, args, pool) for b in builds]
                futures = [run for future in queued for run in future.result()]
        else:
            print(f"run_tests: {len(tests)} tests, {runs} runs, {jobs} at a time", flush=True)
            # Start the longest runs first, so that the cores end together
            futures = [pool.submit(run_seeds, test, seeds, sim, seed_opt, top_opt, build, args.timeout)
                       for test, seeds in run_order(tests, build)]
        results = (result for future in as_completed(futures)
                   for result in (future.result() if not args.verilator else [future.result()]))
        for test, seed, ok, seconds, cpu, log_path, measures in results:
            name = test["name"]
            times.append((name, seed, seconds, cpu))
            for line in measures:
                print(f"  {name}: {line}")
            if ok:
                passed += 1
                state = "pass" + (" (listed as a known failure)" if name in known else "")
            elif name in known:
                known_failed += 1
                state = "known failure"
            else:
                failed += 1
                failures.append(log_path)
                state = "FAIL"
            print(f"  {name} seed {seed}: {state} ({seconds:.1f} s, {cpu:.1f} s CPU)", flush=True)
    shutil.rmtree(cache, ignore_errors=True)
    # Keep the wall and CPU time of every run, by which the next run and make coverage order their runs.
    # A run of some tests keeps the times of the others.
    times_path = os.path.join(build, "times.txt")
    made = {(name, seed) for name, seed, _, _ in times}
    kept = [(entry[0], entry[1], float(entry[2]), float(entry[3])) for entry in
            (read_list(times_path) if os.path.exists(times_path) else [])
            if len(entry) == 4 and (entry[0], entry[1]) not in made]
    with open(times_path, "w") as handle:
        handle.writelines(f"{name} {seed} {seconds:.1f} {cpu:.1f}\n"
                          for name, seed, seconds, cpu in sorted(times + kept))
    if args.record:
        record_times(times, RECORDED_TIMES)
        print(f"run_tests: run times recorded in {os.path.relpath(RECORDED_TIMES, ROOT)}")
    for path in dict.fromkeys(failures):
        print(f"run_tests: see {os.path.relpath(path, ROOT)}")
    if known_failed:
        print(f"run_tests: {known_failed} runs failed that are listed as known issues")
    print(f"run_tests: {time.time() - start:.0f} s wall, {sum(row[3] for row in times):.0f} s CPU in the runs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
