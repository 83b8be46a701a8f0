#!/usr/bin/env python3
# =============================================================================
# formal_run.py : runs the proof tasks side by side
# =============================================================================

import argparse
import os
import re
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
    # a task name on a line of its own, then its expect and reason lines,
    # indented (format in the header of the file)
    known = {}
    name = None
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        if not raw[0].isspace():
            name = raw.strip()
            if " " in name or name in known:
                sys.exit(f"{path}:{number}: {name!r} is not a new task name")
            known[name] = {}
            continue
        field, _, value = raw.strip().partition(" ")
        if name is None or field not in ("expect", "reason") or field in known[name] \
                or not value.strip():
            sys.exit(f"{path}:{number}: expected one expect and one reason line under a task")
        known[name][field] = value.strip()
    for name, entry in known.items():
        if set(entry) != {"expect", "reason"}:
            sys.exit(f"{path}: {name} needs an expect and a reason line")
        try:
            entry["pattern"] = re.compile(entry["expect"])
        except re.error as error:
            sys.exit(f"{path}: {name}: expect is no regular expression ({error})")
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


def failed_assertions(workdir):
    logfile = workdir / "logfile.txt"
    if not logfile.exists():
        return []
    return re.findall(r"failed assertion (\S+)", logfile.read_text(errors="replace"))


def wait_child(pid, limit):
    # The processor time of the child and of every descendant it waited for,
    # which tells the work of a task apart from the load of the machine.
    end = None if limit is None else time.monotonic() + limit
    while True:
        done, status, usage = os.wait4(pid, os.WNOHANG)
        if done == pid:
            return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
        if end is not None and time.monotonic() >= end:
            return None, 0.0
        time.sleep(0.5)


def group_time(group):
    # processor time of every live process of the group, with the children
    # each has waited for
    ticks = os.sysconf("SC_CLK_TCK")
    total = 0.0
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15]) / ticks
    return total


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
        code, cpu = wait_child(process.pid, task["limit"])
        timed_out = code is None
        if timed_out:
            # the solvers stopped with the task are never waited for by it
            group_cpu = group_time(process.pid)
            os.killpg(process.pid, signal.SIGTERM)
            code, cpu = wait_child(process.pid, 30)
            if code is None:
                os.killpg(process.pid, signal.SIGKILL)
                code, cpu = wait_child(process.pid, None)
        if timed_out:
            cpu = max(cpu, group_cpu)
        # the Popen object must not reap the child a second time
        process.returncode = code
    seconds = time.monotonic() - start
    task["cpu"] = cpu

    if timed_out:
        return False, f"time-out at {task['limit']} s", seconds, log
    if task["kind"] == "sby":
        status = sby_status(workdir)
        failed = failed_assertions(workdir) if status == "FAIL" else []
        if failed:
            status = f"FAIL, failed {', '.join(failed)}"
        return code == 0 and status == "PASS", status if status != "PASS" else "", seconds, log
    if task["kind"] == "reach":
        # The assertion is the negated cover, so its counterexample is the
        # trace. Only a failed reach_ assertion counts, never another one.
        status = sby_status(workdir)
        traces = list(workdir.glob("engine_*/trace*.vcd"))
        failed = failed_assertions(workdir)
        others = [name for name in failed if not name.split(".")[-1].startswith("reach_")]
        if status == "FAIL" and traces and failed and not others:
            return True, f"reached, trace {traces[0]}", seconds, log
        if others:
            return False, f"failed {', '.join(others)}", seconds, log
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
        if name in known and passed and known[name]["pattern"].fullmatch("PASS"):
            # an undecided task whose entry allows it to end either way
            verdict = "PASS"
            note = "listed as undecided, passed this time"
        elif name in known and passed:
            verdict = "XPASS"
            note = f"listed in known_failures but passes, see {log}"
        elif name in known and known[name]["pattern"].fullmatch(note):
            verdict = "XFAIL"
            note = f"known failure, {note}"
        elif name in known:
            verdict = "FAIL"
            note = f"listed, but not with its expected failure: {note or 'no note'}, see {log}"
        else:
            verdict = "PASS" if passed else "FAIL"
            if not passed:
                note = f"{note}, see {log}" if note else f"see {log}"
        cpu = task.get("cpu", 0.0)
        line = (f"{verdict:<6} {name:<{width}} {seconds:7.0f} s  {cpu:7.0f} s cpu"
                + (f"  {note}" if note else ""))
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
    cpu = sum(task.get("cpu", 0.0) for task in tasks)
    # the failing lines again, so that a log cut to its last lines names them
    for task in tasks:
        verdict, line = results[task["name"]]
        if verdict not in ("PASS", "XFAIL"):
            print(f"failing: {line}")
    print(f"formal: {wall:.0f} s wall time at {options.jobs} jobs, {cpu:.0f} s of processor "
          f"time, {expected} known failures (XFAIL), which do not fail the target")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
