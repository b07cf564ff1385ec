#!/usr/bin/env python3
# =============================================================================
# results.py : verdict and summary of a test run
# =============================================================================

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ElementTree


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            known[fields[0]] = fields[1]
    return known


def read_run(rc_path):
    """Exit code and log lines of one simulator run, or a reason why not."""
    log_path = rc_path[: -len(".rc")] + ".log"
    try:
        with open(rc_path) as handle:
            exit_code = int(handle.read().strip())
    except (OSError, ValueError):
        return None, [], "no exit code recorded"
    try:
        with open(log_path, errors="replace") as handle:
            lines = [line.strip() for line in handle.read().splitlines()]
    except OSError:
        return exit_code, [], "no log"
    return exit_code, lines, None


def judge_run(rc_path, is_pass_line, is_fail_line):
    exit_code, lines, problem = read_run(rc_path)
    log_path = rc_path[: -len(".rc")] + ".log"
    if problem:
        return f"{problem} ({log_path})"
    if exit_code == 124 or exit_code == 137:
        return f"wall-clock time-out ({log_path})"
    if exit_code != 0:
        return f"exit code {exit_code} ({log_path})"
    if any(is_fail_line(line) for line in lines):
        return f"FAIL line in log ({log_path})"
    if not any(is_pass_line(line) for line in lines):
        return f"no PASS line in log ({log_path})"
    return None


def unit_results(directory, units):
    for unit in units:
        reason = judge_run(
            os.path.join(directory, "unit", unit + ".rc"),
            lambda line: line == "PASS",
            lambda line: line.startswith("FAIL"),
        )
        yield f"unit/{unit}", reason


def case_results(directory, cases, case_dir):
    for case in cases:
        names = {case, os.path.join(case_dir, case), os.path.basename(case)}
        pattern = re.compile(r"^CASE (\S+) (PASS|FAIL)\b")

        def is_pass(line):
            found = pattern.match(line)
            return bool(found) and found.group(2) == "PASS" and found.group(1) in names

        def is_fail(line):
            found = pattern.match(line)
            return bool(found) and found.group(2) == "FAIL"

        reason = judge_run(os.path.join(directory, "top", case + ".rc"), is_pass, is_fail)
        yield f"top/{case}", reason


def model_results(directory):
    rc_path = os.path.join(directory, "model", "pytest.rc")
    xml_path = os.path.join(directory, "model", "junit.xml")
    exit_code, lines, problem = read_run(rc_path)
    if problem:
        yield "model", problem
        return
    last_line = next((line for line in reversed(lines) if line), "")
    try:
        root = ElementTree.parse(xml_path).getroot()
    except (OSError, ElementTree.ParseError) as error:
        yield "model", f"exit code {exit_code}, no test report: {last_line}"
        return

    count = 0
    for testcase in root.iter("testcase"):
        count += 1
        module = testcase.get("classname", "").split(".")[-1]
        name = f"model/{module}::{testcase.get('name')}"
        reason = None
        for kind in ("failure", "error", "skipped"):
            element = testcase.find(kind)
            if element is not None:
                message = (element.get("message") or "").splitlines()
                reason = f"{kind}: {message[0] if message else ''}"
                break
        yield name, reason

    if count == 0:
        yield "model", f"exit code {exit_code}, no test collected: {last_line}"
    elif exit_code not in (0, 1):
        yield "model", f"pytest exit code {exit_code}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--cases", default="")
    parser.add_argument("--case-dir", default="dv/tests/cases")
    parser.add_argument("--model", action="store_true")
    args = parser.parse_args()

    known = read_known(args.known)
    results = list(unit_results(args.dir, args.units.split()))
    results += list(case_results(args.dir, args.cases.split(), args.case_dir))
    if args.model:
        results += list(model_results(args.dir))

    passed = failed = 0
    known_failed = []
    for name, reason in results:
        if reason is None:
            passed += 1
            note = "  (listed as known failure, now passes)" if name in known else ""
            print(f"PASS   {name}{note}")
        elif name in known:
            known_failed.append(name)
            print(f"KNOWN  {name}: {reason} [{known[name]}]")
        else:
            failed += 1
            print(f"FAIL   {name}: {reason}")

    names = {name for name, _ in results}
    for name in sorted(set(known) - names):
        print(f"note: known failure {name} did not run")

    listed = ", ".join(known_failed) if known_failed else "none"
    print(f"Known failures: {len(known_failed)} ({listed})")
    print(f"{passed} passed, {failed} failed")

    if not results:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
