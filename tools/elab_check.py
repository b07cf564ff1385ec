#!/usr/bin/env python3
# =============================================================================
# elab_check.py : verdict of the structural design read
# =============================================================================

import argparse
import json
import re
import sys

KNOWN_LINES = [
    re.compile(r"^generated-by: gatesyn \S+"),
    re.compile(r"^Note: \[[A-Z]+-\d+(/\w+)?\] "),
]
REQUIRED_CHECKS = {"ran": "pass", "lint_rules": "pass"}


def check_record(path, exit_code):
    problems = []
    try:
        with open(path) as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        return [f"run record unreadable: {error}"]

    if record.get("schema") != "run-record/0":
        problems.append(f"unknown record schema {record.get('schema')!r}")
    if record.get("step") != "lint":
        problems.append(f"record is of step {record.get('step')!r}, not lint")
    if record.get("exit_code") != exit_code:
        problems.append(
            f"record exit code {record.get('exit_code')} differs from {exit_code}"
        )
    if record.get("end") != "pass":
        problems.append(f"run ended {record.get('end')!r}")
    for reason in record.get("reasons", []):
        problems.append(f"{reason.get('code')}: {reason.get('detail')}")

    states = {check.get("name"): check.get("state") for check in record.get("checks", [])}
    for name, wanted in REQUIRED_CHECKS.items():
        if states.get(name) != wanted:
            problems.append(f"check {name} is {states.get(name)!r}")

    counts = record.get("counts")
    if not isinstance(counts, dict):
        problems.append("record has no counts")
    else:
        if counts.get("errors") != 0:
            problems.append(f"{counts.get('errors')} errors")
        if counts.get("warnings") != 0:
            problems.append(
                f"{counts.get('warnings')} warnings {counts.get('warnings_by_code')}"
            )
    return problems


def check_log(path):
    problems = []
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return [f"log unreadable: {error}"]
    for line in lines:
        if not line.strip():
            continue
        if not any(pattern.match(line) for pattern in KNOWN_LINES):
            problems.append(f"{path}: {line}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--record", required=True)
    parser.add_argument("--exit-code", type=int, required=True)
    parser.add_argument("--log", action="append", default=[])
    args = parser.parse_args()

    problems = check_record(args.record, args.exit_code)
    for log in args.log:
        problems += check_log(log)

    if problems:
        print("elab: FAIL")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("elab: PASS (no latch, loop, undriven or multiply driven net)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
