#!/usr/bin/env python3
# =============================================================================
# pnr_netlist.py : one module of a unit netlist, with blocks left out
# =============================================================================
"""Writes the netlist of one layout piece from a hierarchical unit netlist.

    python3 syn/pnr_netlist.py [--max-cells N] NETLIST TOP OUT [BLOCK ...]

NETLIST is the mapped netlist that make synth writes for a unit.  OUT gets
TOP and every module below it, except the modules named as BLOCK and the
modules reached only through them.  A block is laid out as a piece of its
own, so its instances stay in OUT and are bound to its abstract view.
The standard cells of the piece are counted, each module once per
instance, and a piece over --max-cells is written but fails.
"""

import re
import sys

MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule\s*$", re.S | re.M)
INSTANCE = re.compile(r"^[ \t]+([A-Za-z_\\][^ \t(]*)[ \t]+(?:\\\S+|[A-Za-z_][^ \t(]*)[ \t]*\(", re.M)


def main(netlist, top, out, blocks, max_cells):
    text = open(netlist).read()
    modules = {match.group(1): match.group(0) for match in MODULE.finditer(text)}
    if top not in modules:
        sys.exit(f"pnr_netlist.py: no module {top} in {netlist}")
    missing = [block for block in blocks if block not in modules]
    if missing:
        sys.exit(f"pnr_netlist.py: no module {' '.join(missing)} in {netlist}")
    if top in blocks:
        sys.exit(f"pnr_netlist.py: {top} is its own block")

    # Modules below the top, blocks not entered
    kept = []
    found = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in found:
            continue
        found.add(name)
        kept.append(name)
        for child in INSTANCE.findall(modules[name]):
            if child in modules and child not in blocks and child not in found:
                pending.append(child)

    used = {child for name in kept for child in INSTANCE.findall(modules[name])}
    unused = [block for block in blocks if block not in used]
    if unused:
        sys.exit(f"pnr_netlist.py: block {' '.join(unused)} is not used below {top}")

    # Standard cells and macros, each module times its instances
    count = {}

    def cells(name):
        if name not in count:
            total = 0
            for child in INSTANCE.findall(modules[name]):
                if child in blocks:
                    continue
                total += cells(child) if child in modules else 1
            count[name] = total
        return count[name]

    with open(out, "w") as handle:
        handle.write(f"// {top} from {netlist}, blocks: {' '.join(blocks) or 'none'}\n")
        for name in kept:
            handle.write(modules[name] + "\n\n")

    print(f"{top}: {cells(top)} cells, blocks: {' '.join(blocks) or 'none'}")
    if max_cells and cells(top) > max_cells:
        sys.exit(f"pnr_netlist.py: {top} has {cells(top)} cells, over the {max_cells} of one run")


if __name__ == "__main__":
    args = sys.argv[1:]
    limit = 0
    if args[:1] == ["--max-cells"] and len(args) > 1:
        limit = int(args[1])
        args = args[2:]
    if len(args) < 3:
        sys.exit(__doc__)
    main(args[0], args[1], args[2], args[3:], limit)
