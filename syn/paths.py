#!/usr/bin/env python3
# =============================================================================
# paths.py : name the registers of the worst OpenSTA paths
# =============================================================================
import re
import sys

out, report = sys.argv[1], sys.argv[2]
count = int(sys.argv[3]) if len(sys.argv) > 3 else 10

# Flop instance to the net on its output, the register's name in the RTL
netlist = open(f"{out}/netlist.v").read()
flop_net = {}
for match in re.finditer(r"\n\s+(DFF\w+|ASYNC\w+)\s+(\S+)\s*\((.*?)\);", netlist, re.S):
    pins = dict(re.findall(r"\.(\w+)\(\s*(.*?)\s*\)", match.group(3)))
    flop_net[match.group(2).lstrip("\\")] = pins.get("QN", pins.get("Q", "?"))


def name(point):
    path, _, leaf = point.rpartition("/")
    net = flop_net.get(leaf)
    if net is None:
        return point
    return f"{path}/{net}" if path else net


# One block per path, from Startpoint to slack
text = open(f"{out}/{report}").read()
for block in re.findall(r"Startpoint:.*?slack \((?:MET|VIOLATED)\)", text, re.S)[:count]:
    start = re.search(r"Startpoint: (\S+)", block).group(1)
    end = re.search(r"Endpoint: (\S+)", block).group(1)
    slack = float(re.search(r"(-?[\d.]+)\s+slack", block).group(1))
    cells = re.findall(r"^\s.*\((\w+)\)$", block, re.M)
    print(f"{slack:8.1f}  {len(cells):3d} cells  {name(start)}  ->  {name(end)}")
