#!/usr/bin/env python3
"""Figures of one layout run, checked against sign-off."""

import glob
import json
import re
import sys


class Missing(Exception):
    pass


def metrics(run_dir, stage):
    paths = glob.glob(f"{run_dir}/logs/*/*/base/{stage}.json")
    if len(paths) != 1:
        raise Missing(f"no metrics file {stage}.json in {run_dir}/logs")
    with open(paths[0]) as handle:
        return json.load(handle)


def metric(data, key):
    if key not in data:
        raise Missing(f"no {key} in the flow's metrics")
    value = data[key]
    if not isinstance(value, (int, float)):
        raise Missing(f"{key} is {value!r}, not a number")
    return value


def lines_of(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError:
        raise Missing(f"no report {path}")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: syn/pnr_check.py RUN_DIR")
    run_dir = sys.argv[1]
    figures = {}
    failures = []

    try:
        # Size
        finish = metrics(run_dir, "6_report")
        figures["die_area_um2"] = metric(finish, "finish__design__die__area")
        figures["core_area_um2"] = metric(finish, "finish__design__core__area")
        figures["cell_area_um2"] = metric(finish, "finish__design__instance__area")
        figures["utilization"] = metric(finish, "finish__design__instance__utilization")
        figures["cells"] = metric(finish, "finish__design__instance__count__stdcell")
        figures["macros"] = metric(finish, "finish__design__instance__count__macros")

        # Hold buffers of every repair, after the clock tree where it ran and
        # after global routing
        grt = metrics(run_dir, "5_1_grt")
        buffers = metric(grt, "globalroute__design__instance__count__hold_buffer")
        cts = metrics(run_dir, "4_1_cts")
        if "cts__design__instance__count__hold_buffer" in cts:
            buffers += metric(cts, "cts__design__instance__count__hold_buffer")
        figures["hold_buffers"] = buffers

        # Routing
        route = metrics(run_dir, "5_2_route")
        figures["drc_errors"] = metric(route, "detailedroute__route__drc_errors")
        nets = [line for line in lines_of(f"{run_dir}/nets.log") if line.startswith("nets ")]
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", nets[-1]) if nets else None
        if not match:
            raise Missing(f"no net count in {run_dir}/nets.log")
        figures["nets"] = int(match.group(1))
        figures["unrouted_nets"] = int(match.group(2))

        # Timing, one log per corner
        for corner in ("WC", "BC"):
            text = lines_of(f"{run_dir}/corner_{corner}.log")
            pattern = rf"corner {corner} latency: port clock from (-?[0-9.]+) to (-?[0-9.]+) ps"
            found = [re.fullmatch(pattern, line) for line in text]
            found = [item for item in found if item]
            if len(found) != 1:
                raise Missing(f"no port clock latency at {corner} in corner_{corner}.log")
            figures[f"port_latency_{corner}"] = f"{found[0].group(1)}-{found[0].group(2)}"
            for check, name in (("max", "setup"), ("min", "hold")):
                pattern = rf"corner {corner} {check}: worst slack (-?[0-9.]+) ps"
                found = [re.fullmatch(pattern, line) for line in text]
                found = [item for item in found if item]
                if len(found) != 1:
                    raise Missing(f"no {name} slack at {corner} in corner_{corner}.log")
                figures[f"{name}_{corner}_ps"] = float(found[0].group(1))
    except Missing as error:
        print(f"pnr_check: {error}")
        return 1

    if figures["unrouted_nets"] != 0:
        failures.append(f"{figures['unrouted_nets']} nets unrouted")
    if figures["drc_errors"] != 0:
        failures.append(f"{figures['drc_errors']} DRC violations")
    for key, value in figures.items():
        if key.endswith("_ps") and value < 0:
            failures.append(f"{key} is {value}")

    with open(f"{run_dir}/figures.txt", "w") as handle:
        for key, value in figures.items():
            handle.write(f"{key}={value}\n")
    for key, value in figures.items():
        print(f"  {key:16} {value}")
    for failure in failures:
        print(f"pnr_check: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
