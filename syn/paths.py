#!/usr/bin/env python3
# =============================================================================
# paths.py : name the registers of the worst OpenSTA paths
# =============================================================================
import re
import sys

out = sys.argv[1]
count = int(sys.argv[2]) if len(sys.argv) > 2 else 10

# Flop instance to the net on its output
netlist = open(f"{out}/netlist.v").read()
flop_net = {}
for match in re.finditer(r"\n\s+(DFF\w+|ASYNC\w+)\s+(\S+)\s*\((.*?)\);", netlist, re.S):
    pins = dict(re.findall(r"\.(\w+)\(\s*(.*?)\s*\)", match.group(3)))
    flop_net[match.group(2)] = pins.get("Q", pins.get("QN", "?"))

# Paths
text = open(f"{out}/setup_paths.txt").read()
paths = re.findall(
    r"Startpoint: (\S+).*?Endpoint: (\S+).*?\n\s+(\S+)\s+data arrival time.*?(-?[\d.]+)\s+slack",
    text, re.S)
for start, end, arrival, slack in paths[:count]:
    start_name = flop_net.get(start, start)
    end_name = flop_net.get(end, end)
    print(f"{float(slack):8.1f}  {start_name}  ->  {end_name}")
