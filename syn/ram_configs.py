#!/usr/bin/env python3
"""List the RAM wrapper configurations of elaborated designs."""

import json
import sys


def configurations(path):
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    found = {}
    for name, module in modules.items():
        kind = name.split("$")[0]
        if kind not in ("elw_ram_1rw", "elw_ram_1r1w"):
            continue
        width = len(module["ports"]["rdata_o"]["bits"])
        depth = max(memory["size"] for memory in module["memories"].values())
        instance = name.split("$", 1)[1]
        found.setdefault((kind, width, depth), []).append(instance)
    return found


def main():
    output = sys.argv[1]
    found = {}
    for path in sys.argv[2:]:
        for config, instances in configurations(path).items():
            found.setdefault(config, []).extend(instances)
    if not found:
        sys.exit("ram_configs: no RAM wrapper found in " + " ".join(sys.argv[2:]))

    configs = sorted(found)
    for kind, width, depth in configs:
        count = len(found[(kind, width, depth)])
        print(f"ram_configs: {kind} {width}x{depth}, {count} instances")

    two_port = ", ".join("1" if kind == "elw_ram_1r1w" else "0" for kind, _, _ in configs)
    widths = ", ".join(str(width) for _, width, _ in configs)
    depths = ", ".join(str(depth) for _, _, depth in configs)
    with open(output, "w") as handle:
        handle.write(f"localparam int unsigned CONFIGS = {len(configs)};\n")
        handle.write(f"localparam bit CONFIG_TWO_PORT[CONFIGS] = '{{{two_port}}};\n")
        handle.write(f"localparam int unsigned CONFIG_WIDTH[CONFIGS] = '{{{widths}}};\n")
        handle.write(f"localparam int unsigned CONFIG_DEPTH[CONFIGS] = '{{{depths}}};\n")
    print(f"ram_configs: {len(configs)} configurations written to {output}")


if __name__ == "__main__":
    main()
