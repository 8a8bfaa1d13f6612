#!/usr/bin/env python3
"""Run the self-checking tests listed in dv/tests.txt."""
import argparse
import fnmatch
import os
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line.split())
    return entries


def verilate(test, build, threads, timeout):
    """Build one test into its own folder under Verilator; return the binary or None."""
    name, top = test["name"], test["top"]
    folder = os.path.join(build, name)
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "build.log")
    # Take '{default: '0} into enum members, which Verilator refuses as ENUMVALUE
    cmd = (shlex.split(os.environ.get("VERILATOR", "verilator"))
           + ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-ENUMVALUE", "-Irtl"]
           + ["-f", test["filelist"]]
           + [os.path.join(ROOT, source) for source in test["extra"] if not source.startswith("+")]
           + ["--top-module", top, "-j", str(threads), "--Mdir", folder, "-o", f"V{top}"])
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True)
        output, code = proc.stdout, proc.returncode
    except (subprocess.TimeoutExpired, OSError) as exc:
        output, code = f"run_tests: build stopped: {exc}\n", -1
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in cmd) + "\n" + output)
    binary = os.path.join(folder, f"V{top}")
    ok = code == 0 and os.path.exists(binary)
    print(f"  {name}: Verilator build {'done' if ok else 'FAILED'} ({time.time() - start:.1f} s)",
          flush=True)
    return (binary if ok else None), log_path


HARNESS = "dv/tb/tb_top.sv"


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


def block_under_test(filelist):
    """Module name of the block that the top-level harness instantiates, or None."""
    defines, sources = {}, []
    read_filelist(filelist, defines, sources)
    if HARNESS not in sources or "BZT_TRAIN_DUT" in defines:
        # Unit benches and the uncached stand-in are not the block
        return None
    module = "bzt_infer_top" if "BZT_INFER" in defines else "bzt_train_top"
    for source in sources:
        path = os.path.join(ROOT, source)
        if os.path.exists(path):
            with open(path, errors="replace") as handle:
                if f"module {module}" in handle.read():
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


def run_capped(cmd, log_path, timeout):
    """Run cmd with its output in log_path, stopped at the time or size limit."""
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(shlex.quote(part) for part in cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        note = ""
        while proc.poll() is None:
            time.sleep(0.2)
            if time.time() - start > timeout:
                note = f"run_tests: wall-clock limit of {timeout} s reached"
            elif os.path.getsize(log_path) > LOG_LIMIT:
                note = f"run_tests: output over {LOG_LIMIT} bytes, run stopped"
            if note:
                proc.kill()
                proc.wait()
                break
    if os.path.getsize(log_path) > LOG_LIMIT:
        with open(log_path, "r+") as log:
            log.truncate(LOG_LIMIT)
    with open(log_path, "a") as log:
        if note:
            log.write("\n" + note + "\n")
    with open(log_path, errors="replace") as log:
        output = log.read()
    return output, (-1 if note else proc.returncode)


def run_one(test, build, sim, seed_opt, top_opt, timeout, verilator=None):
    name, top, filelist, seeds = test["name"], test["top"], test["filelist"], test["seeds"]
    results = []
    if verilator:
        # Build once per test, then run each seed from random initial values
        binary, build_log = verilate(test, build, *verilator)
        if binary is None:
            return name, [(seed, False, 0.0, build_log, []) for seed in seeds]
        build = os.path.dirname(binary)
    for seed in seeds:
        log_path = os.path.join(build, f"{name}.seed{seed}.log")
        if verilator:
            cmd = ([binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
                   + [word for word in test["extra"] if word.startswith("+")])
        else:
            cmd = (sim + ["-f", filelist] + test["extra"] + [top_opt, top, seed_opt, seed]
                   + random_state_options(test, seed))
        start = time.time()
        output, code = run_capped(cmd, log_path, timeout)
        # A test passes only if it exits 0 and prints its own PASS line
        passed = code == 0 and f"{top}: PASS" in output
        measures = [line for line in output.splitlines() if line.startswith("MEASURE")]
        results.append((seed, passed, time.time() - start, log_path, measures))
    return name, results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) - 1))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--verilator", action="store_true",
                        help="build and run each test under Verilator instead of SIM_CMD")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("patterns", nargs="*")
    args = parser.parse_args()

    sim = shlex.split(os.environ.get("SIM_CMD", ""))
    verilator = None
    if args.verilator:
        # Share the cores between parallel builds
        verilator = (max(1, (os.cpu_count() or 2) // args.jobs), args.build_timeout)
    elif not sim:
        print("run_tests: SIM_CMD is not set")
        return 2
    seed_opt = os.environ.get("SIM_SEED_OPT", "--seed")
    top_opt = os.environ.get("SIM_TOP_OPT", "--top")
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)

    known = {entry[0] for entry in read_list(args.known)} if os.path.exists(args.known) else set()
    tests = []
    for entry in read_list(args.list):
        name, top, filelist, seeds = entry[0], entry[1], entry[2], entry[3].split(",")
        if args.patterns and not any(fnmatch.fnmatch(name, p) for p in args.patterns):
            continue
        try:
            block = block_under_test(filelist)
        except (OSError, RuntimeError) as exc:
            print(f"run_tests: {name}: {exc}")
            return 2
        tests.append({"name": name, "top": top, "filelist": filelist, "seeds": seeds,
                      "extra": entry[4:], "block": block})
    if not tests:
        print("run_tests: no test matches")
        return 2

    print(f"run_tests: {len(tests)} tests on {args.jobs} jobs")
    passed = failed = known_failed = 0
    failures = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, build, sim, seed_opt, top_opt, args.timeout, verilator)
                   for t in tests]
        for future in futures:
            name, results = future.result()
            for seed, ok, seconds, log_path, measures in results:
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
                print(f"  {name} seed {seed}: {state} ({seconds:.1f} s)", flush=True)
    for path in dict.fromkeys(failures):
        print(f"run_tests: see {os.path.relpath(path, ROOT)}")
    if known_failed:
        print(f"run_tests: {known_failed} runs failed that are listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
