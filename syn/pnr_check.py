#!/usr/bin/env python3
"""Check the routed result of one unit against the release criteria."""

import glob
import json
import os
import sys


def main():
    unit, log_dir = sys.argv[1], sys.argv[2]
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        with open(path) as handle:
            metrics.update(json.load(handle))

    checks = []

    # Require a clean route
    for key in ("detailedroute__route__drc_errors", "finish__design__instance__count"):
        if key not in metrics:
            print(f"pnr {unit}: metric {key} missing")
            checks.append(False)
    if "detailedroute__route__drc_errors" in metrics:
        errors = metrics["detailedroute__route__drc_errors"]
        print(f"pnr {unit}: router DRC violations {errors}")
        checks.append(errors == 0)

    # Require setup and hold slack of zero or more, the worst over both corners
    found = False
    for key, value in sorted(metrics.items()):
        if key.startswith("finish__timing__") and "__ws" in key:
            found = True
            print(f"pnr {unit}: {key} {value}")
            checks.append(value >= 0)
    if not found:
        print(f"pnr {unit}: no final slack reported")
        checks.append(False)

    passed = all(checks)
    print(f"pnr {unit}: {'met' if passed else 'failed'}")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
