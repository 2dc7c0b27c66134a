#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

work, unit = Path(sys.argv[1]), sys.argv[2]
reports = work / "reports/asap7" / unit / "base"
logs = work / "logs/asap7" / unit / "base"
results = work / "results/asap7" / unit / "base"
figures = {}
problems = []

# SIGNOFF REPORT
signoff = reports / "slx_signoff.rpt"
if signoff.exists():
    for line in signoff.read_text().splitlines():
        match = re.fullmatch(r"(routed|instances) (\d+)", line) or \
            re.fullmatch(r"((?:setup|hold) (?:WC|BC)) worst slack (-?[0-9.]+)", line)
        if match:
            figures[match[1]] = float(match[2])
        elif not line.startswith("design "):
            problems.append(f"unparsed line in {signoff.name}: {line!r}")

# ROUTER DRC
route_metrics = logs / "5_2_route.json"
if route_metrics.exists():
    metrics = json.loads(route_metrics.read_text())
    if "detailedroute__route__drc_errors" in metrics:
        figures["router drc"] = metrics["detailedroute__route__drc_errors"]

# PORT DELAYS
# A port without a minimum or a maximum delay drops out of the slack figures
# above without a warning, so the written constraints are checked bit by bit.
# A line without -min or -max is one delay for both and does not count.
netlist, constraints = results / "6_final.v", results / "6_final.sdc"
if netlist.exists() and constraints.exists():
    ports = {}
    top = re.search(rf"^module {unit} .*?^endmodule", netlist.read_text(), re.M | re.S)
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", top[0] if top else "", re.M):
        bits = range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1) if msb else [None]
        for bit in bits:
            ports[name if bit is None else f"{name}[{bit}]"] = direction
    delays = set()
    for line in constraints.read_text().splitlines():
        if line.startswith("create_clock"):
            for clock in re.findall(r"get_ports \{(\S+)\}", line):
                ports.pop(clock, None)
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = re.fullmatch(r"set_(input|output)_delay \S+ .*\[get_ports \{(\S+)\}\]", line)
            if not match:
                problems.append(f"unparsed line in {constraints.name}: {line!r}")
                continue
            delays.update((match[1], match[2], flag) for flag in re.findall(r" -(min|max) ", line))
    missing = [f"{port} {flag}" for port, direction in ports.items() for flag in ("min", "max")
               if (direction, port, flag) not in delays]
    if ports:
        figures["port delays missing"] = len(missing)
    if missing:
        problems.append(f"first port delay missing: {missing[0]}")

# VERDICT
# OpenSTA gives INF (1e30 s) where no path is timed, and a slack above
# -0.05 ps prints as -0.0.
def slack_met(value):
    return math.copysign(1, value) > 0 and value < 1e30


limits = {"routed": lambda v: v == 1, "router drc": lambda v: v == 0,
          "setup WC": slack_met, "hold BC": slack_met,
          "setup BC": slack_met, "hold WC": slack_met,
          "instances": lambda v: v > 0, "port delays missing": lambda v: v == 0}
for name, good in limits.items():
    if name not in figures:
        problems.append(f"missing figure: {name}")
    elif not good(figures[name]):
        problems.append(f"failing figure: {name} = {figures[name]:g}")

for name, value in figures.items():
    print(f"{unit} {name} {value:g}")
for problem in problems:
    print(f"{unit} {problem}")
sys.exit(1 if problems else 0)
