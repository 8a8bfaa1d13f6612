#!/usr/bin/env python3
"""Run the SymbiYosys jobs of formal/ in parallel and judge their results."""
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FORMAL = os.path.join(ROOT, "formal")


def report(line):
    """Print one whole line, so that lines of parallel jobs do not mix."""
    sys.stdout.write(line + "\n")
    sys.stdout.flush()


def task_options(unit, task):
    """Return the mode and depth that the .sby file gives a task."""
    options = {}
    section = None
    with open(os.path.join(FORMAL, f"{unit}.sby")) as sby:
        for line in sby:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line:
                continue
            tags, _, setting = line.rpartition(":")
            if tags and task not in tags.split():
                continue
            key, _, value = setting.strip().partition(" ")
            options[key] = value.strip()
    return options.get("mode", "?"), options.get("depth", "-")


def run_job(job, build, timeout):
    """Run one unit:task pair and report its verdict."""
    result = judge_job(job, build, timeout)
    cpu = "-" if result[3] is None else f"{result[3]:.0f}"
    report(f"formal: {job} {result[1]} after {result[2]:.0f} s, {cpu} CPU s")
    return result


def judge_job(job, build, timeout):
    """Run one unit:task pair; return (job, verdict, seconds, cpu, detail)."""
    unit, task = job.split(":")
    # One prefix per job, because jobs of one unit share a status database
    # under their prefix and may run at the same time
    prefix = os.path.join(build, f"{unit}-{task}")
    workdir = f"{prefix}_{task}"
    log_path = os.path.join(build, f"{unit}_{task}.log")
    report(f"formal: {job} started")
    start = time.time()
    # Start each job in its own process group, so that a time-out stops its
    # solvers too
    with open(log_path, "w") as log:
        proc = subprocess.Popen(["sby", "-f", "--prefix", prefix, f"{unit}.sby", task],
                                cwd=FORMAL, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            return job, "TIMEOUT", time.time() - start, None, f"no result after {timeout} s"
    seconds = time.time() - start
    text = open(log_path).read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", text)
    if not done:
        return job, "ERROR", seconds, None, f"no verdict, see {log_path}"
    verdict = done[-1][0]
    detail = ""
    failed = re.findall(r"(?:failed assertion|unreached cover statement) (\S+)", text)
    if failed:
        detail = ", ".join(sorted(set(failed)))
    if code != 0 and verdict == "PASS":
        verdict = "ERROR"
    # Take the CPU time of the job and its solvers as SymbiYosys reports it
    cpu = re.findall(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    cpu = float(cpu[-1]) if cpu else None
    return job, verdict, seconds, cpu, detail or os.path.relpath(workdir, ROOT)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1500)
    parser.add_argument("job", nargs="+", help="unit:task, as in formal/UNIT.sby")
    args = parser.parse_args()

    build = os.path.abspath(os.path.join(ROOT, args.build))
    os.makedirs(build, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_job(job, build, args.timeout), args.job))

    # Print the table, the CPU time of the jobs that report it, then the verdict
    passed = 0
    total_cpu = 0.0
    unreported = []
    print(f"{'job':<20} {'mode':<6} {'depth':>5} {'result':<8} {'seconds':>8} {'cpu':>8}  detail")
    for job, verdict, seconds, cpu, detail in results:
        mode, depth = task_options(*job.split(":"))
        cpu_text = "-" if cpu is None else f"{cpu:.0f}"
        print(f"{job:<20} {mode:<6} {depth:>5} {verdict:<8} {seconds:8.0f} {cpu_text:>8}  {detail}")
        passed += verdict == "PASS"
        if cpu is None:
            unreported.append(job)
        else:
            total_cpu += cpu
    print(f"formal: {total_cpu:.0f} CPU s in the jobs that report it" +
          (f", none reported by {', '.join(unreported)}" if unreported else ""))
    print(f"formal: {passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
