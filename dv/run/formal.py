#!/usr/bin/env python3
# =============================================================================
# formal.py : verdict, depth, engine and time of every proof task
# =============================================================================

import argparse
import os
import re
import sys


def sections(path):
    """Sections of an .sby file as lists of lines, comments dropped."""
    found = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].rstrip()
            header = re.match(r"^\[(\w+)\]", line)
            if header:
                current = header.group(1)
                found.setdefault(current, [])
            elif current and line.strip():
                found[current].append(line.strip())
    return found


def task_names(path):
    names = [line.split(":")[0].split()[0] for line in sections(path).get("tasks", [])]
    return names or [""]


def option(lines, name):
    for line in lines:
        words = line.split()
        if len(words) >= 2 and words[0] == name:
            return words[1]
    return None


def describe(mode, depth):
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "prove":
        return f"unbounded (induction length {depth})" if depth else "unbounded"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"{mode}, depth {depth}"


def task_result(workdir):
    """Verdict, seconds, engines and depth of one finished task directory."""
    config = os.path.join(workdir, "config.sby")
    if not os.path.exists(config):
        return None
    found = sections(config)
    mode = option(found.get("options", []), "mode") or "?"
    depth = option(found.get("options", []), "depth") or ("20" if mode in ("bmc", "cover") else "")
    engines = "; ".join(found.get("engines", [])) or "?"
    verdict, seconds = "no verdict", None
    status = os.path.join(workdir, "status")
    if os.path.exists(status):
        with open(status) as handle:
            words = handle.read().split()
        if words:
            verdict = words[0]
    log = os.path.join(workdir, "logfile.txt")
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            for line in handle:
                timing = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", line)
                if timing:
                    seconds = int(timing.group(1))
    return {"verdict": verdict, "seconds": seconds, "engines": engines,
            "proof": describe(mode, depth)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", help="folder of the task directories")
    parser.add_argument("--list", action="store_true", help="print each file and task, to run")
    parser.add_argument("jobs", nargs="+", help=".sby files that were run")
    args = parser.parse_args()

    if args.list:
        for job in args.jobs:
            for task in task_names(job):
                print(f"{job} {task}".rstrip())
        return 0
    if not args.dir:
        parser.error("--dir is needed unless --list is given")

    failed = 0
    print(f"{'Task':24} {'Result':10} {'Time':>7}  {'Proof':34} Engine")
    for job in args.jobs:
        name = os.path.basename(os.path.dirname(job))
        for task in task_names(job):
            label = f"{name}_{task}" if task else name
            result = task_result(os.path.join(args.dir, label))
            if result is None:
                print(f"{label:24} {'NOT RUN':10} {'':>7}  {'':34} (no task directory)")
                failed += 1
                continue
            seconds = f"{result['seconds']} s" if result["seconds"] is not None else "-"
            print(f"{label:24} {result['verdict']:10} {seconds:>7}  {result['proof']:34} "
                  f"{result['engines']}")
            if result["verdict"] != "PASS":
                failed += 1

    print(f"formal: {failed} task(s) without a pass" if failed else "formal: every task passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
