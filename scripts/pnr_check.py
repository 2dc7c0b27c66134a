#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

work, unit = Path(sys.argv[1]), sys.argv[2]
reports = work / "reports/asap7" / unit / "base"
logs = work / "logs/asap7" / unit / "base"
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

# VERDICT
limits = {"routed": lambda v: v == 1, "router drc": lambda v: v == 0,
          "setup WC": lambda v: v >= 0, "hold BC": lambda v: v >= 0,
          "setup BC": lambda v: v >= 0, "hold WC": lambda v: v >= 0,
          "instances": lambda v: v > 0}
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
