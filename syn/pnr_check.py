#!/usr/bin/env python3
"""Report and judge the layout runs of make pnr.

Usage: pnr_check.py [--sizes SIZES] WORK_HOME RUN...

For each run the script reads the flow's logs and metrics under WORK_HOME
and the figures that syn/pnr_report.tcl wrote, and prints the sizes, cell
count, macros, area, utilization, routed and unrouted nets, router DRC count,
the worst setup, hold, recovery and removal slack of each clock at both
corners, the run time and the peak memory. A run is met when every net is
routed, the router reports no DRC violation and none of these slacks is
negative. The script exits 0 when every run is met, 1 when a run misses a
figure, and 2 when a run stopped in the flow, a metric, a section, a clock or
a check is missing, or a line is repeated or not understood.
"""

import argparse
import glob
import json
import os
import re
import sys

PLATFORM = "asap7"
METRICS = (
    ("utilization", "finish__design__instance__utilization", "{:.3f}"),
    ("drc_errors", "detailedroute__route__drc_errors", "{:d}"),
)
CHECKS = [(check, corner) for corner in ("WC", "BC")
          for check in ("setup", "hold", "recovery", "removal")]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
                     r"CPU time: .* Peak memory: (\d+)KB\.$")


class CheckError(Exception):
    pass


def log_dir(work_home, run):
    return os.path.join(work_home, "logs", PLATFORM, run, "base")


def read_stages(path):
    """Return the stage logs in flow order with their seconds and peak KB."""
    stages = []
    for log in sorted(glob.glob(os.path.join(path, "[0-9]_*.log"))):
        seconds = 0.0
        peak = 0
        finished = False
        with open(log, errors="replace") as handle:
            for line in handle:
                match = ELAPSED.match(line.strip())
                if match:
                    hours, minutes, secs, kilobytes = match.groups()
                    seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                    peak = max(peak, int(kilobytes))
                    finished = True
        stages.append((os.path.basename(log)[:-len(".log")], seconds, peak, finished))
    return stages


def first_error(path):
    with open(path, errors="replace") as handle:
        for line in handle:
            if (line.startswith("[ERROR") or line.startswith("Error:")
                    or line.startswith("Command terminated by signal")):
                return line.strip()
    return "no error line in the log"


def read_metrics(path):
    paths = sorted(glob.glob(os.path.join(path, "*.json")))
    if not paths:
        raise CheckError(f"no metric files in {path}")
    metrics = {}
    for metric_path in paths:
        with open(metric_path) as handle:
            metrics.update(json.load(handle))
    return metrics


def read_figures(path):
    if not os.path.isfile(path):
        raise CheckError(f"missing {path}")
    instances = None
    nets = None
    clocks = None
    slacks = {}
    with open(path) as handle:
        for number, line in enumerate(handle.read().splitlines(), 1):
            match_instances = re.match(r"^instances cells (\d+) macros (\d+) "
                                       r"area_um2 ([\d.]+)$", line)
            match_nets = re.match(r"^nets routed (\d+) unrouted (\d+)$", line)
            match_clocks = re.match(r"^clocks( \w+)+$", line)
            match_slack = re.match(r"^clock (\w+) check (setup|hold|recovery|removal) "
                                   r"corner (WC|BC) worst_slack (-?[\d.]+)$", line)
            match_empty = re.match(r"^clock (\w+) check (setup|hold|recovery|removal) "
                                   r"corner (WC|BC) no_paths$", line)
            if match_instances and instances is None:
                instances = (int(match_instances.group(1)), int(match_instances.group(2)),
                             float(match_instances.group(3)))
            elif match_nets and nets is None:
                nets = (int(match_nets.group(1)), int(match_nets.group(2)))
            elif match_clocks and clocks is None:
                clocks = line.split()[1:]
            elif match_slack and match_slack.group(1, 2, 3) not in slacks:
                slacks[match_slack.group(1, 2, 3)] = float(match_slack.group(4))
            elif match_empty:
                clock, check, corner = match_empty.groups()
                raise CheckError(f"{path}:{number}: no {check} path of {clock} at {corner}")
            else:
                raise CheckError(f"{path}:{number}: unrecognized or repeated line: {line}")

    # Require every section and all four slacks of every clock
    if instances is None:
        raise CheckError(f"{path} has no cell count")
    if nets is None:
        raise CheckError(f"{path} has no net counts")
    if not clocks:
        raise CheckError(f"{path} has no clock list")
    for clock in clocks:
        for check, corner in CHECKS:
            if (clock, check, corner) not in slacks:
                raise CheckError(f"{path} has no {check} slack for {clock} at {corner}")
    extra = sorted({clock for clock, _, _ in slacks} - set(clocks))
    if extra:
        raise CheckError(f"{path} has slacks of unlisted clocks {' '.join(extra)}")
    return instances, nets, clocks, slacks


def check_run(work_home, run, sizes):
    """Print the figures of one run and return 0 (met), 1 (missed) or 2 (failed)."""
    print(f"pnr {run}: sizes {sizes if run.endswith('_reduced') else 'full'}")
    path = log_dir(work_home, run)
    stages = read_stages(path)
    if not stages:
        print(f"pnr {run}: failed, no flow logs in {path}")
        return 2
    seconds = sum(stage[1] for stage in stages)
    peak = max(stage[2] for stage in stages)
    print(f"pnr {run}: run time {seconds / 60:.0f} min, peak memory {peak / 1048576:.1f} GB "
          f"over {len(stages)} steps")

    # Name the step where the flow stopped
    stopped = [stage for stage in stages if not stage[3]]
    if stopped or not os.path.isfile(os.path.join(path, "6_report.log")):
        name = stopped[0][0] if stopped else stages[-1][0]
        error = first_error(os.path.join(path, name + ".log"))
        print(f"pnr {run}: failed, the flow stopped in {name}: {error}")
        return 2

    try:
        metrics = read_metrics(path)
        values = {}
        for label, key, _ in METRICS:
            if key not in metrics:
                raise CheckError(f"metric {key} missing in {path}")
            values[label] = metrics[key]
        figures = os.path.join(work_home, f"figures_{run}.txt")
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
    for clock in clocks:
        for check, corner in CHECKS:
            slack = slacks[(clock, check, corner)]
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps on {clock} at {corner}")
    if misses:
        print(f"pnr {run}: missed, " + ", ".join(misses))
        return 1
    print(f"pnr {run}: met")
    return 0


def main():
    parser = argparse.ArgumentParser(description="report and judge layout runs")
    parser.add_argument("--sizes", default="", help="sizes of the reduced runs")
    parser.add_argument("work_home")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    results = {}
    for run in args.runs:
        results[run] = check_run(args.work_home, run, args.sizes or "not given")
    met = sum(1 for status in results.values() if status == 0)
    missed = sum(1 for status in results.values() if status == 1)
    failed = sum(1 for status in results.values() if status == 2)
    print(f"pnr: {met} met, {missed} missed, {failed} failed")
    return max(results.values())


if __name__ == "__main__":
    sys.exit(main())
