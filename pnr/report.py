#!/usr/bin/env python3
# =============================================================================
# report.py : results table of one block's layout run
# =============================================================================

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"
SINGLE_KEYS = {
    "cells": r"(\d+)",
    "macros": r"(\d+)",
    "area_um2": NUMBER,
    "core_um2": NUMBER,
    "utilization_pct": NUMBER,
    "signal_nets": r"(\d+)",
    "unrouted_nets": r"(\d+)",
    "route_violations": r"(\d+)",
    "clock_period": NUMBER,
    "recovery_removal_checks": r"([01])",
}
for corner in CORNERS:
    for check in ("setup", "hold"):
        SINGLE_KEYS[f"{check}_wns_{corner}"] = NUMBER
        SINGLE_KEYS[f"{check}_tns_{corner}"] = NUMBER
PATH_KEY = re.compile(r"^(setup|hold)_path_(WC|BC)$")
LIST_KEYS = ("unrouted_net",)


class ParseError(Exception):
    pass


def read_signoff(path):
    values = {}
    paths = {}
    with open(path) as handle:
        for number, line in enumerate(handle.read().splitlines(), 1):
            if not line.strip():
                continue
            key, _, rest = line.partition(" ")
            rest = rest.strip()
            if key in SINGLE_KEYS:
                found = re.fullmatch(SINGLE_KEYS[key], rest)
                if not found:
                    raise ParseError(f"{path}:{number}: bad value: {line}")
                if key in values:
                    raise ParseError(f"{path}:{number}: {key} given twice")
                values[key] = float(found.group(1))
            elif PATH_KEY.match(key):
                words = rest.split()
                if len(words) != 3:
                    raise ParseError(f"{path}:{number}: bad path: {line}")
                paths[key] = (words[0], words[1], float(words[2]))
            elif key in LIST_KEYS:
                continue
            else:
                raise ParseError(f"{path}:{number}: unknown line: {line}")
    missing = [key for key in SINGLE_KEYS if key not in values]
    if missing:
        raise ParseError(f"{path}: missing {', '.join(missing)}")
    return values, paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--design", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--flow-exit", required=True)
    args = parser.parse_args()

    try:
        values, paths = read_signoff(os.path.join(args.reports, "6_signoff.txt"))
    except (OSError, ParseError) as error:
        print(f"layout {args.design}: FAIL: {error}")
        return 1

    # Item, figure, pass
    rows = [
        ("Block", args.design, None),
        ("Flow", f"exit {args.flow_exit}", args.flow_exit == "0"),
        ("Cells", f"{values['cells']:.0f} and {values['macros']:.0f} macros", None),
        ("Area", f"{values['area_um2']:.1f} um2 with macros, core {values['core_um2']:.1f} um2", None),
        ("Utilization", f"{values['utilization_pct']:.1f} %", None),
        ("Clock period", f"{values['clock_period']:.0f} ps", None),
        ("Reset pins timed", "yes" if values["recovery_removal_checks"] else "no",
         values["recovery_removal_checks"] == 1),
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            wns = values[f"{check}_wns_{corner}"]
            tns = values[f"{check}_tns_{corner}"]
            rows.append((f"{check.capitalize()} slack {corner}",
                         f"{wns:.1f} ps, TNS {tns:.1f} ps", wns >= 0))
    rows.append(("Unrouted nets",
                 f"{values['unrouted_nets']:.0f} of {values['signal_nets']:.0f}",
                 values["unrouted_nets"] == 0))
    rows.append(("Router DRC violations", f"{values['route_violations']:.0f}",
                 values["route_violations"] == 0))

    for item, figure, passed in rows:
        verdict = "" if passed is None else ("PASS" if passed else "FAIL")
        print(f"{item:<24} {figure:<48} {verdict}")

    for key in sorted(paths):
        start, end, slack = paths[key]
        if slack < 0:
            check, _, corner = key.split("_")
            print(f"worst {check} path at {corner}: {start} to {end}, {slack:.1f} ps")

    if all(passed is not False for _, _, passed in rows):
        print(f"layout {args.design}: PASS")
        return 0
    print(f"layout {args.design}: FAIL")
    return 1


if __name__ == "__main__":
    sys.exit(main())
