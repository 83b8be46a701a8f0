#!/usr/bin/env python3
# =============================================================================
# formal_run.py : runs the proof tasks side by side
# =============================================================================

import argparse
import os
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from threading import Lock


# -----------------------------------------------------------------------------
# Task table
# -----------------------------------------------------------------------------

def read_tasks(path):
    tasks = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 5 or words[3] not in ("sby", "reach", "make"):
            sys.exit(f"{path}:{number}: expected name, folder, limit, kind and arguments")
        tasks.append({
            "name": words[0],
            "folder": words[1],
            "limit": int(words[2]),
            "kind": words[3],
            "args": words[4:],
        })
    names = [task["name"] for task in tasks]
    if len(set(names)) != len(names):
        sys.exit(f"{path}: a task name is given twice")
    return tasks


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        name, _, reason = line.strip().partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: {name} has no reason")
        known[name] = reason.strip()
    return known


# -----------------------------------------------------------------------------
# One task
# -----------------------------------------------------------------------------

def sby_status(workdir):
    status = workdir / "status"
    if not status.exists():
        return "no status"
    words = status.read_text().split()
    return words[0] if words else "empty status"


def run_task(task, root, build):
    folder = build / task["folder"]
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / f"{task['name']}.log"
    if task["kind"] in ("sby", "reach"):
        sby_file, sby_task = task["args"]
        # A work folder of its own per task, because tasks that share a
        # prefix also share a status database, which two starts can race on.
        workdir = folder / f"run_{sby_task}"
        command = ["sby", "-f", "-d", str(workdir), sby_file, sby_task]
        cwd = root / "formal" / task["folder"]
    else:
        command = ["make", "--no-print-directory", "-C", str(root)] + task["args"]
        cwd = root

    start = time.monotonic()
    with open(log, "w") as out:
        # own process group, so a time-out stops the solvers too
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=task["limit"])
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            code = None
            timed_out = True
    seconds = time.monotonic() - start

    if timed_out:
        return False, f"time-out at {task['limit']} s", seconds, log
    if task["kind"] == "sby":
        status = sby_status(workdir)
        return code == 0 and status == "PASS", status if status != "PASS" else "", seconds, log
    if task["kind"] == "reach":
        # the assertion is the negated cover, so its counterexample is the trace
        status = sby_status(workdir)
        traces = list(workdir.glob("engine_*/trace*.vcd"))
        if status == "FAIL" and traces:
            return True, f"reached, trace {traces[0]}", seconds, log
        return False, f"not reached ({status})", seconds, log
    return code == 0, "" if code == 0 else f"exit {code}", seconds, log


# -----------------------------------------------------------------------------
# All tasks
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--tasks", type=Path, required=True)
    parser.add_argument("--known", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=None)
    options = parser.parse_args()

    # sby runs in the proof's own folder, so a relative work folder would land there
    options.build = options.build.resolve()
    tasks = read_tasks(options.tasks)
    known = read_known(options.known)
    names = {task["name"] for task in tasks}
    for name in known:
        if name not in names:
            sys.exit(f"{options.known}: {name} is not a task")
    if options.only:
        for name in options.only:
            if name not in names:
                sys.exit(f"no task {name}")
        tasks = [task for task in tasks if task["name"] in options.only]
    options.build.mkdir(parents=True, exist_ok=True)

    # longest limit first, so the long tasks do not start last
    order = sorted(tasks, key=lambda task: -task["limit"])
    lock = Lock()
    results = {}
    width = max(len(task["name"]) for task in tasks)

    def one(task):
        try:
            passed, note, seconds, log = run_task(task, options.root, options.build)
        except OSError as error:
            passed, note, seconds, log = False, f"not run: {error}", 0.0, "-"
        name = task["name"]
        if name in known:
            verdict = "XPASS" if passed else "XFAIL"
            note = ("listed in known_failures but passes" if passed
                    else f"known failure: {known[name]}" + (f" ({note})" if note else ""))
        else:
            verdict = "PASS" if passed else "FAIL"
            if not passed:
                note = f"{note}, see {log}" if note else f"see {log}"
        line = f"{verdict:<6} {name:<{width}} {seconds:7.0f} s" + (f"  {note}" if note else "")
        with lock:
            results[name] = (verdict, line)
            print(line, flush=True)

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        list(pool.map(one, order))
    wall = time.monotonic() - start

    summary = options.build / "summary.txt"
    summary.write_text("".join(results[task["name"]][1] + "\n" for task in tasks))
    verdicts = [results[task["name"]][0] for task in tasks]
    passed = verdicts.count("PASS")
    expected = verdicts.count("XFAIL")
    failed = len(verdicts) - passed - expected
    print(f"formal: {wall:.0f} s wall time at {options.jobs} jobs, "
          f"{expected} known failures (XFAIL), which do not fail the target")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
