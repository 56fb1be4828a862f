#!/usr/bin/env python3
"""Read the layout flow's reports and fail on any missed criterion or missing report."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

FINISH_SECTIONS = [
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
    "finish setup_violation_count",
    "finish hold_violation_count",
]

CHECK_KEYS = [
    "signal_nets",
    "unrouted_nets",
    "setup_ws WC",
    "hold_ws WC",
    "setup_tns WC",
    "hold_tns WC",
    "setup_ws BC",
    "hold_ws BC",
    "setup_tns BC",
    "hold_tns BC",
    "cells",
    "macros",
    "die_um",
]


def read_vars(path):
    values = {}
    for line in Path(path).read_text().splitlines():
        name, sep, value = line.partition(": ")
        if sep:
            values[name.strip()] = value.strip()
    return values


def route_violations(log_text):
    found = re.findall(r"Number of violations = (\d+)", log_text)
    return int(found[-1]) if found else None


def drc_report_count(text):
    """Violations listed, or None if the report has text but no violation in the router's format."""
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    return None if count == 0 and text.strip() else count


def synth_cells(text, top):
    """Cells after synthesis, submodules included."""
    head, sep, hierarchy = text.partition("=== design hierarchy ===")
    if sep:
        found = re.search(r"^\s*(\d+)\s+\S+\s+" + re.escape(top) + r"\s*$", hierarchy, re.MULTILINE)
    else:
        found = re.search(r"^=== " + re.escape(top) + r" ===\n(?:.*\n)*?\s*(\d+)\s+\S+\s+cells\s*$",
                          head, re.MULTILINE)
    return int(found.group(1)) if found else None


def step_usage(log_dir):
    """Seconds and peak kilobytes of every flow step, and the time lines that did not parse."""
    usage = {}
    unparsed = []
    pattern = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")
    for path in sorted(Path(log_dir).glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            found = pattern.match(line)
            if not found:
                unparsed.append(f"{path.name}: {line}")
                continue
            hours, minutes, seconds, peak = found.groups()
            elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            total, most = usage.get(path.stem, (0.0, 0))
            usage[path.stem] = (total + elapsed, max(most, int(peak)))
    return usage, unparsed


def clock_period(sdc_text, port):
    found = re.search(r"^create_clock\s.*-period\s+([\d.]+)\s.*get_ports\s+\{?" + re.escape(port) + r"\}?\]",
                      sdc_text, re.MULTILINE)
    return float(found.group(1)) if found else None


def port_names(text):
    ports = {}
    for direction, name in re.findall(r"^CHECK port (\w+) (\S+)$", text, re.MULTILINE):
        ports[name] = direction
    return ports


def port_delays(sdc_text):
    """Map (command, bound) to (port patterns, delay) pairs, and list the lines that did not parse."""
    delays = {}
    unparsed = []
    for line in sdc_text.splitlines():
        match = re.match(r"^(set_input_delay|set_output_delay)\s+(-?[\d.]+)\s(.*)$", line)
        if not match:
            if re.match(r"^set_(input|output)_delay\b", line):
                unparsed.append(line)
            continue
        command, value, rest = match.groups()
        bounds = [b for b in ("min", "max") if f"-{b}" in rest.split()] or ["min", "max"]
        names = []
        for braced, bare in re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\]]+))\]", rest):
            names += (braced or bare).split()
        if not names:
            unparsed.append(line)
        for bound in bounds:
            delays.setdefault((command, bound), []).append((names, float(value)))
    return delays, unparsed


def port_slacks(text):
    """Map (port, corner) to the worst hold and setup slack through the port, None where no path."""
    slacks = {}
    unparsed = []
    for line in re.findall(r"^CHECK port_slack (.*)$", text, re.MULTILINE):
        fields = line.split()
        try:
            corner, name, hold, setup = fields
            slacks[(name, corner)] = tuple(None if s == "none" else float(s) for s in (hold, setup))
        except ValueError:
            unparsed.append(line)
    return slacks, unparsed


def delay_lookup(entries):
    """Delays that apply to a port name. Brackets in a pattern are bus indices, only * and ? are wildcards."""
    literals = {}
    wildcards = []
    for patterns, value in entries:
        for pattern in patterns:
            literal = pattern.replace("\\", "")
            if "*" in literal or "?" in literal:
                wildcard = re.escape(literal).replace(r"\*", ".*").replace(r"\?", ".")
                wildcards.append((re.compile(wildcard), value))
            else:
                literals.setdefault(literal, set()).add(value)

    def values(name):
        found = set(literals.get(name, ()))
        found.update(value for wildcard, value in wildcards if wildcard.fullmatch(name))
        return tuple(sorted(found))

    return values


def bus_groups(rows):
    """Merge the bits of a bus that share direction and delays, keeping the worst slack of each check."""
    groups = {}
    for name, direction, delays, slacks in rows:
        found = re.fullmatch(r"(.*)\[(\d+)\]", name)
        base, index = (found.group(1), int(found.group(2))) if found else (name, None)
        key = (base, direction, delays)
        indices, worst = groups.setdefault(key, ([], [None] * len(slacks)))
        if index is not None:
            indices.append(index)
        for position, slack in enumerate(slacks):
            if slack is not None and (worst[position] is None or slack < worst[position]):
                worst[position] = slack
    for (base, direction, delays), (indices, worst) in groups.items():
        label = f"{base}[{max(indices)}:{min(indices)}]" if indices else base
        yield label, direction, delays, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vars", help="file of NAME: VALUE lines printed by the flow")
    parser.add_argument("--unit", required=True, help="layout top")
    parser.add_argument("--clock-port", default="clk")
    parser.add_argument("--period", type=float, default=2083.0, help="clock period in ps")
    args = parser.parse_args()

    flow = read_vars(args.vars)
    failures = []
    figures = {}
    port_table = []

    for name in ("RESULTS_DIR", "REPORTS_DIR", "LOG_DIR", "WC_LIB_FILES", "BC_LIB_FILES"):
        if not flow.get(name):
            failures.append(f"flow variable {name} not printed")
    if failures:
        for failure in failures:
            print(f"FAIL {failure}")
        return 1
    results = Path(flow["RESULTS_DIR"])
    reports = Path(flow["REPORTS_DIR"])
    logs = Path(flow["LOG_DIR"])

    needed = [
        reports / "synth_stat.txt",
        results / "6_final.odb",
        results / "6_final.sdc",
        results / "6_final.spef",
        reports / "6_finish.rpt",
        reports / "5_route_drc.rpt",
        logs / "5_2_route.log",
        logs / "6_report.log",
    ]
    missing = [str(path) for path in needed if not path.exists()]
    if missing:
        for path in missing:
            print(f"FAIL missing {path}")
        return 1

    # synthesis, runtime and memory
    cells = synth_cells((reports / "synth_stat.txt").read_text(errors="replace"), args.unit)
    if cells is None:
        failures.append(f"synth_stat.txt gives no cell count for {args.unit}")
    figures["cells after synthesis"] = cells
    usage, unparsed_times = step_usage(logs)
    for line in unparsed_times:
        failures.append(f"time line unparsed in {line}")
    for step in ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "4_1_cts", "5_1_grt", "5_2_route", "6_report"):
        if step not in usage:
            failures.append(f"{step}.log has no elapsed time and peak memory")
    figures["runtime (min)"] = f"{sum(total for total, _ in usage.values()) / 60:.1f}"
    figures["peak memory (GB)"] = f"{max((most for _, most in usage.values()), default=0) / 1e6:.2f}"

    # flow reports
    finish = (reports / "6_finish.rpt").read_text(errors="replace")
    for section in FINISH_SECTIONS:
        if section not in finish:
            failures.append(f"6_finish.rpt has no section '{section}'")

    violations = route_violations((logs / "5_2_route.log").read_text(errors="replace"))
    if violations is None:
        failures.append("5_2_route.log has no violation count")
    else:
        figures["router DRC violations (log)"] = violations
        if violations:
            failures.append(f"detailed route ended with {violations} violations")
    drc_count = drc_report_count((reports / "5_route_drc.rpt").read_text(errors="replace"))
    figures["router DRC violations (report)"] = drc_count
    if drc_count is None:
        failures.append("5_route_drc.rpt has text but no violation in the router's format")
    elif drc_count:
        failures.append(f"5_route_drc.rpt lists {drc_count} violations")

    # own timing and routing check on the final database
    check_sdc = results.parent / f"{results.name}_check.sdc"
    log = results.parent / f"{results.name}_check.log"
    for stale in (check_sdc, log):
        stale.unlink(missing_ok=True)
    env = dict(os.environ)
    env.update(
        RESULTS_DIR=str(results),
        WC_LIBS=flow["WC_LIB_FILES"],
        BC_LIBS=flow["BC_LIB_FILES"],
        CHECK_SDC=str(check_sdc),
    )
    run = subprocess.run(
        ["openroad", "-no_init", "-exit", str(HERE / "pnr_check.tcl")],
        env=env,
        capture_output=True,
        text=True,
    )
    log.write_text(run.stdout + run.stderr)
    if run.returncode != 0:
        failures.append(f"openroad check exited with {run.returncode}, see {log}")
    checks = {}
    for key, value in re.findall(r"^CHECK (\w+(?: WC| BC)?) (.+)$", run.stdout, re.MULTILINE):
        checks[key] = value.strip()
    for key in CHECK_KEYS:
        if key not in checks:
            failures.append(f"openroad check printed no '{key}'")

    def number(key):
        try:
            return float(checks[key])
        except (KeyError, ValueError):
            return None

    if number("unrouted_nets") is not None and number("unrouted_nets") != 0:
        failures.append(f"{checks['unrouted_nets']} nets are not routed")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            for measure in ("ws", "tns"):
                key = f"{kind}_{measure} {corner}"
                if key in checks and number(key) is None:
                    failures.append(f"{key} unparsed: {checks[key]}")
            slack = number(f"{kind}_ws {corner}")
            if slack is None:
                continue
            figures[f"worst {kind} slack {corner} (ps)"] = slack
            figures[f"total negative {kind} slack {corner} (ps)"] = number(f"{kind}_tns {corner}")
            if slack < 0:
                failures.append(f"negative {kind} slack at {corner}: {slack} ps")
    for key in ("signal_nets", "unrouted_nets", "cells", "macros", "die_um"):
        if key in checks:
            figures[key] = checks[key]

    # clock, and separate minimum and maximum delays on every port
    if check_sdc.exists():
        period = clock_period(check_sdc.read_text(), args.clock_port)
        figures["clock period (ps)"] = period
        if period is None:
            failures.append(f"no clock on port {args.clock_port}")
        elif abs(period - args.period) > 0.01:
            failures.append(f"clock period {period} ps, not {args.period} ps")
        delays, unparsed_delays = port_delays(check_sdc.read_text())
        for line in unparsed_delays:
            failures.append(f"port delay unparsed: {line}")
        slacks, unparsed_slacks = port_slacks(run.stdout)
        for line in unparsed_slacks:
            failures.append(f"port slack unparsed: {line}")
        ports = port_names(run.stdout)
        if not ports:
            failures.append("openroad check listed no ports")
        unbounded = []
        rows = []
        lookup = {
            (command, bound): delay_lookup(delays.get((command, bound), []))
            for command in ("set_input_delay", "set_output_delay")
            for bound in ("min", "max")
        }
        for name, direction in sorted(ports.items()):
            if name == args.clock_port:
                continue
            command = "set_input_delay" if direction == "INPUT" else "set_output_delay"
            values = tuple(lookup[(command, bound)](name) for bound in ("min", "max"))
            for bound, found in zip(("min", "max"), values):
                if not found:
                    unbounded.append(f"{name} {bound}")
            checks_of_port = []
            for corner in ("WC", "BC"):
                if (name, corner) not in slacks:
                    failures.append(f"openroad check printed no {corner} slack for port {name}")
                checks_of_port += list(slacks.get((name, corner), (None, None)))
            rows.append((name, direction.lower(), values, checks_of_port))
        figures["ports with min and max delay"] = (
            f"{len(rows) - len({u.split()[0] for u in unbounded})} of {len(rows)}"
        )
        if unbounded:
            failures.append(f"ports without a separate delay: {', '.join(unbounded[:8])}")
        port_table = list(bus_groups(rows))
        for label, direction, values, worst in port_table:
            for check, slack in zip(("WC hold", "WC setup", "BC hold", "BC setup"), worst):
                if slack is not None and slack < 0:
                    failures.append(f"port {label} {check} slack {slack:.1f} ps")
    else:
        failures.append("openroad check wrote no SDC")

    print(f"unit: {args.unit}")
    for name, value in figures.items():
        print(f"{name}: {value:.1f}" if isinstance(value, float) else f"{name}: {value}")
    if port_table:
        print("port delays and worst slack through each port (ps, '-' where no path is timed):")
        header = ("port", "dir", "min delay", "max delay", "WC hold", "WC setup", "BC hold", "BC setup")
        width = max(len(header[0]), *(len(row[0]) for row in port_table))
        print(f"  {header[0]:<{width}} {header[1]:<6}" + "".join(f" {h:>9}" for h in header[2:]))
        for label, direction, values, worst in port_table:
            shown = ["/".join(f"{v:.1f}" for v in found) or "none" for found in values]
            shown += ["-" if slack is None else f"{slack:.1f}" for slack in worst]
            print(f"  {label:<{width}} {direction:<6}" + "".join(f" {s:>9}" for s in shown))
    for failure in failures:
        print(f"FAIL {failure}")
    print("PNR PASSED" if not failures else "PNR FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
