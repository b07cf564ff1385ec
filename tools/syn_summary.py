#!/usr/bin/env python3
# =============================================================================
# syn_summary.py : slack, cell and flop count of a synthesis run
# =============================================================================

import argparse
import json
import os
import re
import sys

RESULT_LINES = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "worst_slack": re.compile(r"^worst slack (-?[0-9.]+)$"),
    "total_negative_slack": re.compile(r"^total negative slack (-?[0-9.]+)$"),
    "cpu": re.compile(r"^cpu ([0-9.]+) s$"),
    "peak_memory": re.compile(r"^peak memory (\d+) MB$"),
}
KNOWN_LINES = [
    re.compile(r"^# generated-by: gatesyn \S+"),
    re.compile(r"^slacks are by ideal clocks and wires by fan-out alone"),
]
ESTIMATE_MET = re.compile(r"the clock of (\d+) ps is met with (\d+(?:\.\d+)?) ps to spare")
ESTIMATE_MISSED = re.compile(r"the clock of (\d+) ps is missed by (\d+(?:\.\d+)?) ps")


class ParseError(Exception):
    pass


def read_results(path):
    values = {}
    with open(path) as handle:
        for line in handle.read().splitlines():
            if not line.strip() or any(pattern.match(line) for pattern in KNOWN_LINES):
                continue
            for key, pattern in RESULT_LINES.items():
                found = pattern.match(line)
                if found:
                    if key in values:
                        raise ParseError(f"{path}: {key} given twice")
                    values[key] = found.group(1)
                    break
            else:
                raise ParseError(f"{path}: unknown line: {line}")
    missing = [key for key in RESULT_LINES if key not in values]
    if missing:
        raise ParseError(f"{path}: missing {', '.join(missing)}")
    return values


def estimate_slack(note):
    """Slack of the layout estimate in the closing note of the run."""
    found = ESTIMATE_MET.search(note)
    if found:
        return int(found.group(1)), float(found.group(2))
    found = ESTIMATE_MISSED.search(note)
    if found:
        return int(found.group(1)), -float(found.group(2))
    raise ParseError(f"layout estimate not understood: {note}")


def read_record(path, exit_code):
    with open(path) as handle:
        record = json.load(handle)
    if record.get("schema") != "run-record/0":
        raise ParseError(f"{path}: unknown schema {record.get('schema')!r}")
    if record.get("exit_code") != exit_code:
        raise ParseError(
            f"{path}: exit code {record.get('exit_code')} differs from {exit_code}"
        )
    if record.get("end") != "pass":
        reasons = "; ".join(
            f"{reason.get('code')}: {reason.get('detail')}"
            for reason in record.get("reasons", [])
        )
        raise ParseError(f"run ended {record.get('end')!r}: {reasons}")
    warnings = record.get("counts", {}).get("warnings_by_code")
    if not isinstance(warnings, dict):
        raise ParseError(f"{path}: no warning counts")
    return record, warnings


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--exit-code", type=int, required=True)
    args = parser.parse_args()

    try:
        record, warnings = read_record(args.record, args.exit_code)
        results = read_results(os.path.join(args.dir, "results.txt"))
        ideal_slack = float(results["worst_slack"])
        period, slack = estimate_slack(record.get("native", ""))
    except (OSError, ValueError, ParseError) as error:
        print(f"synth: FAIL: {error}")
        return 1

    # A constraint line that synthesis could not apply is only a warning there
    sdc_warnings = {code: count for code, count in warnings.items() if code.startswith("SDC-")}

    print(f"period       {period} ps")
    print(f"worst slack  {slack:.1f} ps (layout estimate)")
    print(f"             {ideal_slack:.1f} ps (ideal clocks, wires by fan-out, before repair)")
    print(f"cells        {results['cells']}")
    print(f"flops        {results['registers']}")
    print(f"area         {results['area']} um2")
    if warnings:
        print(f"warnings     {warnings}")

    if sdc_warnings:
        print(f"synth: FAIL: constraints not applied {sdc_warnings}")
        return 1
    if slack < 0:
        print("synth: FAIL: negative slack")
        return 1
    print("synth: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
