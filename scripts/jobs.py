#!/usr/bin/env python3
# =============================================================================
# jobs.py : job slots and parallel runs
# =============================================================================

import argparse
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

# A Verilator build holds one slot, so it compiles with one process. A failed
# build raises with the error lines of its log. A build that succeeds keeps its
# executable and drops its objects and precompiled headers (about 170 MB a
# build), which ccache gives back at once if the folder is built again.
ERROR_LINE = re.compile(r"error|fatal|no space|killed|cannot|undefined reference", re.I)


def error_lines(log, count=12):
    """The last error lines of a log, else its last lines, each cut to 300 characters."""
    text = Path(log).read_text(errors="replace").splitlines() if log and Path(log).exists() else []
    found = [line for line in text if ERROR_LINE.search(line)] or text
    return "\n".join("    " + line[:300] for line in found[-count:])


try:
    import cocotb_tools.runner

    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 1
    _verilator_build = cocotb_tools.runner.Verilator.build

    def _build(self, *args, **kwargs):
        try:
            _verilator_build(self, *args, **kwargs)
        except Exception as error:
            raise RuntimeError(f"{error}\n{error_lines(kwargs.get('log_file'))}") from error
        for pattern in ("*.o", "*.gch", "*.a"):
            for path in Path(self.build_dir).glob(pattern):
                path.unlink()

    cocotb_tools.runner.Verilator.build = _build
except ImportError:
    pass


# =============================================================================
# Job slots
# =============================================================================
# A process started by make holds one slot, and every further job takes a
# token from make's jobserver. Make 4.3 and older close the jobserver pipe
# of a recipe that does not call make, so there, as outside make, each
# process counts JOBS slots of its own, else one per core.

def job_count():
    text = os.environ.get("JOBS", "")
    return int(text) if text.isdigit() and int(text) > 0 else len(os.sched_getaffinity(0))


class Slots:
    def __init__(self):
        self.own = threading.Lock()
        self.local = None
        auth = re.search(r"--jobserver-auth=(?:fifo:(\S+)|(\d+),(\d+))", os.environ.get("MAKEFLAGS", ""))
        # The fifo is opened non-blocking, so that a thread that loses a token
        # to another process goes back to checking its own slot. A pipe shared
        # with make cannot be made non-blocking, so it is not used.
        try:
            if auth and auth[1]:
                self.read_fd = self.write_fd = os.open(auth[1], os.O_RDWR | os.O_NONBLOCK)
            else:
                raise OSError
        except OSError:
            self.local = threading.Semaphore(job_count() - 1)

    def acquire(self):
        while True:
            if self.own.acquire(blocking=False):
                return None
            if self.local is not None:
                if self.local.acquire(timeout=0.2):
                    return b"+"
            elif select.select([self.read_fd], [], [], 0.2)[0]:
                try:
                    token = os.read(self.read_fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def release(self, token):
        if token is None:
            self.own.release()
        elif self.local is not None:
            self.local.release()
        else:
            os.write(self.write_fd, token)


SLOTS = None
SLOTS_LOCK = threading.Lock()


def slotted(function):
    """The function, wrapped to run inside a slot."""
    global SLOTS
    with SLOTS_LOCK:
        SLOTS = SLOTS or Slots()

    def call(*args):
        token = SLOTS.acquire()
        try:
            return function(*args)
        finally:
            SLOTS.release(token)
    return call


def pool_map(function, items):
    """Calls function on every item in parallel, each call inside a slot, and keeps the order."""
    items = list(items)
    with ThreadPoolExecutor(max_workers=max(1, min(len(items), job_count()))) as pool:
        return list(pool.map(slotted(function), items))


# =============================================================================
# Processes
# =============================================================================

def run_logged(command, log, timeout, env=None):
    """Exit code of a command whose output goes to log, or None after a time-out."""
    Path(log).parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        process = subprocess.Popen(command, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\nkilled after {timeout} s\n")
            return None


def tail(log, lines=30):
    """The error lines of a log and then its last lines, each cut to 300 characters."""
    text = Path(log).read_text(errors="replace").rstrip().splitlines() if Path(log).exists() else []
    found = [line for line in text[:-lines] if ERROR_LINE.search(line)][-lines:]
    return "\n".join("    " + line[:300] for line in found + text[-lines:])


def run_worker(command, results, test, timeout):
    """Verdict, seconds and message of one test run in a worker process."""
    results = Path(results)
    results.unlink(missing_ok=True)
    log = results.with_name("worker.log")
    started = time.monotonic()
    code = run_logged(command, log, timeout)
    elapsed = time.monotonic() - started
    if code is None:
        return "ERROR", elapsed, f"timed out after {timeout} s"
    if not results.exists():
        return "ERROR", elapsed, f"no results (exit code {code}), see {log}"
    verdict, message = "ERROR", "test not found in results"
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        if case.get("name", "").endswith(test):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            verdict, message = ("PASS", "") if problem is None else \
                ("FAIL", (problem.get("message") or problem.text or "").strip())
    if verdict == "PASS" and code != 0:
        verdict, message = "ERROR", f"worker exit code {code}, see {log}"
    return verdict, elapsed, message


# =============================================================================
# Runner plumbing
# =============================================================================

def run_plan(plan, build, run_test, no_build=False):
    """Builds every configuration of a plan, then runs its tests, all in slots.

    Returns rows (configuration, test, verdict, seconds, message) in plan order.
    """
    def build_one(config):
        started = time.monotonic()
        try:
            if not no_build:
                build(config)
        except Exception as error:
            text = str(error).strip() or type(error).__name__
            print(f"build of {config} failed: {text}", flush=True)
            return f"build failed: {text.splitlines()[0]}"
        if not no_build:
            print(f"built {config} in {time.monotonic() - started:.0f} s", flush=True)
        return None

    def test_one(entry):
        config, module, test, error = entry
        if error:
            return config, test, "ERROR", 0.0, error
        verdict, elapsed, message = run_test(config, module, test)
        print(f"{verdict:5} {config:8} {test} ({elapsed:.1f} s)", flush=True)
        return config, test, verdict, elapsed, message

    # a configuration's tests start as soon as its build is done
    with ThreadPoolExecutor(max_workers=job_count()) as pool:
        builds = {pool.submit(slotted(build_one), config): config for config in plan}
        tests = []
        for future in as_completed(builds):
            config = builds[future]
            tests += [pool.submit(slotted(test_one), (config, module, test, future.result()))
                      for module, test in plan[config]]
        rows = {(row[0], row[1]): row for row in (future.result() for future in tests)}
    return [rows[config, test] for config, entries in plan.items() for _, test in entries]


def unit_main(script, names, run_config, log_dir, timeout=3600):
    """Command line of a unit runner. One configuration runs in this process,
    several run in parallel, one child process each."""
    parser = argparse.ArgumentParser(description=f"Build and run the {Path(script).parent.name} unit tests")
    parser.add_argument("names", nargs="*", help="configurations (default: all)")
    parser.add_argument("--config", action="append", default=[], help="configuration to run")
    parser.add_argument("--test", action="append", default=[], help="test to run (default: all)")
    parser.add_argument("--jobs", type=int, help="configurations run at once")
    args = parser.parse_args()
    selected = args.names + args.config or list(names)
    unknown = [name for name in selected if name not in names]
    if unknown:
        parser.error(f"unknown configuration {', '.join(unknown)}")
    if args.jobs:
        os.environ["JOBS"] = str(args.jobs)
    if args.test:
        os.environ["TESTCASE"] = ",".join(args.test)
        os.environ["COCOTB_TEST_FILTER"] = r"(^|\.)(" + "|".join(map(re.escape, args.test)) + ")$"

    if len(selected) == 1:
        try:
            tests, failed = run_config(selected[0])
        except RuntimeError as error:
            print(f"{selected[0]}: {error}")
            return 1
        print(f"{selected[0]}: {tests} tests, {failed} failed")
        return 1 if failed or not tests else 0

    # Every child prints its counts as its last line.
    def one(name):
        log = Path(log_dir) / f"{name}.log"
        started = time.monotonic()
        code = run_logged([sys.executable, str(script), name], log, timeout)
        found = re.findall(rf"^{re.escape(name)}: (\d+) tests, (\d+) failed$", log.read_text(errors="replace"),
                           re.M)
        tests, failed = map(int, found[-1]) if found else (0, 0)
        good = code == 0 and tests > 0 and not failed
        state = "timed out" if code is None else f"{tests} tests, {failed} failed"
        print(f"{'PASS' if good else 'FAIL':5} {name} ({state}, {time.monotonic() - started:.0f} s)"
              + ("" if good else f", see {log}\n{tail(log)}"), flush=True)
        return tests, failed, good

    rows = pool_map(one, selected)
    tests, failed = sum(row[0] for row in rows), sum(row[1] for row in rows)
    broken = sum(1 for row in rows if not row[2])
    print(f"{tests - failed} passed, {failed} failed" + (f", {broken} configurations failed" if broken else ""))
    return 0 if not broken else 1


# =============================================================================
# Command line
# =============================================================================
# One shell command per input line, NAME<tab>COMMAND. Prints a line per job
# and writes NAME<tab>STATUS<tab>SECONDS to results.tsv in the log folder.

def main():
    parser = argparse.ArgumentParser(description="Run shell commands in parallel within the job slots")
    parser.add_argument("--logs", type=Path, required=True, help="folder for the job logs")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds each job may take")
    args = parser.parse_args()
    entries = [line.split("\t", 1) for line in sys.stdin.read().splitlines() if line.strip()]
    if not entries or any(len(entry) != 2 for entry in entries):
        print("jobs.py: expected NAME<tab>COMMAND lines")
        return 1

    def one(entry):
        name, command = entry
        log = args.logs / f"{name}.log"
        started = time.monotonic()
        code = run_logged(["bash", "-c", command], log, args.timeout)
        status = "timeout" if code is None else str(code)
        print(f"{'PASS' if code == 0 else 'FAIL':5} {name} ({time.monotonic() - started:.0f} s)"
              + ("" if code == 0 else f", see {log}\n{tail(log)}"), flush=True)
        return f"{name}\t{status}\t{time.monotonic() - started:.0f}\n"

    rows = pool_map(one, entries)
    (args.logs / "results.tsv").write_text("".join(rows))
    return 0 if all(row.split("\t")[1] == "0" for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
