"""Run every task of every proof harness in dv/formal through SymbiYosys and summarize."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"

# Every task must finish within ten minutes. The runner kills a task that overruns its own sby
# timeout by this margin.
MAX_TIMEOUT = 600
KILL_MARGIN = 60


def sby_tasks(path):
    """Tasks of one .sby file with the mode, depth and timeout that apply to each."""
    section = None
    tasks = []
    options = []
    engines = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section == "tasks":
            tasks.append(line.split()[0])
        elif section == "options":
            options.append(line)
        elif section == "engines":
            engines.append(re.fullmatch(r"(?:([\w ]+):\s*)?(.+)", line).groups())
    if not tasks:
        tasks = [""]

    result = []
    for task in tasks:
        settings = {}
        for line in options:
            match = re.fullmatch(r"(?:([\w ]+):\s*)?(\w+)\s+(\S+)", line)
            if not match:
                raise SystemExit(f"formal: cannot read option line '{line}' in {path}")
            scope, key, value = match.groups()
            if scope and task not in scope.split():
                continue
            settings[key] = value
        if "timeout" not in settings:
            raise SystemExit(f"formal: {path} task '{task}' has no timeout")
        if int(settings["timeout"]) > MAX_TIMEOUT:
            raise SystemExit(f"formal: {path} task '{task}' has a timeout over {MAX_TIMEOUT} s")
        settings["engine"] = " / ".join(engine for scope, engine in engines
                                        if not scope or task in scope.split())
        result.append((task, settings))
    return result


def run_task(sby, task, settings, build):
    name = sby.parent.name + (f"_{task}" if task else "")
    workdir = build / name
    command = ["sby", "-f", "-d", str(workdir), sby.name] + ([task] if task else [])
    env = dict(os.environ, TMPDIR="/tmp")
    limit = int(settings["timeout"]) + KILL_MARGIN
    start = time.monotonic()
    log = build / f"{name}.log"
    with open(log, "w") as handle:
        try:
            process = subprocess.run(command, cwd=sby.parent, env=env, stdout=handle,
                                     stderr=subprocess.STDOUT, timeout=limit)
            code = process.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start

    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if code is None:
        status = "TIMEOUT"
    mode = settings.get("mode", "bmc")
    if status == "PASS" and mode == "prove":
        if settings["engine"].startswith("smtbmc"):
            verdict = (f"proved by k-induction at depth {settings.get('depth', '20')} "
                       f"({settings['engine']})")
        else:
            verdict = f"proved ({settings['engine']})"
        passed = True
    elif status == "PASS" and mode == "bmc":
        verdict = f"bounded to depth {settings.get('depth', '20')}, not proved"
        passed = False
    elif status == "PASS" and mode == "cover":
        verdict = f"every cover reached within depth {settings.get('depth', '20')}"
        passed = True
    else:
        failed = ("a cover was not reached" if mode == "cover"
                  else "failed (counterexample in the task's engine directory)")
        undecided = (f"undecided (the induction step fails at depth {settings.get('depth', '20')})"
                     if mode == "prove" and settings["engine"].startswith("smtbmc")
                     else "undecided")
        verdict = {"FAIL": failed,
                   "TIMEOUT": f"did not finish in {settings['timeout']} s",
                   "UNKNOWN": undecided}.get(status, f"error ({status}), see {log}")
        if status not in ("FAIL", "TIMEOUT", "UNKNOWN"):
            tail = log.read_text(errors="replace").strip().split("\n")[-4:]
            verdict += "".join("\n  | " + line for line in tail)
        # A k-induction run that stops early may still have finished its base case, which is a
        # bounded result and is printed as one
        base = workdir / "engine_0" / "logfile_basecase.txt"
        if (status in ("TIMEOUT", "UNKNOWN") and mode == "prove" and base.exists()
                and "Status: passed" in base.read_text()):
            verdict += f"; no counterexample within depth {settings.get('depth', '20')}, not proved"
        passed = False
    return name, passed, verdict, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--only", help="comma-separated harness or harness_task names")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    wanted = set(args.only.split(",")) if args.only else None

    jobs = []
    for sby in sorted(FORMAL.glob("*/*.sby")):
        for task, settings in sby_tasks(sby):
            name = sby.parent.name + (f"_{task}" if task else "")
            if wanted and name not in wanted and sby.parent.name not in wanted:
                continue
            jobs.append((sby, task, settings))
    if not jobs:
        print("formal: no proof tasks found")
        return 1

    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, sby, task, settings, build)
                   for sby, task, settings in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, passed, verdict, seconds = future.result()
            results.append((name, passed))
            print(f"{'PASS' if passed else 'FAIL'} {name}: {verdict} ({seconds:.0f} s)",
                  flush=True)

    failed = [name for name, passed in results if not passed]
    print(f"formal: {len(results) - len(failed)} passed, {len(failed)} failed "
          f"in {time.monotonic() - start:.0f} s")
    if failed:
        print("formal: failing: " + " ".join(sorted(failed)))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
