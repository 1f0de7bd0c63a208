#!/usr/bin/env python3
"""Sign-off check of one routed block: reads flow/pnr_report.tcl's report and the router's DRC
report and metrics, prints FIGURE lines and fails on any miss, missing file or unread line."""
import json
import pathlib
import sys

CORNERS = ("slow", "fast")
NUMBERS = ["clock_period_ns", "ports_in", "ports_out", "max_slew_violations", "max_cap_violations",
           "signal_nets", "unrouted_nets", "cells", "physical_cells", "flops", "clock_gates",
           "srams", "cell_area_um2", "sram_area_um2", "die_area_um2"]
NUMBERS += [f"{check}_{kind}_{corner}" for check in ("setup", "hold")
            for kind in ("ws_ns", "failing") for corner in CORNERS]
NUMBERS += [f"port_hold_{side}_ws_ns_{corner}" for side in ("in", "out") for corner in CORNERS]
TEXTS = ["design", "check_setup", "ports_constant", "ports_unconstrained"]
TEXTS += [f"port_hold_{side}_path_{corner}" for side in ("in", "out") for corner in CORNERS]
TEXTS += [f"{check}_path_{corner}" for check in ("setup", "hold") for corner in CORNERS]


def read_report(path, misses):
    fields = {}
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("usher pnr report"):
        misses.append(f"{path.name}: no report header")
    for line in lines[1:]:
        key, _, value = line.partition(" ")
        if key not in NUMBERS + TEXTS or key in fields:
            misses.append(f"{path.name}: unread line: {line}")
            continue
        value = value.strip()
        if key in NUMBERS:
            try:
                value = float(value)
            except ValueError:
                misses.append(f"{path.name}: {key} is not a number: {value}")
                continue
        fields[key] = value
    for key in NUMBERS + TEXTS:
        if key not in fields:
            misses.append(f"{path.name}: no {key} line")
    return fields


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: check_pnr.py DESIGN REPORTS_DIR LOGS_DIR")
    design, reports, logs = sys.argv[1], pathlib.Path(sys.argv[2]), pathlib.Path(sys.argv[3])
    misses = []
    paths = {"report": reports / "usher_pnr_report.txt", "drc": reports / "5_route_drc.rpt",
             "metrics": logs / "5_2_route.json"}
    for path in paths.values():
        if not path.is_file():
            misses.append(f"missing {path}")
    if misses:
        print("\n".join(f"FAIL pnr {design}: {miss}" for miss in misses))
        return 1

    fields = read_report(paths["report"], misses)
    drc_lines = sum(line.startswith("violation type") for line in
                    paths["drc"].read_text().splitlines())
    metrics = json.loads(paths["metrics"].read_text())
    drc_errors = metrics.get("detailedroute__route__drc_errors")
    antenna_nets = metrics.get("detailedroute__antenna__violating__nets")
    if drc_errors is None:
        misses.append("5_2_route.json has no detailedroute__route__drc_errors")
    elif drc_errors != 0 or drc_lines != 0:
        misses.append(f"router DRC: {drc_errors} errors in the metrics, {drc_lines} in the report")
    if antenna_nets is None:
        misses.append("5_2_route.json has no detailedroute__antenna__violating__nets")

    if not misses:
        if fields["design"] != design:
            misses.append(f"report is for {fields['design']}")
        if fields["check_setup"] != "clean":
            misses.append("check_setup found unconstrained endpoints, clocks or loops")
        if not fields["ports_unconstrained"].startswith("0"):
            misses.append(f"ports without a timed path: {fields['ports_unconstrained']}")
        for key in ("unrouted_nets", "max_slew_violations", "max_cap_violations"):
            if fields[key] != 0:
                misses.append(f"{key}: {fields[key]:.0f}")
        for check in ("setup", "hold"):
            for corner in CORNERS:
                slack = fields[f"{check}_ws_ns_{corner}"]
                failing = fields[f"{check}_failing_{corner}"]
                if slack < 0 or failing != 0:
                    misses.append(f"{check} at {corner}: worst slack {slack:.3f} ns, {failing:.0f}"
                                  f" failing endpoints, {fields[f'{check}_path_{corner}']}")
        for side in ("in", "out"):
            for corner in CORNERS:
                slack = fields[f"port_hold_{side}_ws_ns_{corner}"]
                if slack < 0:
                    misses.append(f"hold at the {side}put ports at {corner}: worst slack {slack:.3f}"
                                  f" ns, {fields[f'port_hold_{side}_path_{corner}']}")

    def figure(key):
        return f"{fields[key]:.0f}" if key in fields else "missing"

    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = fields.get(f"{check}_ws_ns_{corner}")
            print(f"FIGURE pnr_{check}_slack_ns design={design} corner={corner} "
                  f"ws={'missing' if slack is None else f'{slack:.3f}'} "
                  f"failing={figure(f'{check}_failing_{corner}')}")
    for side in ("in", "out"):
        for corner in CORNERS:
            slack = fields.get(f"port_hold_{side}_ws_ns_{corner}")
            print(f"FIGURE pnr_port_hold_slack_ns design={design} ports={side}put corner={corner} "
                  f"ws={'missing' if slack is None else f'{slack:.3f}'}")
    print(f"FIGURE pnr_cells design={design} " + " ".join(
        f"{key}={figure(key)}" for key in ("cells", "flops", "clock_gates", "srams",
                                           "cell_area_um2", "sram_area_um2", "die_area_um2")))
    print(f"FIGURE pnr_route design={design} drc_errors={drc_errors} "
          f"unrouted_nets={figure('unrouted_nets')} antenna_violating_nets={antenna_nets}")
    if misses:
        print("\n".join(f"FAIL pnr {design}: {miss}" for miss in misses))
        return 1
    print(f"PASS pnr {design}: routed, DRC clean, setup and hold met at {' and '.join(CORNERS)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
