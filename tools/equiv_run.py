#!/usr/bin/env python3
# =============================================================================
# equiv_run.py : equivalence proof of a netlist against the RTL
# =============================================================================

import argparse
import json
import os
import shutil
import subprocess
import sys

REFUSED_KINDS = {"stop"}
PASS_VERDICT = "EQUIVALENT"


class RunError(Exception):
    pass


def run_logged(command, log_path, cwd=None, timeout=None):
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(
                command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, timeout=timeout
            )
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def write_reference(args, inputs):
    reference = os.path.join(inputs, "ref.v")
    findings = os.path.join(inputs, "ref.findings")
    command = ["gatesyn", "ref", "--top", args.top, "-o", reference, "--findings", findings]
    for lib in args.lib:
        command += ["--lib", lib]
    for define in args.define:
        command += ["-D", define]
    for module in args.blackbox:
        command += ["--blackbox", module]
    command += ["-f", args.file_list]
    rc = run_logged(command, os.path.join(args.dir, "ref.log"))
    if rc != 0:
        raise RunError(f"reference not written, exit code {rc}, see {args.dir}/ref.log")

    kinds = {}
    with open(findings) as handle:
        for line in handle:
            words = line.split()
            if words:
                kinds.setdefault(words[0], []).append(" ".join(words[1:]))
    refused = sorted(REFUSED_KINDS & kinds.keys())
    if refused:
        details = "; ".join(f"{kind}: {', '.join(kinds[kind][:4])}" for kind in refused)
        raise RunError(f"reference findings that the proof cannot take: {details}")
    return kinds


def copy_without_modules(source, target, modules):
    """A module that the reference holds as a black box leaves the netlist too."""
    found = set()
    skipping = False
    with open(source) as reader, open(target, "w") as writer:
        for line in reader:
            if not skipping and line.startswith("module "):
                name = line[len("module "):].split("(")[0].split()[0]
                if name in modules:
                    found.add(name)
                    skipping = True
            if not skipping:
                writer.write(line)
            elif line.strip() == "endmodule":
                skipping = False
    missing = sorted(set(modules) - found)
    if missing:
        raise RunError(f"modules to box not found in the netlist: {', '.join(missing)}")


def stage_inputs(args, inputs):
    """The checker takes no link and no input in its own folder."""
    netlist = os.path.join(inputs, "netlist.v")
    if args.blackbox:
        copy_without_modules(args.netlist, netlist, args.blackbox)
    else:
        shutil.copyfile(args.netlist, netlist)
    if args.golden_netlist:
        shutil.copyfile(args.golden_netlist, os.path.join(inputs, "golden.v"))
        return netlist, None
    hints = os.path.join(inputs, "stages")
    try:
        shutil.copytree(args.hints, hints, copy_function=os.link)
    except OSError:
        shutil.rmtree(hints, ignore_errors=True)
        shutil.copytree(args.hints, hints)
    return netlist, hints


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def write_job(args, work):
    if args.golden_netlist:
        # Two netlists of the same cells, register by register
        designs = ["['inputs/golden.v']", "['inputs/netlist.v']"]
        claim = ["mode: strict"]
        hints = []
    else:
        boxes = "inputs/ref.v.boxes"
        designs = [f"['inputs/ref.v', '{boxes}']", f"['inputs/netlist.v', '{boxes}']"]
        claim = ["mode: replace", "golden_x: free", "coarse_cells: true"]
        hints = ["hints: ['inputs/stages']"]
    lines = [
        f"input_paths:",
        *(f"  - {design}" for design in designs),
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(os.path.abspath(lib) for lib in args.lib)}",
        *claim,
        f"clock: {quoted(args.clock)}",
        *hints,
        f"report_json: 'report.json'",
        f"log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.timeout}",
    ]
    if args.control_rule == "off":
        lines.append("control_rule: off")
    if args.reset and not args.golden_netlist:
        pairs = ", ".join(item.replace("=", ": ", 1) for item in args.reset)
        lines.append(f"reset: {{{pairs}}}")
        lines.append(f"reset_cycles: {args.reset_cycles}")
    if args.max_size:
        lines.append(f"max_size: {args.max_size}")
    if args.ignore_cell:
        lines.append(f"ignored_cells: {quoted(args.ignore_cell)}")
    path = os.path.join(work, "job.yaml")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


def read_report(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        raise RunError(f"report unreadable: {error}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--hints")
    parser.add_argument("--golden-netlist", help="prove the netlist against this one")
    parser.add_argument("--blackbox", action="append", default=[], help="module proved apart")
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--control-rule", choices=["on", "off"], default="on")
    parser.add_argument("--reset", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--max-size", type=int)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--label", help="name of the proof on its verdict line")
    parser.add_argument("--threads", type=int, default=2)
    args = parser.parse_args()

    work = os.path.realpath(args.dir)
    inputs = os.path.join(work, "inputs")
    os.makedirs(inputs, exist_ok=True)
    name = args.label or f"equiv {args.top}"

    if not args.golden_netlist and not (args.hints and args.file_list):
        print(f"{name}: FAIL: a proof against the RTL needs --file-list and --hints")
        return 1

    try:
        kinds = {} if args.golden_netlist else write_reference(args, inputs)
        stage_inputs(args, inputs)
        job = write_job(args, work)
        rc = run_logged(
            ["eqcheck", "--config", job],
            os.path.join(work, "eqcheck.out"),
            cwd=work,
            timeout=args.timeout + 120,
        )
        if rc is None:
            raise RunError(f"no answer within {args.timeout} s")
        report = read_report(os.path.join(work, "report.json"))
    except (OSError, RunError) as error:
        print(f"{name}: FAIL: {error}")
        return 1

    verdict = report.get("verdict")
    compared = report.get("comparison", {}).get("compare_points_compared")
    wall = report.get("resources", {}).get("wall_s")
    print(f"netlist      {args.netlist}")
    if args.golden_netlist:
        print(f"against      {args.golden_netlist}")
    if kinds:
        print(f"findings     {', '.join(f'{kind} {len(kinds[kind])}' for kind in sorted(kinds))}")
    print(f"claim        {report.get('claim')}")
    print(f"compared     {compared} points in {wall or 0:.0f} s")

    if rc == 0 and report.get("exit_code") == 0 and verdict == PASS_VERDICT:
        print(f"{name}: PASS")
        return 0
    reasons = "; ".join(
        f"{reason.get('code')}: {reason.get('detail')}" for reason in report.get("reasons", [])
    )
    print(f"{name}: FAIL: exit code {rc}, verdict {verdict}, {reasons or 'no reason given'}")
    differences = report.get("comparison", {}).get("differences", [])
    for difference in differences[:8]:
        print(
            f"  differs: {difference.get('golden')} against {difference.get('candidate')}"
            f" after {difference.get('frames')} cycles"
        )
    if differences:
        print(f"  the inputs of each difference are in {work}/report.json")
    return 1


if __name__ == "__main__":
    sys.exit(main())
