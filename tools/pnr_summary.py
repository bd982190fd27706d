#!/usr/bin/env python3
import collections
import json
import re
import sys
from pathlib import Path

logs, reports, results = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
route = json.loads((logs / "5_2_route.json").read_text())
final = json.loads((logs / "6_report.json").read_text())
corners = (reports / "6_corners.rpt").read_text()
failures = []

cells = final["finish__design__instance__count"] - final.get(
    "finish__design__instance__count__class:fill_cell", 0
) - final.get("finish__design__instance__count__class:tap_cell", 0)
print(f"cells without fill and tap: {cells}")
print(f"flip-flops: {final['finish__design__instance__count__class:sequential_cell']}")
print(f"cell area um2: {final['finish__design__instance__area']:.0f}")
print(f"die area um2: {final['finish__design__die__area']:.0f}")
print(f"utilisation: {final['finish__design__instance__utilization'] * 100:.1f} %")
print(f"wire length um: {route['detailedroute__route__wirelength']}")

drc = route["detailedroute__route__drc_errors"]
print(f"router violations: {drc}")
if drc != 0 or (reports / "5_route_drc.rpt").stat().st_size != 0:
    failures.append("router violations")

routed = route["detailedroute__route__net"] + route["detailedroute__route__net__special"]
print(f"nets routed: {routed} of {final['finish__design__nets']}")
if routed != final["finish__design__nets"]:
    failures.append("unrouted nets")

current = None
slacks = 0
for line in corners.splitlines():
    match = re.match(r"corner (\w+)", line)
    if match:
        current = match.group(1)
        kind = iter(["setup", "hold"])
        continue
    match = re.search(r"(-?\d+\.\d+) \((MET|VIOLATED)\)", line)
    if match and current:
        print(f"{current} worst {next(kind)} slack ps: {match.group(1)}")
        slacks += 1
        if match.group(2) != "MET":
            failures.append(f"negative slack at {current}")
if slacks != 4:
    failures.append("setup and hold of both corners not reported")
for kind in ("max", "min"):
    match = re.search(rf"^tns {kind} (-?\d+\.\d+)", corners, re.M)
    if not match or float(match.group(1)) != 0.0:
        failures.append(f"total negative slack {kind}")
if re.search(r"^Warning", corners, re.M):
    failures.append("ports without delays or untimed endpoints")

netlist = (results / "6_final.v").read_text()
hold_buffers = len(re.findall(r"^\s*\w+\s+\\?\S*hold\d+\s*\(", netlist, re.M))
print(f"hold buffers: {hold_buffers}")

# the three copies of every triplicated register must survive as flops
copies = collections.defaultdict(lambda: collections.defaultdict(set))
for name in re.findall(r"^\s+DFF\S+\s+\\?(\S+)\s*\(", netlist, re.M):
    match = re.match(r"(.*)\.u_copy_([abc])/(.*)$", name)
    if match:
        copies[match.group(1)][match.group(2)].add(match.group(3))
uneven = [
    register
    for register, flops in copies.items()
    if len(flops) != 3 or not flops["a"] == flops["b"] == flops["c"]
]
print(f"triplicated registers: {len(copies)}, with a missing copy: {len(uneven)}")
if not copies or uneven:
    failures.append("triplicated copies merged or missing")

if failures:
    print("FAIL: " + ", ".join(sorted(set(failures))))
    sys.exit(1)
print("PASS")
