#!/usr/bin/env python3
"""Check one layout run against the release criteria.

Usage: pnr_check.py RUN LOG_DIR FIGURES

LOG_DIR holds the flow's metric files, FIGURES the cell, macro and net
counts and the slacks that syn/pnr_report.tcl wrote. The script prints the cell count, area,
utilization, routed and unrouted nets, router DRC count and the worst setup
and hold slack of each clock at both corners. It exits 0 when every net is
routed, the router reports no DRC violation and no slack is negative, 1 when
a figure misses, and 2 on a missing metric, a missing or unparsed line, or a
clock without all four slacks.
"""

import glob
import json
import os
import re
import sys

METRICS = (
    ("utilization", "finish__design__instance__utilization", "{:.3f}"),
    ("drc_errors", "detailedroute__route__drc_errors", "{:d}"),
)
CHECKS = [(check, corner) for corner in ("WC", "BC") for check in ("setup", "hold")]


class CheckError(Exception):
    pass


def read_metrics(log_dir):
    paths = sorted(glob.glob(os.path.join(log_dir, "*.json")))
    if not paths:
        raise CheckError(f"no metric files in {log_dir}")
    metrics = {}
    for path in paths:
        with open(path) as handle:
            metrics.update(json.load(handle))
    return metrics


def read_figures(path):
    if not os.path.isfile(path):
        raise CheckError(f"missing {path}")
    nets = None
    instances = None
    slacks = {}
    with open(path) as handle:
        for number, line in enumerate(handle.read().splitlines(), 1):
            match_nets = re.match(r"^nets routed (\d+) unrouted (\d+)$", line)
            match_slack = re.match(r"^clock (\w+) check (setup|hold) corner (WC|BC) "
                                   r"worst_slack (-?[\d.]+)$", line)
            match_instances = re.match(r"^instances cells (\d+) macros (\d+) "
                                       r"area_um2 ([\d.]+)$", line)
            if match_instances:
                instances = (int(match_instances.group(1)), int(match_instances.group(2)),
                             float(match_instances.group(3)))
            elif match_nets:
                nets = (int(match_nets.group(1)), int(match_nets.group(2)))
            elif match_slack:
                key = (match_slack.group(1), match_slack.group(2), match_slack.group(3))
                slacks[key] = float(match_slack.group(4))
            else:
                raise CheckError(f"{path}:{number}: unrecognized line: {line}")
    if nets is None:
        raise CheckError(f"{path} has no net counts")
    if instances is None:
        raise CheckError(f"{path} has no cell count")
    clocks = sorted({clock for clock, _, _ in slacks})
    if not clocks:
        raise CheckError(f"{path} has no slack")
    for clock in clocks:
        for check, corner in CHECKS:
            if (clock, check, corner) not in slacks:
                raise CheckError(f"{path} has no {check} slack for {clock} at {corner}")
    return instances, nets, clocks, slacks


def main():
    if len(sys.argv) != 4:
        print("usage: pnr_check.py RUN LOG_DIR FIGURES", file=sys.stderr)
        return 2
    run, log_dir, figures = sys.argv[1:4]
    try:
        metrics = read_metrics(log_dir)
        values = {}
        for label, key, _ in METRICS:
            if key not in metrics:
                raise CheckError(f"metric {key} missing in {log_dir}")
            values[label] = metrics[key]
        instances, nets, clocks, slacks = read_figures(figures)
    except (CheckError, OSError, ValueError) as error:
        print(f"pnr {run}: failed, {error}")
        return 2

    # Print the figures
    print(f"pnr {run}: cells {instances[0]} macros {instances[1]} area_um2 {instances[2]:.1f}")
    for label, _, form in METRICS:
        print(f"pnr {run}: {label} {form.format(values[label])}")
    print(f"pnr {run}: nets routed {nets[0]} unrouted {nets[1]}")
    for clock in clocks:
        for check, corner in CHECKS:
            print(f"pnr {run}: {clock} {check} at {corner} worst slack "
                  f"{slacks[(clock, check, corner)]:.1f} ps")

    # Judge them
    misses = []
    if nets[1]:
        misses.append(f"{nets[1]} unrouted nets")
    if values["drc_errors"]:
        misses.append(f"{values['drc_errors']} router DRC violations")
    for (clock, check, corner), slack in sorted(slacks.items()):
        if slack < 0:
            misses.append(f"{check} slack {slack:.1f} ps on {clock} at {corner}")
    if misses:
        print(f"pnr {run}: missed, " + ", ".join(misses))
        return 1
    print(f"pnr {run}: met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
