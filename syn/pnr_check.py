"""Reads one unit's final check report and router metrics and prints its PASS or FAIL line."""

import json
import re
import sys

unit, check_path, route_path, wall_path = sys.argv[1:5]
problems = []
figures = {}

with open(check_path) as check:
    lines = check.read().splitlines()

ports = [re.match(r"ports (\d+) missing delays (\d+)$", line) for line in lines]
ports = [match for match in ports if match]
if len(ports) != 1 or int(ports[0].group(1)) == 0:
    problems.append("no port constraint count")
elif int(ports[0].group(2)) != 0:
    problems.append(f"{ports[0].group(2)} port delays missing")

nets = [re.match(r"nets (\d+) unrouted (\d+)$", line) for line in lines]
nets = [match for match in nets if match]
if len(nets) != 1:
    problems.append("no net count")
else:
    figures["nets"] = int(nets[0].group(1))
    if int(nets[0].group(2)) != 0:
        problems.append(f"{nets[0].group(2)} nets unrouted")

size = [re.match(r"cells (\d+) area (\d+) um2 core (\S+) x (\S+) um$", line) for line in lines]
size = [match for match in size if match]
if len(size) != 1:
    problems.append("no cell count")
else:
    figures["cells"] = int(size[0].group(1))
    figures["core"] = f"{size[0].group(3)} x {size[0].group(4)} um"

slack = {}
for line in lines:
    match = re.match(r"slack (\S+) (setup|hold) (-?\d+\.\d+) ", line)
    if match:
        slack[(match.group(1), match.group(2))] = float(match.group(3))
for corner in ("slow", "fast"):
    for kind in ("setup", "hold"):
        if (corner, kind) not in slack:
            problems.append(f"no {kind} slack at the {corner} corner")
        elif slack[(corner, kind)] < 0:
            problems.append(f"{kind} slack {slack[(corner, kind)]:.3f} ns at the {corner} corner")

register = {}
for line in lines:
    match = re.match(r"register slack (\S+) setup (-?\d+\.\d+) ", line)
    if match:
        register[match.group(1)] = float(match.group(2))

# The router writes its metric once per run; the last value is the final count.
with open(route_path) as route:
    metrics = json.load(route)
drc = metrics.get("detailedroute__route__drc_errors")
if drc is None:
    problems.append("no router DRC count")
elif drc != 0:
    problems.append(f"{drc} router DRC violations")

try:
    with open(wall_path) as wall:
        minutes = f"{int(wall.read()) / 60:.0f} min"
except (OSError, ValueError):
    minutes = "wall time not recorded"

summary = ", ".join(
    [
        f"{figures.get('cells', '?')} cells",
        f"core {figures.get('core', '?')}",
        f"{figures.get('nets', '?')} nets",
        f"DRC {drc if drc is not None else '?'}",
        "setup slow/fast "
        + "/".join(f"{slack.get((c, 'setup'), float('nan')):.3f}" for c in ("slow", "fast")),
        "hold slow/fast "
        + "/".join(f"{slack.get((c, 'hold'), float('nan')):.3f}" for c in ("slow", "fast")),
        "register setup slow/fast "
        + "/".join(f"{register.get(c, float('nan')):.3f}" for c in ("slow", "fast")),
        minutes,
    ]
)
if problems:
    print(f"FAIL pnr {unit}: {'; '.join(problems)} ({summary}), see {check_path}")
    sys.exit(1)
print(f"PASS pnr {unit}: {summary}")
